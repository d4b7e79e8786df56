module lds_fsync_formal
  import lds_pkg::*;
(
    input logic       clk,
    input logic       advance,
    input logic       result_valid,
    input logic [1:0] result_tag,
    input logic       result_match,
    input logic       hunt_hit,
    input logic       hunt_ready,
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

  lds_fsync_state #(
      .TAG_W(2)
  ) u_state (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .result_valid(result_valid),
      .result_tag  (result_tag),
      .result_match(result_match),
      .hunt_hit    (hunt_hit),
      .hunt_ready  (hunt_ready),
      .sync_k      (sync_k),
      .sync_l      (sync_l),
      .state       (state),
      .state_next  (state_next),
      .epoch       (epoch),
      .hit_take    (hit_take),
      .drop        (drop),
      .gained      (gained),
      .lost        (lost),
      .miss_event  (miss_event)
  );

  // results of the current framing since the hit and since the lock
  logic result_ok;
  logic result_miss;
  logic [4:0] matches_q;
  logic [4:0] misses_q;
  logic [4:0] lock_misses_q;
  logic [4:0] excess_q;

  assign result_ok   = result_valid && (result_tag == epoch);
  assign result_miss = result_ok && !result_match;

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
  assert property (@(posedge clk) !rst_n ||
    !(advance && state == SYNC_VERIFY && state_next == SYNC_LOCK &&
      !(result_ok && result_match && matches_q + 5'd1 >= {1'b0, sync_k})));

  // L consecutive misses always drop the lock
  assert property (@(posedge clk) !rst_n ||
    !(advance && state == SYNC_LOCK && result_miss && 6'(misses_q) + 6'd1 >= 6'(sync_l) &&
      state_next != SYNC_HUNT));

  // never fewer than L misses since the lock
  assert property (@(posedge clk) !rst_n ||
    !(advance && state == SYNC_LOCK && state_next != SYNC_LOCK &&
      !(result_miss && 6'(lock_misses_q) + 6'd1 >= 6'(sync_l))));

  // the drop comes exactly when the excess of misses over matches reaches L
  assert property (@(posedge clk) !rst_n ||
    !(advance && state == SYNC_LOCK &&
      ((state_next != SYNC_LOCK) != (result_miss && 6'(excess_q) + 6'd1 >= 6'(sync_l)))));

  // no direct lock from the hunt
  assert property (@(posedge clk) !rst_n || !(state == SYNC_HUNT && state_next == SYNC_LOCK));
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
