`timescale 1ns / 10ps

module lds_regs_gate_tb;
  import lds_pkg::*;
  import lds_regs_pkg::*;

  localparam time HALF_PERIOD = 1.25ns;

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
  int unsigned errors;

  // every input but the clock and reset stays low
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

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = !clk;
  end

  task automatic check(input string name, input logic unknown);
    if (unknown) begin
      $display("FAIL %s unknown at %0t", name, $time);
      errors++;
    end
  endtask

  task automatic check_outputs();
    check("prdata", $isunknown(prdata));
    check("pready", $isunknown(pready));
    check("pslverr", $isunknown(pslverr));
    check("regs_fsync_cfg_active", $isunknown(cfg_active));
    check("regs_fsync_cfg_stamp", $isunknown(cfg_stamp));
    check("regs_mon_snapshot", $isunknown(mon_snapshot));
    check("regs_mon_word", $isunknown(mon_word));
    check("irq", $isunknown(irq));
  endtask

  // flops start unknown, reset is released between clock edges
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (4) @(posedge clk);
    #(HALF_PERIOD / 2);
    check_outputs();
    rst_n = 1'b1;
    repeat (8) begin
      @(posedge clk);
      #(HALF_PERIOD / 2);
      check_outputs();
    end
    if (errors == 0) begin
      $display("PASS gate/regs_reset");
    end
    $finish;
  end

endmodule
