`timescale 1ns / 10ps

module lds_mon_gate_tb;
  import lds_pkg::*;
  import lds_regs_pkg::*;

  logic clk;
  logic rst_n;
  logic [EVENT_W-1:0] mon_event;
  logic [DATA_W-1:0] mon_rdata;

  lds_mon u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsync_mon_stat   ('0),
      .foe_mon_stat     ('0),
      .xin_mon_stat     ('0),
      .pll_mon_stat     ('0),
      .iq_mon_stat      ('0),
      .slip_mon_stat    ('0),
      .xout_mon_stat    ('0),
      .skew_mon_stat    ('0),
      .demap_mon_stat   ('0),
      .demap_mon_sf_out (1'b0),
      .regs_mon_snapshot(1'b0),
      .regs_mon_word    ('0),
      .mon_regs_event   (mon_event),
      .mon_regs_rdata   (mon_rdata)
  );

  // events set irq status bits and the read data reaches prdata
  lds_gate_check #(
      .NAME     ("mon"),
      .CONTROL_W(EVENT_W + DATA_W)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({mon_event, mon_rdata}),
      .flushed(1'b0)
  );

endmodule
