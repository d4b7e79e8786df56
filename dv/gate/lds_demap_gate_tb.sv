`timescale 1ns / 10ps

module lds_demap_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  logic tvalid;
  logic tlast;
  demap_stat_t stat;
  logic sf_out;

  lds_demap u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .skew_demap_out  ('0),
      .skew_demap_hdr  ('0),
      .m_axis_tvalid   (tvalid),
      .m_axis_tdata    (),
      .m_axis_tuser    (),
      .m_axis_tlast    (tlast),
      .demap_mon_stat  (stat),
      .demap_mon_sf_out(sf_out)
  );

  // LLRs, pilot and erasure flags are loaded with a valid beat
  lds_gate_check #(
      .NAME     ("demap"),
      .CONTROL_W(3 + $bits(stat))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({tvalid, tlast, sf_out, stat}),
      .flushed(1'b0)
  );

endmodule
