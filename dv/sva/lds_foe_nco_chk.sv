module lds_foe_nco_chk
  import lds_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic beat_hit,
    input logic apply,
    input logic signed [FREQ_W-1:0] word,
    input logic signed [FREQ_W-1:0] beat_word,
    input logic [PHASE_W-1:0] phase1,
    input logic signed [FREQ_W-1:0] word1,
    input logic [LANES-1:0][PHASE_W-1:0] lane_phase,
    input logic [PHASE_W-1:0] phase_state,
    input logic signed [FREQ_W-1:0] word_state
);

  // shadow of the previous beat and of the lane pipeline
  logic [2:0] warm_q;
  logic valid1_q;
  logic hit1_q;
  logic seen_q;
  logic [PHASE_W-1:0] last_phase_q;
  logic signed [FREQ_W-1:0] last_word_q;
  logic [PHASE_W-1:0] phase2_q;
  logic [PHASE_W-1:0] phase3_q;
  logic signed [FREQ_W-1:0] word2_q;
  logic signed [FREQ_W-1:0] word3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= '0;
      valid1_q <= 1'b0;
      hit1_q <= 1'b0;
      seen_q <= 1'b0;
      last_phase_q <= '0;
      last_word_q <= '0;
    end else begin
      warm_q   <= {warm_q[1:0], 1'b1};
      valid1_q <= beat_valid;
      hit1_q   <= beat_valid && beat_hit;
      if (valid1_q) begin
        seen_q <= 1'b1;
        last_phase_q <= phase1;
        last_word_q <= word1;
      end
    end
  end

  always_ff @(posedge clk) begin
    phase2_q <= phase1;
    phase3_q <= phase2_q;
    word2_q  <= word1;
    word3_q  <= word2_q;
  end

  // base phase of beat t + 1 is the phase of beat t plus LANES words
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid1_q && !hit1_q && seen_q && phase1 != last_phase_q + (PHASE_W'(last_word_q) << LANE_W)));
  assert property (@(posedge clk) disable iff (!rst_n) !(hit1_q && phase1 != '0));

  // lane i is i words past the base, with the half-step rounding offset
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
      !(warm_q[2] && lane_phase[lane] !=
        phase3_q + PHASE_W'(1 << (PHASE_W - TRIG_IDX_W - 1)) + PHASE_W'(lane) * PHASE_W'(word3_q)));
  end

  // accumulator state between beats, needed for induction
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid1_q && phase_state != phase1 + (PHASE_W'(word1) << LANE_W)));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(!valid1_q && seen_q && phase_state != last_phase_q + (PHASE_W'(last_word_q) << LANE_W)));
  assert property (@(posedge clk) disable iff (!rst_n) !(valid1_q && word_state != word1));
  assert property (@(posedge clk) disable iff (!rst_n) !(!valid1_q && seen_q && word_state != last_word_q));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(!seen_q && !valid1_q && (phase_state != '0 || word_state != '0)));

  // the word changes only where it is applied
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_valid && !apply && beat_word != word));

endmodule
