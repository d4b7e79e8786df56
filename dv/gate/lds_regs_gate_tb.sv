`timescale 1ns / 10ps

module lds_regs_gate_tb;
  import lds_pkg::*;
  import lds_regs_pkg::*;

  logic clk;
  logic rst_n;
  logic [DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg_active;
  cfg_t cfg_stamp;
  logic mon_snapshot;
  logic [INDEX_W-1:0] mon_word;
  logic irq;

  lds_regs u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (1'b0),
      .penable              (1'b0),
      .pwrite               (1'b0),
      .paddr                ('0),
      .pwdata               ('0),
      .pstrb                ('0),
      .pprot                ('0),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .regs_fsync_cfg_active(cfg_active),
      .regs_fsync_cfg_stamp (cfg_stamp),
      .fsync_regs_sf_start  (1'b0),
      .fsync_regs_locked    (1'b0),
      .fsync_regs_stat      ('0),
      .foe_regs_stat        ('0),
      .mon_regs_event       ('0),
      .mon_regs_rdata       ('0),
      .regs_mon_snapshot    (mon_snapshot),
      .regs_mon_word        (mon_word),
      .irq                  (irq)
  );

  // every output is control or configuration
  localparam int unsigned CONTROL_W = DATA_W + 2 + 2 * $bits(cfg_t) + 1 + INDEX_W + 1;

  lds_gate_check #(
      .NAME     ("regs"),
      .CONTROL_W(CONTROL_W)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({prdata, pready, pslverr, cfg_active, cfg_stamp, mon_snapshot, mon_word, irq}),
      .flushed(1'b0)
  );

endmodule
