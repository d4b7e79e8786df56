`timescale 1ns / 10ps

module lds_pll_gate_tb;
  import lds_pkg::*;
  import lds_pll_pkg::*;

  logic clk;
  logic rst_n;
  lane_ctl_t bps_ctl;
  lane_ctl_t bps_next_ctl;
  lock_flags_t slip_lock;
  sof_head_t xout_head;
  pll_stat_t mon_stat;
  iq_stat_t iq_stat;

  lds_pll u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .foe_pll_tap       ('0),
      .foe_pll_correction('0),
      .foe_pll_window    ('0),
      .xin_pll_next_buf  (1'b0),
      .xin_pll_accept    (1'b0),
      .xin_pll_ctl       ('0),
      .xin_pll_data      ('0),
      .xin_pll_tag       ('0),
      .pll_bps_ctl       (bps_ctl),
      .pll_bps_pq        (),
      .pll_bps_tag       (),
      .pll_bps_next_ctl  (bps_next_ctl),
      .pll_bps_next_cfg  (),
      .pll_slip_end      (),
      .pll_slip_lock     (slip_lock),
      .pll_xout_head     (xout_head),
      .pll_mon_stat      (mon_stat),
      .iq_mon_stat       (iq_stat)
  );

  // The lane data, the end phases and the tag are loaded at the first symbol of a sub-block,
  // and the configuration of the next cycle is taken from the tag, so none of them is checked.
  lds_gate_check #(
      .NAME     ("pll"),
      .CONTROL_W($bits(bps_ctl) + $bits(bps_next_ctl) + $bits(slip_lock) + $bits(xout_head) +
                 $bits(mon_stat) + $bits(iq_stat))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({bps_ctl, bps_next_ctl, slip_lock, xout_head, mon_stat, iq_stat}),
      .flushed(1'b0)
  );

endmodule
