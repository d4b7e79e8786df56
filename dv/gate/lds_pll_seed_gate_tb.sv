`timescale 1ns / 10ps

module lds_pll_seed_gate_tb;
  import lds_pkg::*;
  import lds_pll_pkg::*;

  logic clk;
  logic rst_n;
  logic [POLS-1:0][LANES-1:0] lane_departed;

  lds_pll_seed u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sample          (1'b0),
      .lane_integ      ('0),
      .start           (1'b0),
      .start_number    ('0),
      .start_s_half    (1'b0),
      .first_after_lock(1'b0),
      .foe_delta       ('0),
      .correction      ('0),
      .window          ('0),
      .lane_lost       ('0),
      .drift_enable    (1'b0),
      .lane_departed   (lane_departed),
      .seed            ()
  );

  // the departure flags force the lock flags of the lanes, while every seed is formed from the
  // lane samples before a lane loads it
  lds_gate_check #(
      .NAME     ("pll_seed"),
      .CONTROL_W($bits(lane_departed))
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(lane_departed),
      .flushed(1'b0)
  );

endmodule
