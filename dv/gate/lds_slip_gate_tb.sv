`timescale 1ns / 10ps

module lds_slip_gate_tb;
  import lds_pkg::*;
  import lds_slip_pkg::*;

  logic clk;
  logic rst_n;
  lane_ctl_t ctl;
  side_wr_t side;
  end_wr_t end_write;
  slip_stat_t stat;

  lds_slip u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .bps_slip_ctl     ('0),
      .bps_slip_pq      ('0),
      .bps_slip_tag     ('0),
      .bps_slip_angle   ('0),
      .bps_slip_fit     ('0),
      .pll_slip_end     ('0),
      .pll_slip_lock    ('0),
      .bps_slip_next_ctl('0),
      .bps_slip_next_cfg('0),
      .slip_xout_ctl    (ctl),
      .slip_xout_pq     (),
      .slip_xout_tag    (),
      .slip_xout_side   (side),
      .slip_xout_end    (end_write),
      .slip_mon_stat    (stat)
  );

  // the end check results and phases are written before their valid is raised
  lds_gate_check #(
      .NAME     ("slip"),
      .CONTROL_W($bits(ctl) + $bits(side) + 1 + $bits(stat))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({ctl, side, end_write.valid, stat}),
      .flushed(1'b0)
  );

endmodule
