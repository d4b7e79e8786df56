`timescale 1ns / 10ps

module lds_xpose_in_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  logic next_buf;
  logic accept;
  lane_ctl_t ctl;
  tail_t tail;
  xin_stat_t stat;

  lds_xpose_in u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .foe_xin_nat     ('0),
      .foe_xin_hdr     ('0),
      .foe_xin_abandon (1'b0),
      .xin_pll_next_buf(next_buf),
      .xin_pll_accept  (accept),
      .xin_pll_ctl     (ctl),
      .xin_pll_data    (),
      .xin_pll_tag     (),
      .xin_xout_tail   (tail),
      .xin_mon_stat    (stat)
  );

  // lane data and the tag are read from the buffers only under ctl.valid
  lds_gate_check #(
      .NAME     ("xpose_in"),
      .CONTROL_W(2 + $bits(ctl) + $bits(tail) + $bits(stat))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({next_buf, accept, ctl, tail, stat}),
      .flushed(1'b0)
  );

endmodule
