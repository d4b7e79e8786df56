`timescale 1ns / 10ps

module lds_xpose_out_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  out_t out;
  xout_stat_t stat;

  lds_xpose_out u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slip_xout_ctl('0),
      .slip_xout_pq ('0),
      .slip_xout_tag('0),
      .slip_xout_side('0),
      .slip_xout_end('0),
      .xin_xout_tail('0),
      .pll_xout_head('0),
      .xout_skew_out(out),
      .xout_skew_hdr(),
      .xout_mon_stat(stat)
  );

  // beat, flags, symbols and header are loaded with a valid beat
  lds_gate_check #(
      .NAME     ("xpose_out"),
      .CONTROL_W(3 + $bits(stat))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({out.valid, out.sof, out.eof, stat}),
      .flushed(1'b0)
  );

endmodule
