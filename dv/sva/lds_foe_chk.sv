module lds_foe_chk
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic beat_hit,
    input logic boundary,
    input logic apply,
    input logic signed [FREQ_W-1:0] beat_word,
    input logic signed [FREQ_W-1:0] word,
    input logic [PHASE_W-1:0] phase1,
    input logic signed [FREQ_W-1:0] word1,
    input logic [LANES-1:0][PHASE_W-1:0] lane_phase,
    input logic angle_busy,
    input logic window_restart,
    input logic window_head,
    input logic signed [FREQ_W-1:0] result_word,
    input head_tap_t tap
);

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

  // base phase advances by LANES words per beat
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid1_q && !hit1_q && seen_q && phase1 != last_phase_q + (PHASE_W'(last_word_q) << LANE_W)));
  assert property (@(posedge clk) disable iff (!rst_n) !(hit1_q && phase1 != '0));

  // lane i is i words past the base
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
      !(warm_q[2] && lane_phase[lane] !=
        phase3_q + PHASE_W'(1 << (PHASE_W - TRIG_IDX_W - 1)) + PHASE_W'(lane) * PHASE_W'(word3_q)));
  end

  // the word moves only at a boundary and stays in range
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_valid && !apply && beat_word != word));
  assert property (@(posedge clk) disable iff (!rst_n) !(apply && !boundary));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(word > FREQ_W'(FREQ_LIMIT) || word < -FREQ_W'(FREQ_LIMIT)));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(result_word > FREQ_W'(FREQ_LIMIT) || result_word < -FREQ_W'(FREQ_LIMIT)));

  // the angle of a window finishes before the next boundary
  assert property (@(posedge clk) disable iff (!rst_n) !(boundary && angle_busy));

  assert property (@(posedge clk) disable iff (!rst_n) !(tap.valid && !tap.sb_first));

  // the window accumulator holds fewer than 4 LANES heads, which its width assumes
  logic [LANE_W+2:0] window_heads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_heads_q <= '0;
    end else if (window_restart) begin
      window_heads_q <= (LANE_W + 3)'(window_head);
    end else if (window_head && window_heads_q != '1) begin
      window_heads_q <= window_heads_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) window_heads_q < (LANE_W + 3)'(4 * LANES));

endmodule

bind lds_foe lds_foe_chk u_foe_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .beat_valid    (fsync_foe_nat.valid),
    .beat_hit      (fsync_foe_hit),
    .boundary      (boundary),
    .apply         (apply),
    .beat_word     (beat_word),
    .word          (word_q),
    .phase1        (phase1_q),
    .word1         (word1_q),
    .lane_phase    (lane_phase3_q),
    .angle_busy    (u_angle.busy_q),
    .window_restart(window3_q.restart),
    .window_head   (window3_q.head),
    .result_word   (result_word),
    .tap           (foe_pll_tap)
);
