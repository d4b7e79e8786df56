module lds_bps_lane_timing
  import lds_pkg::*;
  import lds_bps_pkg::*;
(
    input  logic      clk,
    input  lane_cmd_t ctl_lane_cmd,
    input  pq_t       pll_lane_pq,
    output pq_t       lane_slip_pq
);

  // the array drives every lane input from a flop and loads every output into one
  lane_cmd_t cmd_q;
  pq_t       pq_q;
  pq_t       out_next;
  pq_t       out_q;

  always_ff @(posedge clk) begin
    cmd_q <= ctl_lane_cmd;
    pq_q  <= pll_lane_pq;
    out_q <= out_next;
  end

  lds_bps_lane u_lane (
      .clk         (clk),
      .ctl_lane_cmd(cmd_q),
      .pll_lane_pq (pq_q),
      .lane_slip_pq(out_next)
  );

  assign lane_slip_pq = out_q;

endmodule
