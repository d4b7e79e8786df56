module lds_fsync_formal
  import lds_pkg::*;
(
    input logic       clk,
    input logic       advance,
    input logic       result_valid,
    input logic [1:0] result_tag,
    input logic       result_match,
    input logic       cand_result_valid,
    input logic [1:0] cand_result_tag,
    input logic       cand_result_match,
    input logic       cand_clear,
    input logic       cand_sf_last,
    input logic       hunt_hit,
    input logic       hunt_ready,
    input logic       hunt_locked_framing,
    input logic [3:0] sync_k,
    input logic [3:0] sync_l
);

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  sync_state_e state;
  sync_state_e state_next;
  logic [1:0] epoch;
  logic hit_take;
  logic drop;
  logic gained;
  logic lost;
  logic miss_event;
  logic cand_held;
  logic [1:0] cand_epoch;
  logic cand_take;
  logic switch_take;

  lds_fsync_state #(
      .TAG_W(2)
  ) u_state (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            (advance),
      .result_valid       (result_valid),
      .result_tag         (result_tag),
      .result_match       (result_match),
      .cand_result_valid  (cand_result_valid),
      .cand_result_tag    (cand_result_tag),
      .cand_result_match  (cand_result_match),
      .cand_clear         (cand_clear),
      .cand_sf_last       (cand_sf_last),
      .hunt_hit           (hunt_hit),
      .hunt_ready         (hunt_ready),
      .hunt_locked_framing(hunt_locked_framing),
      .sync_k             (sync_k),
      .sync_l             (sync_l),
      .state              (state),
      .state_next         (state_next),
      .epoch              (epoch),
      .hit_take           (hit_take),
      .drop               (drop),
      .gained             (gained),
      .lost               (lost),
      .miss_event         (miss_event),
      .cand_held          (cand_held),
      .cand_epoch         (cand_epoch),
      .cand_take          (cand_take),
      .switch_take        (switch_take)
  );

  // results of the current framing since the hit and since the lock, and of the candidate since it was taken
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
  assert property (@(posedge clk) !rst_n ||
    !(advance && state == SYNC_VERIFY && state_next == SYNC_LOCK &&
      !(result_ok && result_match && matches_q + 5'd1 >= {1'b0, sync_k})));
  assert property (@(posedge clk) !rst_n ||
    !(advance && switch_take && !(cand_matches_now >= {2'b0, sync_k})));
  assert property (@(posedge clk) !rst_n ||
    !(advance && state != SYNC_LOCK && state_next == SYNC_LOCK && state != SYNC_VERIFY && !switch_take));

  // L consecutive misses always end the lock
  assert property (@(posedge clk) !rst_n ||
    !(advance && state == SYNC_LOCK && result_miss && 6'(misses_q) + 6'd1 >= 6'(sync_l) &&
      state_next != SYNC_HUNT && !switch_take));

  // never fewer than L misses since the lock, except by a switch with an excess of three
  assert property (@(posedge clk) !rst_n ||
    !(advance && lock_ends && !(result_miss && 6'(lock_misses_q) + 6'd1 >= 6'(sync_l)) &&
      !(switch_take && excess_after >= 5'd3)));

  // without a switch the lock ends exactly when the excess of misses over matches reaches L
  assert property (@(posedge clk) !rst_n ||
    !(advance && state == SYNC_LOCK && !switch_take &&
      ((state_next != SYNC_LOCK) != (result_miss && 6'(excess_q) + 6'd1 >= 6'(sync_l)))));
  assert property (@(posedge clk) !rst_n ||
    !(advance && state == SYNC_LOCK && switch_take &&
      !(excess_after >= 5'd3 || (result_miss && 6'(excess_q) + 6'd1 >= 6'(sync_l)))));

  // a candidate comes only from a hit in LOCK on another framing, one at a time
  assert property (@(posedge clk) !rst_n ||
    !(advance && cand_take &&
      !(state == SYNC_LOCK && !cand_held && hunt_hit && hunt_ready && !hunt_locked_framing)));
  assert property (@(posedge clk) !rst_n || !(cand_held && state == SYNC_VERIFY));

  // a hit in LOCK becomes the candidate whatever the result of the same decision
  assert property (@(posedge clk) !rst_n ||
    !(advance && state == SYNC_LOCK && hunt_hit && hunt_ready && !cand_held && !hunt_locked_framing &&
      !cand_clear && !cand_take));

  // never a switch onto the last beat of the candidate superframe
  assert property (@(posedge clk) !rst_n || !(switch_take && cand_sf_last));

  // no lock from the hunt except by a switch
  assert property (@(posedge clk) !rst_n || !(state == SYNC_HUNT && state_next == SYNC_LOCK && !switch_take));
  assert property (@(posedge clk) !rst_n || state != 2'd3);

  // the state only moves on a beat
  sync_state_e state_q;
  logic advance_q;
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= SYNC_HUNT;
      advance_q <= 1'b0;
      started_q <= 1'b0;
    end else begin
      state_q   <= state;
      advance_q <= advance;
      started_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) !rst_n || !started_q || advance_q || state == state_q);

endmodule
