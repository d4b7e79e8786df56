module lds_foe_chk
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic beat_hit,
    input logic beat_eof,
    input logic boundary,
    input logic apply,
    input logic kept,
    input logic word_tracked,
    input logic track_apply,
    input logic frame_missed,
    input logic long_gap,
    input logic relock,
    input logic signed [FREQ_W-1:0] word_next,
    input logic signed [FREQ_W-1:0] beat_word,
    input logic signed [FREQ_W-1:0] word,
    input logic [PHASE_W-1:0] phase1,
    input logic signed [FREQ_W-1:0] word1,
    input logic [LANES-1:0][PHASE_W-1:0] lane_phase,
    input logic [PHASE_W-1:0] nco_phase,
    input logic signed [FREQ_W-1:0] nco_word,
    input logic combine_busy,
    input logic coarse_busy,
    input logic span_busy,
    input logic far_busy,
    input logic update_busy,
    input logic window_copy,
    input logic result_valid,
    input logic window_add,
    input logic [FHEADS_W-1:0] window_heads,
    input logic [FHEADS_W-1:0] window_far,
    input logic [POLS-1:0][FCOUNT_W-1:0] window_count_a,
    input logic [POLS-1:0][FCOUNT_W-1:0] window_count_b,
    input logic [POLS-1:0][FCOUNT_W-1:0] window_span_count_a,
    input logic [POLS-1:0][FCOUNT_W-1:0] window_span_count_b,
    input logic signed [FREQ_W-1:0] result_word,
    input head_tap_t tap,
    input foe_stat_t stat
);

  localparam int unsigned RESULT_DELAY = 33;
  localparam int unsigned HIT_DELAY = 3;

  // accumulator properties, shared with the proof of dv/formal/nco
  lds_foe_nco_chk u_nco_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_valid),
      .beat_hit   (beat_hit),
      .apply      (apply),
      .word       (word),
      .beat_word  (beat_word),
      .phase1     (phase1),
      .word1      (word1),
      .lane_phase (lane_phase),
      .phase_state(nco_phase),
      .word_state (nco_word)
  );

  // the word moves only at a boundary and stays in range
  assert property (@(posedge clk) disable iff (!rst_n) !(apply && !boundary));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(word > FREQ_W'(FREQ_LIMIT) || word < -FREQ_W'(FREQ_LIMIT)));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(result_word > FREQ_W'(FREQ_LIMIT) || result_word < -FREQ_W'(FREQ_LIMIT)));

  // a kept acquisition leaves the word as it is
  assert property (@(posedge clk) disable iff (!rst_n) !(apply && kept && word_next != word));

  // K after a long gap and after a tracked superframe with a missed head
  assert property (@(posedge clk) disable iff (!rst_n) long_gap && !beat_valid |=> !word_tracked);
  assert property (@(posedge clk) disable iff (!rst_n)
    track_apply && frame_missed && !long_gap |=> word_tracked == $past(word_tracked));

  // a hit after a long gap finds K clear and holds no relock word
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_hit && long_gap |=> !relock);

  // the estimate of a window is ready before the next boundary, a fixed time after its copy
  logic [RESULT_DELAY:1] copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= '0;
    end else begin
      copy_q <= {copy_q[RESULT_DELAY-1:1], window_copy};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    !(boundary && (combine_busy || coarse_busy || span_busy || far_busy || update_busy)));

  // a hit cancels the update of the old framing, and its close beats still in the head pipeline make no copy
  logic [HIT_DELAY:1] hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= '0;
    end else begin
      hit_q <= {hit_q[HIT_DELAY-1:1], beat_valid && beat_hit};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    !(hit_q != '0 && (combine_busy || coarse_busy || span_busy || far_busy || update_busy)));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(window_copy && ((beat_valid && beat_hit) || hit_q != '0)));

  // the correction taken at an eof beat is the final word of its superframe
  assert property (@(posedge clk) disable iff (!rst_n)
    !(beat_eof && (combine_busy || coarse_busy || span_busy || far_busy || update_busy)));
  assert property (@(posedge clk) disable iff (!rst_n) !(result_valid && !copy_q[RESULT_DELAY]));

  assert property (@(posedge clk) disable iff (!rst_n) !(tap.valid && !tap.sb_first));

  // outcomes of the agreement check come with an update that made the check
  assert property (@(posedge clk) disable iff (!rst_n) !(stat.checked && !stat.update));
  assert property (@(posedge clk) disable iff (!rst_n) !((stat.disagree || stat.failed) && !stat.checked));

  // window counts within the widths of the sums, fewer than 4 LANES heads
  assert property (@(posedge clk) disable iff (!rst_n) !(window_add && window_heads == '1));
  assert property (@(posedge clk) disable iff (!rst_n) window_far <= window_heads);
  for (genvar pol = 0; pol < POLS; pol++) begin : g_count
    assert property (@(posedge clk) disable iff (!rst_n)
      (FCOUNT_W + 1)'(window_count_a[pol]) + (FCOUNT_W + 1)'(window_count_b[pol]) <=
          (FCOUNT_W + 1)'(3 * (FCOUNT_W + 1)'(window_heads)));
    assert property (@(posedge clk) disable iff (!rst_n)
      (FCOUNT_W + 1)'(window_span_count_a[pol]) + (FCOUNT_W + 1)'(window_span_count_b[pol]) <=
          (FCOUNT_W + 1)'(window_heads));
  end

endmodule

bind lds_foe lds_foe_chk u_foe_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .beat_valid         (fsync_foe_nat.valid),
    .beat_hit           (fsync_foe_hit),
    .beat_eof           (fsync_foe_nat.valid && fsync_foe_nat.eof),
    .boundary           (boundary),
    .apply              (apply),
    .kept               (kept_next_q),
    .word_tracked       (word_tracked_q),
    .track_apply        (track_apply),
    .frame_missed       (frame_missed_q),
    .long_gap           (idle_q == IDLE_W'(S_MAX)),
    .relock             (relock_q),
    .word_next          (word_next_q),
    .beat_word          (beat_word),
    .word               (word_q),
    .phase1             (phase1_q),
    .word1              (word1_q),
    .lane_phase         (lane_phase3_q),
    .nco_phase          (u_nco.phase_q),
    .nco_word           (u_nco.word_q),
    .combine_busy       (u_window.combine_q != '0),
    .coarse_busy        (u_update.u_coarse_angle.busy_q),
    .span_busy          (u_update.u_span_angle.busy_q),
    .far_busy           (u_update.u_far_angle.busy_q),
    .update_busy        (u_update.valid_q != '0),
    .window_copy        (u_window.copy),
    .result_valid       (u_update.result_valid),
    .window_add         (u_window.share.head && !u_window.share.restart),
    .window_heads       (u_window.heads_q),
    .window_far         (u_window.far_count_q),
    .window_count_a     (u_window.count_a_q),
    .window_count_b     (u_window.count_b_q),
    .window_span_count_a(u_window.span_count_a_q),
    .window_span_count_b(u_window.span_count_b_q),
    .result_word        (result_word),
    .tap                (foe_pll_tap),
    .stat               (foe_mon_stat)
);
