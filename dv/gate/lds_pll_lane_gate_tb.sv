`timescale 1ns / 10ps

module lds_pll_lane_gate_tb;
  import lds_pkg::*;
  import lds_pll_pkg::*;

  logic clk;
  logic rst_n;
  logic [1:0] lane_lock;

  lds_pll_lane u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_r         ('0),
      .in_c         ('0),
      .load         (1'b0),
      .load_phase   ('0),
      .load_integ   ('0),
      .product_valid(1'b0),
      .table_valid  (1'b0),
      .filter_use   (1'b0),
      .filter_kp    ('0),
      .filter_ki    ('0),
      .filter_joint (1'b0),
      .rotate_valid (1'b0),
      .slice_valid  (1'b0),
      .slice_fmt    ('0),
      .detect_valid (1'b0),
      .detect_fmt   ('0),
      .partner_err  ('0),
      .lock_valid   (1'b0),
      .lock_restart (1'b0),
      .lock_close   (1'b0),
      .lock_parity  (1'b0),
      .lock_enable  (1'b0),
      .lock_bound   ('0),
      .lock_limit   ('0),
      .lane_pq      (),
      .lane_err     (),
      .lane_integ   (),
      .lane_phase   (),
      .lane_lock    (lane_lock)
  );

  // the lock flags erase segments, while the data outputs are loaded before they are used
  lds_gate_check #(
      .NAME     ("lane_pll"),
      .CONTROL_W(2)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(lane_lock),
      .flushed(1'b0)
  );

endmodule
