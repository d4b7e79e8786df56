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
    input logic due_take,
    input logic due_ready,
    input nat_t nat,
    input logic hit,
    input logic abandon,
    input logic sf_start
);

  logic result_ok;
  logic result_miss;
  logic [4:0] matches_q;
  logic [4:0] misses_q;
  logic [4:0] lock_misses_q;
  logic [4:0] excess_q;

  assign result_ok   = result_valid && (result_tag == epoch);
  assign result_miss = result_ok && !result_match;

  // results of the current framing since the hit and since the lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matches_q <= '0;
      misses_q <= '0;
      lock_misses_q <= '0;
      excess_q <= '0;
    end else if (advance) begin
      if (hit_take || state != SYNC_VERIFY) begin
        matches_q <= '0;
      end else if (result_ok) begin
        matches_q <= result_match ? matches_q + 1'b1 : '0;
      end
      if (state != SYNC_LOCK) begin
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
        if (!result_match) begin
          excess_q <= excess_q + 1'b1;
        end else if (excess_q != '0) begin
          excess_q <= excess_q - 1'b1;
        end
      end
    end
  end

  // lock needs K consecutive matches
  assert property (@(posedge clk) disable iff (!rst_n)
    !(advance && state == SYNC_VERIFY && state_next == SYNC_LOCK &&
      !(result_ok && result_match && matches_q + 5'd1 >= {1'b0, sync_k})));

  // L consecutive misses always drop the lock
  assert property (@(posedge clk) disable iff (!rst_n)
    !(advance && state == SYNC_LOCK && result_miss && 6'(misses_q) + 6'd1 >= 6'(sync_l) &&
      state_next != SYNC_HUNT));

  // never fewer than L misses since the lock
  assert property (@(posedge clk) disable iff (!rst_n)
    !(advance && state == SYNC_LOCK && state_next != SYNC_LOCK &&
      !(result_miss && 6'(lock_misses_q) + 6'd1 >= 6'(sync_l))));

  // the drop comes exactly when the excess of misses over matches reaches L
  assert property (@(posedge clk) disable iff (!rst_n)
    !(advance && state == SYNC_LOCK &&
      ((state_next != SYNC_LOCK) != (result_miss && 6'(excess_q) + 6'd1 >= 6'(sync_l)))));

  // no direct lock from the hunt
  assert property (@(posedge clk) disable iff (!rst_n) !(state == SYNC_HUNT && state_next == SYNC_LOCK));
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

endmodule

bind lds_fsync lds_fsync_chk #(
    .TAG_W(EPOCH_W)
) u_fsync_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance     (decide_q),
    .state       (state_q),
    .state_next  (state_n),
    .result_valid(due_valid),
    .result_tag  (due_tag),
    .result_match(due_match),
    .epoch       (epoch_q),
    .sync_k      (regs_fsync_cfg_active.sync_k),
    .sync_l      (regs_fsync_cfg_active.sync_l),
    .hit_take    (hit_take),
    .due_take    (due_take),
    .due_ready   (!queue_bypass || result_valid),
    .nat         (fsync_foe_nat),
    .hit         (fsync_foe_hit),
    .abandon     (fsync_foe_abandon),
    .sf_start    (fsync_regs_sf_start)
);
