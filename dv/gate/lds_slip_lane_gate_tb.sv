`timescale 1ns / 10ps

module lds_slip_lane_gate_tb;
  import lds_pkg::*;
  import lds_slip_pkg::*;

  logic clk;
  logic rst_n;
  logic [POLS-1:0][1:0] side_turn;
  logic [POLS-1:0] side_erase;
  logic [POLS-1:0][SEG_W:0] side_cut;
  logic [POLS-1:0] stat_slip;
  logic [POLS-1:0] stat_fail;
  logic [POLS-1:0][1:0] stat_erased;

  lds_slip_lane u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_lane_cmd    ('0),
      .tag_lane_lfsr   ('0),
      .bps_lane_pq     ('0),
      .pll_lane_end    ('0),
      .bps_lane_angle  ('0),
      .bps_lane_fit    ('0),
      .lane_side_turn  (side_turn),
      .lane_side_erase (side_erase),
      .lane_side_cut   (side_cut),
      .lane_stat_slip  (stat_slip),
      .lane_stat_fail  (stat_fail),
      .lane_stat_erased(stat_erased),
      .lane_end_fail   (),
      .lane_end_sum    (),
      .lane_end_drift  ()
  );

  // lane_end_fail, lane_end_sum and lane_end_drift are written by every end check before lds_slip reads them
  lds_gate_check #(
      .NAME     ("lane_slip"),
      .CONTROL_W($bits(side_turn) + 3 * POLS + $bits(side_cut) + $bits(stat_erased))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({side_turn, side_erase, side_cut, stat_slip, stat_fail, stat_erased}),
      .flushed(1'b0)
  );

endmodule
