`timescale 1ns / 10ps

module lds_headphase_angle_gate_tb;
  import lds_pkg::*;
  import lds_pll_pkg::*;

  logic clk;
  logic rst_n;
  logic out_valid;

  // the valid pipeline is reset, while the angle is written only by a valid input
  lds_headphase_angle u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .in_x     ('0),
      .in_y     ('0),
      .out_valid(out_valid),
      .out_phase()
  );

  lds_gate_check #(
      .NAME     ("headphase_angle"),
      .CONTROL_W(1)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(out_valid),
      .flushed(1'b0)
  );

endmodule
