`timescale 1ns / 10ps

module lds_bps_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  lane_ctl_t slip_ctl;
  lane_ctl_t slip_next_ctl;

  lds_bps u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pll_bps_ctl      ('0),
      .pll_bps_pq       ('0),
      .pll_bps_tag      ('0),
      .pll_bps_next_ctl ('0),
      .pll_bps_next_cfg ('0),
      .bps_slip_ctl     (slip_ctl),
      .bps_slip_pq      (),
      .bps_slip_tag     (),
      .bps_slip_angle   (),
      .bps_slip_fit     (),
      .bps_slip_next_ctl(slip_next_ctl),
      .bps_slip_next_cfg()
  );

  // The lanes have no reset and move only on a valid symbol, and the tag and configuration are
  // loaded at the first symbol of a sub-block, so only the control is checked.
  lds_gate_check #(
      .NAME     ("bps"),
      .CONTROL_W($bits(slip_ctl) + $bits(slip_next_ctl))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({slip_ctl, slip_next_ctl}),
      .flushed(1'b0)
  );

endmodule
