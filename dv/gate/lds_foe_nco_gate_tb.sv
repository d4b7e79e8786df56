`timescale 1ns / 10ps

module lds_foe_nco_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  logic signed [FREQ_W-1:0] word;
  logic signed [FREQ_W-1:0] beat_word;
  logic [PHASE_W-1:0] phase1;
  logic signed [FREQ_W-1:0] word1;
  logic [LANES-1:0][PHASE_W-1:0] lane_phase;

  lds_foe_nco u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(1'b0),
      .beat_hit  (1'b0),
      .apply     (1'b0),
      .word_next ('0),
      .word      (word),
      .beat_word (beat_word),
      .phase1    (phase1),
      .word1     (word1),
      .lane_phase(lane_phase)
  );

  // the tap and lane phases have no reset and follow the reset accumulators
  lds_gate_check #(
      .NAME        ("foe_nco"),
      .CONTROL_W   (2 * FREQ_W),
      .FLUSH_W     ($bits(phase1) + $bits(word1) + $bits(lane_phase)),
      .FLUSH_CYCLES(4)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({word, beat_word}),
      .flushed({phase1, word1, lane_phase})
  );

endmodule
