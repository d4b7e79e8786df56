`timescale 1ns / 10ps

module lds_bps_lane_gate_tb;
  import lds_pkg::*;
  import lds_bps_pkg::*;

  logic clk;
  logic rst_n;
  lane_cmd_t command;
  pq_t lane_pq;
  logic [END_W-1:0] lane_angle;
  logic [FIT_W-1:0] lane_fit;

  lds_bps_lane u_dut (
      .clk            (clk),
      .ctl_lane_cmd   (command),
      .pll_lane_pq    ('0),
      .lane_slip_pq   (lane_pq),
      .lane_slip_angle(lane_angle),
      .lane_slip_fit  (lane_fit)
  );

  // The lane has no reset and no control output, and every stage moves only on its command
  // enable. The command holds every enable, clear and first flag high, so that each stage is
  // loaded from known values and the outputs must flush.
  always_comb begin
    command = '1;
    command.delay_tap = '0;
  end

  lds_gate_check #(
      .NAME        ("lane_bps"),
      .FLUSH_W     ($bits(lane_pq) + END_W + FIT_W),
      .FLUSH_CYCLES(128)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed({lane_pq, lane_angle, lane_fit})
  );

endmodule
