module lds_demap_noise
  import lds_pkg::*;
  import lds_back_pkg::*;
#(
    parameter int unsigned CAND  = 4,
    parameter int unsigned SUM_W = 2 * SQ_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic                           in_sof,
    input  logic                           in_s_half,
    input  logic [BEAT_W-1:0]              in_beat,
    input  logic [  POLS-1:0][  SUM_W-1:0] in_sum,
    input  logic [  POLS-1:0][  CNT_W-1:0] in_count,
    input  logic                           restart,
    output logic [  POLS-1:0]              est_valid,
    output logic [  POLS-1:0][NOISE_W-1:0] est,
    output logic [  POLS-1:0]              est_busy
);

  localparam int unsigned NC_W = $clog2(2 * CAND * S_MAX + 1);
  localparam int unsigned NOISE_LOW = 12;

  // window over the first half of the superframe
  logic [POLS-1:0][ACC_W-1:0] noise_acc_q;
  logic [POLS-1:0][NC_W-1:0] noise_n_q;
  logic noise_close_q;
  logic [POLS-1:0] est_done;
  logic [POLS-1:0][NOISE_W-1:0] est_quotient;
  logic [POLS-1:0] est_valid_q;
  logic [POLS-1:0][NOISE_W-1:0] est_q;
  logic noise_last;

  always_comb begin
    if (in_s_half) begin
      noise_last = in_beat == BEAT_W'(S_MAX / 4 - 1);
    end else begin
      noise_last = in_beat == BEAT_W'(S_MAX / 2 - 1);
    end
    noise_last = noise_last && in_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_close_q <= 1'b0;
    end else begin
      noise_close_q <= noise_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        if (in_sof) begin
          noise_acc_q[pol] <= ACC_W'(in_sum[pol]);
          noise_n_q[pol]   <= NC_W'(in_count[pol]);
        end else begin
          noise_acc_q[pol] <= noise_acc_q[pol] + ACC_W'(in_sum[pol]);
          noise_n_q[pol]   <= noise_n_q[pol] + NC_W'(in_count[pol]);
        end
      end
    end
  end

  // mean square per polarization
  for (genvar pol = 0; pol < POLS; pol++) begin : g_estimate
    logic [ACC_W-NOISE_LOW-1:0] high;
    logic overflow;
    logic start_q;
    logic overflow_q;
    logic [NC_W-1:0] rem_q;
    logic [NOISE_W-1:0] low_q;
    logic [NC_W-1:0] den_q;

    assign high = noise_acc_q[pol][ACC_W-1:NOISE_LOW];
    assign overflow = high >= (ACC_W - NOISE_LOW)'(noise_n_q[pol]);

    // the division starts one cycle after the window closes, to keep the wide compare off its path
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_q <= 1'b0;
        overflow_q <= 1'b0;
      end else begin
        start_q <= noise_close_q && noise_n_q[pol] != '0 && !overflow;
        overflow_q <= noise_close_q && noise_n_q[pol] != '0 && overflow;
      end
    end

    always_ff @(posedge clk) begin
      if (noise_close_q) begin
        rem_q <= high[NC_W-1:0];
        low_q <= {noise_acc_q[pol][NOISE_LOW-1:0], 4'd0};
        den_q <= noise_n_q[pol];
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // the estimate is taken from the registered quotient
    logic [NOISE_W-1:0] quotient_next;
    /* verilator lint_on UNUSEDSIGNAL */

    lds_recip #(
        .DEN_W(NC_W),
        .QUO_W(NOISE_W)
    ) u_recip (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (start_q),
        .start_rem    (rem_q),
        .start_low    (low_q),
        .start_den    (den_q),
        .busy         (est_busy[pol]),
        .done         (est_done[pol]),
        .quotient     (est_quotient[pol]),
        .quotient_next(quotient_next)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        est_valid_q[pol] <= 1'b0;
        est_q[pol] <= '0;
      end else if (restart) begin
        est_valid_q[pol] <= 1'b0;
      end else if (overflow_q) begin
        est_valid_q[pol] <= 1'b1;
        est_q[pol] <= '1;
      end else if (est_done[pol]) begin
        est_valid_q[pol] <= 1'b1;
        est_q[pol] <= (est_quotient[pol] < NOISE_W'(NOISE_MIN)) ? NOISE_W'(NOISE_MIN) : est_quotient[pol];
      end
    end
  end

  assign est_valid = est_valid_q;
  assign est = est_q;

endmodule
