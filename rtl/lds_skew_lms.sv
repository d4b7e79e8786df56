module lds_skew_lms
  import lds_pkg::*;
  import lds_back_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            issue,
    input  logic                            issue_update,
    input  fmt_e                            issue_fmt,
    input  logic [          3:0]            issue_mu,
    input  logic [SKEW_TAPS-1:0][ PQ_W-1:0] issue_window,
    input  logic                            discard,
    input  logic                            load,
    input  logic [SKEW_TAPS-1:0][TAP_W-1:0] load_taps,
    output logic [SKEW_TAPS-1:0][TAP_W-1:0] taps,
    output logic [SKEW_TAPS-1:0][TAP_W-1:0] taps_next,
    output logic                            sat
);

  localparam int unsigned STEP_W = PQ_W + 1 + TAP_ACC_FRAC - TAP_FRAC;
  localparam logic signed [PAIR_W-1:0] ROUND = PAIR_W'(1 << (TAP_FRAC - 1));

  logic [TAP_ACC_W-1:0] acc_q[SKEW_TAPS];

  logic [SKEW_LMS_DEPTH-1:0] valid_q;
  fmt_e fmt_q[SKEW_LMS_DEPTH-2];
  logic [3:0] mu_q[SKEW_LMS_DEPTH-1];
  logic signed [PQ_W-1:0] window_q[SKEW_LMS_DEPTH-2][SKEW_TAPS];

  logic signed [TAP_W-1:0] ch1_tap_q[SKEW_TAPS];
  logic signed [PROD_W-1:0] ch2_product_q[SKEW_TAPS];
  logic signed [FIR_SUM_W-1:0] ch3_half_q[2];
  logic signed [PQ_W-1:0] ch4_y_q;
  logic signed [1:0] ch5_sign_q;
  logic signed [PQ_W-1:0] ch5_decision_q[SKEW_TAPS];
  logic signed [STEP_W-1:0] ch6_step_q[SKEW_TAPS];

  logic [SKEW_TAPS-1:0] tap_clamped;
  logic [TAP_ACC_W-1:0] acc_next[SKEW_TAPS];

  for (genvar tap = 0; tap < SKEW_TAPS; tap++) begin : g_tap
    assign taps[tap] = acc_q[tap][TAP_ACC_W-1-:TAP_W];
  end

  // chain valid, advanced by issued beats only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (discard) begin
      valid_q <= '0;
    end else if (issue) begin
      valid_q <= {valid_q[SKEW_LMS_DEPTH-2:0], issue_update};
    end
  end

  // side data along the chain
  always_ff @(posedge clk) begin
    if (issue) begin
      fmt_q[0] <= issue_fmt;
      mu_q[0]  <= issue_mu;
      for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
        window_q[0][tap] <= $signed(issue_window[tap]);
      end
      for (int unsigned stage = 1; stage < SKEW_LMS_DEPTH - 2; stage++) begin
        fmt_q[stage] <= fmt_q[stage-1];
        window_q[stage] <= window_q[stage-1];
      end
      for (int unsigned stage = 1; stage < SKEW_LMS_DEPTH - 1; stage++) begin
        mu_q[stage] <= mu_q[stage-1];
      end
    end
  end

  // filter output of the adapting slot
  always_ff @(posedge clk) begin
    if (issue) begin
      for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
        ch1_tap_q[tap] <= $signed(taps[tap]);
        ch2_product_q[tap] <= PROD_W'(ch1_tap_q[tap]) * PROD_W'(window_q[0][tap]);
      end
      ch3_half_q[0] <= (FIR_SUM_W'(ch2_product_q[0]) + FIR_SUM_W'(ch2_product_q[1])) +
          (FIR_SUM_W'(ch2_product_q[2]) + FIR_SUM_W'(ch2_product_q[3]));
      ch3_half_q[1] <= (FIR_SUM_W'(ch2_product_q[4]) + FIR_SUM_W'(ch2_product_q[5])) +
          (FIR_SUM_W'(ch2_product_q[6]) + FIR_SUM_W'(ROUND));
      ch4_y_q <= saturate_y(ch3_half_q[0] + ch3_half_q[1]);
      ch5_sign_q <= error_sign(ch4_y_q, fmt_q[3]);
      for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
        ch5_decision_q[tap] <= slice(window_q[3][tap], fmt_q[3]);
        ch6_step_q[tap] <= step(ch5_sign_q, ch5_decision_q[tap], mu_q[4]);
      end
    end
  end

  // tap update and load
  always_comb begin
    for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
      logic signed [TAP_ACC_W+1:0] sum;
      sum = (TAP_ACC_W + 2)'($signed(acc_q[tap])) + (TAP_ACC_W + 2)'(ch6_step_q[tap]);
      tap_clamped[tap] = 1'b0;
      acc_next[tap] = TAP_ACC_W'(sum);
      if (sum > (TAP_ACC_W + 2)'(2 ** (TAP_ACC_W - 1) - 1)) begin
        tap_clamped[tap] = 1'b1;
        acc_next[tap] = {1'b0, {(TAP_ACC_W - 1) {1'b1}}};
      end else if (sum < -(TAP_ACC_W + 2)'(2 ** (TAP_ACC_W - 1))) begin
        tap_clamped[tap] = 1'b1;
        acc_next[tap] = {1'b1, {(TAP_ACC_W - 1) {1'b0}}};
      end
    end
  end

  // taps of the next cycle, for the copies in the filter slices
  always_comb begin
    for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
      if (load) begin
        taps_next[tap] = load_taps[tap];
      end else if (issue && valid_q[SKEW_LMS_DEPTH-1]) begin
        taps_next[tap] = acc_next[tap][TAP_ACC_W-1-:TAP_W];
      end else begin
        taps_next[tap] = taps[tap];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
        acc_q[tap] <= (tap == TAP_CENTRE) ? TAP_ACC_W'(1 << TAP_ACC_FRAC) : '0;
      end
      sat <= 1'b0;
    end else begin
      sat <= 1'b0;
      if (load) begin
        for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
          acc_q[tap] <= {load_taps[tap], {(TAP_ACC_W - TAP_W) {1'b0}}};
        end
      end else if (issue && valid_q[SKEW_LMS_DEPTH-1]) begin
        for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
          acc_q[tap] <= acc_next[tap];
        end
        sat <= |tap_clamped;
      end
    end
  end

  function automatic logic signed [PQ_W-1:0] saturate_y(input logic signed [FIR_SUM_W-1:0] sum);
    logic signed [FIR_SUM_W-TAP_FRAC-1:0] scaled;
    scaled = (FIR_SUM_W - TAP_FRAC)'(sum >>> TAP_FRAC);
    if (scaled > (FIR_SUM_W - TAP_FRAC)'(2 ** (PQ_W - 1) - 1)) begin
      return {1'b0, {(PQ_W - 1) {1'b1}}};
    end else if (scaled < -(FIR_SUM_W - TAP_FRAC)'(2 ** (PQ_W - 1))) begin
      return {1'b1, {(PQ_W - 1) {1'b0}}};
    end
    return PQ_W'(scaled);
  endfunction

  function automatic logic signed [1:0] error_sign(input logic signed [PQ_W-1:0] y,
                                                   input fmt_e fmt);
    logic signed [PQ_W:0] error;
    error = (PQ_W + 1)'(slice(y, fmt)) - (PQ_W + 1)'(y);
    if (error > 0) begin
      return 2'sd1;
    end else if (error < 0) begin
      return -2'sd1;
    end
    return 2'sd0;
  endfunction

  // rnd(sign v 256, mu) with v the decision of the window input
  function automatic logic signed [STEP_W-1:0] step(
      input logic signed [1:0] sign, input logic signed [PQ_W-1:0] x, input logic [3:0] mu);
    logic signed [STEP_W:0] scaled;
    logic signed [STEP_W:0] half;
    case (sign)
      2'sd1:   scaled = (STEP_W + 1)'(x) <<< (TAP_ACC_FRAC - TAP_FRAC);
      -2'sd1:  scaled = -((STEP_W + 1)'(x) <<< (TAP_ACC_FRAC - TAP_FRAC));
      default: scaled = '0;
    endcase
    half = (mu == 0) ? '0 : (STEP_W + 1)'(1) <<< (mu - 1);
    return STEP_W'((scaled + half) >>> mu);
  endfunction

endmodule
