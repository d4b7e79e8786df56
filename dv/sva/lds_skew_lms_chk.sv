module lds_skew_lms_chk
  import lds_pkg::*;
  import lds_back_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  issue,
    input fmt_e                                  fmt,
    input logic signed [SKEW_TAPS-1:0][PQ_W-1:0] decision
);

  // odd multiple of the grid step inside the constellation
  function automatic logic on_lattice(input logic signed [PQ_W-1:0] value, input fmt_e fmt);
    int unsigned grid;
    int limit;
    grid  = grid_shift(fmt);
    limit = ((1 << bits_per_dim(fmt)) - 1) << grid;
    return ((value >>> grid) & 1) == 1 && (value & ((1 << grid) - 1)) == 0 && int'(value) <= limit &&
        int'(value) >= -limit;
  endfunction

  for (genvar tap = 0; tap < SKEW_TAPS; tap++) begin : g_tap
    regressor_is_a_decision :
    assert property (@(posedge clk) disable iff (!rst_n) issue |=> on_lattice(
        decision[tap], $past(fmt)
    ));
  end

endmodule

bind lds_skew_lms lds_skew_lms_chk u_lds_skew_lms_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue(issue),
    .fmt(fmt_q[3]),
    .decision({
      ch5_decision_q[6],
      ch5_decision_q[5],
      ch5_decision_q[4],
      ch5_decision_q[3],
      ch5_decision_q[2],
      ch5_decision_q[1],
      ch5_decision_q[0]
    })
);
