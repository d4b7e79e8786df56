`timescale 1ns / 10ps

module lds_headphase_lane_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  logic [POLS-1:0][PHASE_W-1:0] head_phase;

  // Only table 0 is written and the tables have no reset, so head_phase is known only while
  // the reset table select points at table 0.
  lds_headphase_lane u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_table    (2'b01),
      .write_phase    ('0),
      .read_table_next(1'b0),
      .head_phase     (head_phase)
  );

  lds_gate_check #(
      .NAME     ("lane_headphase"),
      .CONTROL_W($bits(head_phase))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(head_phase),
      .flushed(1'b0)
  );

endmodule
