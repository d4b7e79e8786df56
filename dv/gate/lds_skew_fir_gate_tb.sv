`timescale 1ns / 10ps

module lds_skew_fir_gate_tb;
  import lds_pkg::*;
  import lds_back_pkg::*;

  logic clk;
  logic rst_n;
  logic [SKEW_SLOTS-1:0][PQ_W-1:0] out_y;

  // The filter has no reset on its data and its only output is loaded two cycles after a valid
  // beat. Every beat is valid here, so the output must flush.
  lds_skew_fir u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_window('0),
      .in_taps  ('0),
      .out_y    (out_y)
  );

  lds_gate_check #(
      .NAME        ("skew_fir"),
      .FLUSH_W     ($bits(out_y)),
      .FLUSH_CYCLES(4)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed(out_y)
  );

endmodule
