`timescale 1ns / 10ps

module lds_foe_weight_gate_tb;
  import lds_pkg::*;

  // Icarus cannot read lds_fsync_pkg, so the widths are declared here
  localparam int unsigned FPROD_W = 2 * IQ_W + 1;
  localparam int unsigned FSUM_W = FPROD_W + LANE_W + 3;
  localparam int unsigned FCOUNT_W = LANE_W + 4;
  localparam int unsigned FCOARSE_W = 2 * LANE_W + 29;

  logic clk;
  logic rst_n;
  logic [2:0][2*FCOARSE_W-1:0] term;

  // The sums are copied without reset, so the copy is held on and zero sums must flush the
  // weighted terms to known values.
  lds_foe_weight u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .copy   (1'b1),
      .sum    ({3{(2 * FSUM_W)'(0)}}),
      .count_a(FCOUNT_W'(0)),
      .count_b(FCOUNT_W'(0)),
      .term   (term)
  );

  lds_gate_check #(
      .NAME        ("foe_weight"),
      .FLUSH_W     ($bits(term)),
      .FLUSH_CYCLES(4)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed(term)
  );

endmodule
