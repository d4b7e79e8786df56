`timescale 1ns / 10ps

module lds_headphase_pair_gate_tb;
  import lds_pkg::*;
  import lds_pll_pkg::*;

  logic clk;
  logic rst_n;
  logic agree;

  // The pair has no reset and no control output, so the test result must flush to known once a
  // pair is loaded and tested.
  lds_headphase_pair u_dut (
      .clk          (clk),
      .load         (1'b1),
      .previous     ('0),
      .current      ('0),
      .previous_sign('0),
      .current_sign ('0),
      .step         ('0),
      .test         (1'b1),
      .agree        (agree)
  );

  lds_gate_check #(
      .NAME        ("headphase_pair"),
      .FLUSH_W     (1),
      .FLUSH_CYCLES(2)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed(agree)
  );

endmodule
