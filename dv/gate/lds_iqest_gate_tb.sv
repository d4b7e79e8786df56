`timescale 1ns / 10ps

module lds_iqest_gate_tb;
  import lds_pkg::*;
  import lds_pll_pkg::*;

  logic clk;
  logic rst_n;
  cmat_t [POLS-1:0] iq_c;
  iq_stat_t iq_stat;

  lds_iqest u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pll_iq_start (1'b0),
      .pll_iq_j     ('0),
      .pll_iq_cfg   ('0),
      .pll_iq_sample('0),
      .iq_pll_c     (iq_c),
      .iq_mon_stat  (iq_stat)
  );

  // C reaches every slicer and the saturation and update pulses reach lds_mon
  lds_gate_check #(
      .NAME     ("iqest"),
      .CONTROL_W($bits(iq_c) + $bits(iq_stat))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({iq_c, iq_stat}),
      .flushed(1'b0)
  );

endmodule
