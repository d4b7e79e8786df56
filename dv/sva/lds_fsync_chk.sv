module lds_fsync_chk
  import lds_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input sync_state_e state,
    input sync_state_e state_next,
    input logic result_valid,
    input logic [TAG_W-1:0] result_tag,
    input logic result_match,
    input logic [TAG_W-1:0] epoch,
    input logic [3:0] sync_k,
    input logic [3:0] sync_l,
    input logic hit_take,
    input logic cand_held,
    input logic [TAG_W-1:0] cand_epoch,
    input logic cand_result_valid,
    input logic [TAG_W-1:0] cand_result_tag,
    input logic cand_result_match,
    input logic cand_take,
    input logic switch_take,
    input logic due_take,
    input logic due_ready,
    input nat_t nat,
    input logic hit,
    input logic abandon,
    input logic sf_start
);

  logic result_ok;
  logic result_miss;
  logic cand_ok;
  logic [4:0] matches_q;
  logic [4:0] misses_q;
  logic [4:0] lock_misses_q;
  logic [4:0] excess_q;
  logic [4:0] excess_after;
  logic [4:0] cand_matches_q;
  logic [5:0] cand_matches_now;
  logic lock_ends;

  assign result_ok = result_valid && (result_tag == epoch);
  assign result_miss = result_ok && !result_match;
  assign cand_ok = cand_held && cand_result_valid && (cand_result_tag == cand_epoch);
  assign cand_matches_now = 6'(cand_matches_q) + 6'(cand_ok && cand_result_match);
  assign lock_ends = state == SYNC_LOCK && (state_next != SYNC_LOCK || switch_take);

  always_comb begin
    excess_after = excess_q;
    if (result_miss) begin
      excess_after = excess_q + 1'b1;
    end else if (result_ok && excess_q != '0) begin
      excess_after = excess_q - 1'b1;
    end
  end

  // results of the current framing since the hit and since the lock, and of the candidate since it was taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matches_q <= '0;
      misses_q <= '0;
      lock_misses_q <= '0;
      excess_q <= '0;
      cand_matches_q <= '0;
    end else if (advance) begin
      if (hit_take || state != SYNC_VERIFY) begin
        matches_q <= '0;
      end else if (result_ok) begin
        matches_q <= result_match ? matches_q + 1'b1 : '0;
      end
      if (state != SYNC_LOCK || switch_take) begin
        misses_q <= '0;
        lock_misses_q <= '0;
        excess_q <= '0;
      end else if (result_ok) begin
        if (result_match) begin
          misses_q <= '0;
        end else if (misses_q != '1) begin
          misses_q <= misses_q + 1'b1;
        end
        if (!result_match && lock_misses_q != '1) begin
          lock_misses_q <= lock_misses_q + 1'b1;
        end
        excess_q <= excess_after;
      end
      if (cand_take || !cand_held) begin
        cand_matches_q <= '0;
      end else if (cand_ok && cand_result_match && cand_matches_q != '1) begin
        cand_matches_q <= cand_matches_q + 1'b1;
      end
    end
  end

  // lock needs K consecutive matches of the framing that it locks
  assert property (@(posedge clk) disable iff (!rst_n)
    !(advance && state == SYNC_VERIFY && state_next == SYNC_LOCK &&
      !(result_ok && result_match && matches_q + 5'd1 >= {1'b0, sync_k})));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(advance && switch_take && !(cand_matches_now >= {2'b0, sync_k})));

  // L consecutive misses always end the lock
  assert property (@(posedge clk) disable iff (!rst_n)
    !(advance && state == SYNC_LOCK && result_miss && 6'(misses_q) + 6'd1 >= 6'(sync_l) &&
      state_next != SYNC_HUNT && !switch_take));

  // never fewer than L misses since the lock, except by a switch with an excess of three
  assert property (@(posedge clk) disable iff (!rst_n)
    !(advance && lock_ends && !(result_miss && 6'(lock_misses_q) + 6'd1 >= 6'(sync_l)) &&
      !(switch_take && excess_after >= 5'd3)));

  // without a switch the lock ends exactly when the excess of misses over matches reaches L
  assert property (@(posedge clk) disable iff (!rst_n)
    !(advance && state == SYNC_LOCK && !switch_take &&
      ((state_next != SYNC_LOCK) != (result_miss && 6'(excess_q) + 6'd1 >= 6'(sync_l)))));

  // no lock from the hunt except by a switch
  assert property (@(posedge clk) disable iff (!rst_n)
    !(state == SYNC_HUNT && state_next == SYNC_LOCK && !switch_take));
  assert property (@(posedge clk) disable iff (!rst_n) !(sf_start && state_next != SYNC_LOCK));

  // a head result is always back before the decision that uses it
  assert property (@(posedge clk) disable iff (!rst_n) !(due_take && !due_ready));

  // aligned stream
  logic seen_q;
  logic [BEAT_W-1:0] last_beat_q;
  logic in_progress_q;
  logic follows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      last_beat_q <= '0;
      in_progress_q <= 1'b0;
    end else begin
      if (nat.valid) begin
        seen_q <= 1'b1;
        last_beat_q <= nat.beat;
      end
      if (nat.sof) begin
        in_progress_q <= 1'b1;
      end else if (nat.eof || abandon) begin
        in_progress_q <= 1'b0;
      end
    end
  end

  assign follows = (nat.beat == last_beat_q + 1'b1) ||
      (nat.beat == '0 && (last_beat_q == BEAT_W'(S_MAX - 1) || last_beat_q == BEAT_W'(S_MAX / 2 - 1)));

  assert property (@(posedge clk) disable iff (!rst_n) !(nat.valid && !hit && seen_q && !follows));
  assert property (@(posedge clk) disable iff (!rst_n) !(nat.sof && !(nat.valid && nat.beat == '0)));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(nat.eof && !(nat.valid && (nat.beat == BEAT_W'(S_MAX - 1) || nat.beat == BEAT_W'(S_MAX / 2 - 1)))));
  assert property (@(posedge clk) disable iff (!rst_n) !(nat.sb_first && !nat.valid));
  assert property (@(posedge clk) disable iff (!rst_n) !(nat.sb_miss && !nat.sb_first));
  assert property (@(posedge clk) disable iff (!rst_n) !(abandon && nat.valid));
  assert property (@(posedge clk) disable iff (!rst_n) !(abandon && !in_progress_q));
  assert property (@(posedge clk) disable iff (!rst_n) !(nat.sof && in_progress_q));
  assert property (@(posedge clk) disable iff (!rst_n) !(nat.eof && !in_progress_q));
  assert property (@(posedge clk) disable iff (!rst_n) !(hit && !nat.valid));

  cand_switch_locked: cover property (@(posedge clk) disable iff (!rst_n)
    advance && switch_take && state == SYNC_LOCK);

endmodule

bind lds_fsync lds_fsync_chk #(
    .TAG_W(EPOCH_W)
) u_fsync_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .advance          (decide_q),
    .state            (state_q),
    .state_next       (state_n),
    .result_valid     (due_valid),
    .result_tag       (due_tag),
    .result_match     (due_match),
    .epoch            (epoch_q),
    .sync_k           (regs_fsync_cfg_active.sync_k),
    .sync_l           (regs_fsync_cfg_active.sync_l),
    .hit_take         (hit_take),
    .cand_held        (cand_held),
    .cand_epoch       (cand_epoch),
    .cand_result_valid(cand_result_valid),
    .cand_result_tag  (cand_result_tag),
    .cand_result_match(cand_result_match),
    .cand_take        (cand_take),
    .switch_take      (switch_take),
    .due_take         (due_take),
    .due_ready        (!queue_bypass || result_valid),
    .nat              (fsync_foe_nat),
    .hit              (fsync_foe_hit),
    .abandon          (fsync_foe_abandon),
    .sf_start         (fsync_regs_sf_start)
);
