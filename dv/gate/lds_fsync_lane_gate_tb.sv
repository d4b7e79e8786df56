`timescale 1ns / 10ps

module lds_fsync_lane_gate_tb;
  import lds_pkg::*;

  // Icarus does not parse the functions of lds_fsync_pkg, so its widths are repeated here. A
  // width that differs from the netlist port fails the run on the port warning.
  localparam int unsigned PROD_W = 11;
  localparam int unsigned PAIR_ENERGY_W = 12;
  localparam int unsigned SUM_W = 15;
  localparam int unsigned ESUM_W = 16;
  localparam int unsigned BODY_MAX = S_MAX / P_MIN - 1;

  logic clk;
  logic rst_n;
  logic [POLS-1:0][2*PROD_W-1:0] lag;
  logic [PAIR_ENERGY_W-1:0] lag_energy;
  logic [3:0][2*SUM_W-1:0] head_sum;
  logic [ESUM_W-1:0] head_energy;
  logic [BODY_MAX-1:0][2*SUM_W-1:0] body_sum;
  logic [PAIR_ENERGY_W-1:0] body_energy;
  logic pass;

  // The lane has no reset and every output, pass_q included, is unknown until beats have
  // filled the four stages of the threshold test. lds_fsync takes a hit only once its reset
  // hunt age has passed them. Every beat is valid here, so the outputs must flush.
  lds_fsync_lane u_dut (
      .clk          (clk),
      .beat_valid   (1'b1),
      .window_here  ('0),
      .window_next  ('0),
      .back         ('0),
      .head_pattern ('0),
      .body_pattern ('0),
      .ahead_lag    ('0),
      .ahead_energy ('0),
      .final_zh     ('0),
      .final_w      ('0),
      .final_e      ('0),
      .final_eh     ('0),
      .final_weakest('0),
      .hunt_thr     ('0),
      .lag_q        (lag),
      .lag_energy_q (lag_energy),
      .head_sum     (head_sum),
      .head_energy  (head_energy),
      .body_sum     (body_sum),
      .body_energy_q(body_energy),
      .pass_q       (pass)
  );

  lds_gate_check #(
      .NAME        ("lane_fsync"),
      .FLUSH_W     ($bits(lag) + 2 * PAIR_ENERGY_W + $bits(head_sum) + ESUM_W +
                    $bits(body_sum) + 1),
      .FLUSH_CYCLES(4)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed({lag, lag_energy, head_sum, head_energy, body_sum, body_energy, pass})
  );

endmodule
