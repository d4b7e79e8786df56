module lds_skew_fir
  import lds_pkg::*;
  import lds_back_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,
    input  logic [SKEW_SLOTS+2*TAP_CENTRE-1:0][ PQ_W-1:0] in_window,
    input  logic [              SKEW_TAPS-1:0][TAP_W-1:0] in_taps,
    output logic [             SKEW_SLOTS-1:0][ PQ_W-1:0] out_y
);

  localparam int unsigned PAIRS = (SKEW_TAPS + 1) / 2;
  localparam logic signed [PAIR_W-1:0] ROUND = PAIR_W'(1 << (TAP_FRAC - 1));

  logic s1_valid_q;
  logic s2_valid_q;
  logic signed [PAIR_W-1:0] s1_pair_q[SKEW_SLOTS][PAIRS];
  logic signed [FIR_SUM_W-1:0] s2_sum_q[SKEW_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  // products and first pair sums, rounding constant on the odd tap
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int unsigned slot = 0; slot < SKEW_SLOTS; slot++) begin
        logic signed [PROD_W-1:0] product[SKEW_TAPS];
        for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
          product[tap] = PROD_W'($signed(in_taps[tap])) *
              PROD_W'($signed(in_window[slot+2*TAP_CENTRE-tap]));
        end
        for (int unsigned pair = 0; pair < PAIRS; pair++) begin
          if (2 * pair + 1 < SKEW_TAPS) begin
            s1_pair_q[slot][pair] <= PAIR_W'(product[2*pair]) + PAIR_W'(product[2*pair+1]);
          end else begin
            s1_pair_q[slot][pair] <= PAIR_W'(product[2*pair]) + ROUND;
          end
        end
      end
    end
  end

  // remaining sum tree
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      for (int unsigned slot = 0; slot < SKEW_SLOTS; slot++) begin
        s2_sum_q[slot] <= (FIR_SUM_W'(s1_pair_q[slot][0]) + FIR_SUM_W'(s1_pair_q[slot][1])) +
            (FIR_SUM_W'(s1_pair_q[slot][2]) + FIR_SUM_W'(s1_pair_q[slot][3]));
      end
    end
  end

  // scale back and saturate
  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      for (int unsigned slot = 0; slot < SKEW_SLOTS; slot++) begin
        logic signed [FIR_SUM_W-TAP_FRAC-1:0] scaled;
        scaled = (FIR_SUM_W - TAP_FRAC)'(s2_sum_q[slot] >>> TAP_FRAC);
        if (scaled > (FIR_SUM_W - TAP_FRAC)'(2 ** (PQ_W - 1) - 1)) begin
          out_y[slot] <= {1'b0, {(PQ_W - 1) {1'b1}}};
        end else if (scaled < -(FIR_SUM_W - TAP_FRAC)'(2 ** (PQ_W - 1))) begin
          out_y[slot] <= {1'b1, {(PQ_W - 1) {1'b0}}};
        end else begin
          out_y[slot] <= PQ_W'(scaled);
        end
      end
    end
  end

endmodule
