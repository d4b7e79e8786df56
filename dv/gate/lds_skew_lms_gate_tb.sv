`timescale 1ns / 10ps

module lds_skew_lms_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  logic [SKEW_TAPS-1:0][TAP_W-1:0] taps;
  logic [SKEW_TAPS-1:0][TAP_W-1:0] taps_next;
  logic sat;

  lds_skew_lms u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (1'b0),
      .issue_update(1'b0),
      .issue_fmt   ('0),
      .issue_mu    ('0),
      .issue_window('0),
      .discard     (1'b0),
      .load        (1'b0),
      .load_taps   ('0),
      .taps        (taps),
      .taps_next   (taps_next),
      .sat         (sat)
  );

  // the taps reach every filter and the monitor, and the saturation pulse reaches lds_mon
  lds_gate_check #(
      .NAME     ("skew_lms"),
      .CONTROL_W($bits(taps) + $bits(taps_next) + 1)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({taps, taps_next, sat}),
      .flushed(1'b0)
  );

endmodule
