`timescale 1ns / 10ps

module lds_foe_product_gate_tb;
  import lds_pkg::*;

  // Icarus cannot read lds_fsync_pkg, so the product width is declared here
  localparam int unsigned FPROD_W = 2 * IQ_W + 1;

  logic clk;
  logic rst_n;
  logic [2*FPROD_W-1:0] term;

  lds_foe_product u_dut (
      .clk    (clk),
      .later  ('0),
      .earlier('0),
      .strip  ('0),
      .term   (term)
  );

  // The product has no reset and no control output, so its term must flush to known values
  // behind low inputs.
  lds_gate_check #(
      .NAME        ("foe_product"),
      .FLUSH_W     ($bits(term)),
      .FLUSH_CYCLES(4)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed(term)
  );

endmodule
