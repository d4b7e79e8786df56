`timescale 1ns / 10ps

module lds_skew_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  out_t out;
  skew_stat_t stat;

  lds_skew u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .xout_skew_out ('0),
      .xout_skew_hdr ('0),
      .skew_demap_out(out),
      .skew_demap_hdr(),
      .skew_mon_stat (stat)
  );

  // beat, flags, symbols and header are loaded with a valid beat
  lds_gate_check #(
      .NAME     ("skew"),
      .CONTROL_W(3 + $bits(stat))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({out.valid, out.sof, out.eof, stat}),
      .flushed(1'b0)
  );

endmodule
