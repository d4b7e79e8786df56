`timescale 1ns / 10ps

module lds_fsync_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  logic sf_start;
  logic locked;
  nat_t nat;
  logic abandon;
  logic hit;
  logic foe_locked;
  fsync_stat_t stat;
  logic [9:0] flags;

  lds_fsync u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axis_tvalid        (1'b0),
      .s_axis_tdata         ('0),
      .regs_fsync_cfg_active('0),
      .regs_fsync_cfg_stamp ('0),
      .fsync_regs_sf_start  (sf_start),
      .fsync_regs_locked    (locked),
      .fsync_foe_nat        (nat),
      .fsync_foe_hdr        (),
      .fsync_foe_abandon    (abandon),
      .fsync_foe_hit        (hit),
      .fsync_foe_locked     (foe_locked),
      .fsync_mon_stat       (stat)
  );

  assign flags = {
    sf_start,
    locked,
    nat.valid,
    nat.sof,
    nat.eof,
    nat.sb_first,
    nat.sb_miss,
    abandon,
    hit,
    foe_locked
  };

  // the beat index, the LFSR state, the data and the header are read only under the stream flags
  lds_gate_check #(
      .NAME     ("fsync"),
      .CONTROL_W($bits(flags) + $bits(stat))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({flags, stat}),
      .flushed(1'b0)
  );

endmodule
