module lds_fsync
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        s_axis_tvalid,
    input  beat_t       s_axis_tdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // framing and sync fields only
    input  cfg_t        regs_fsync_cfg_active,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cfg_t        regs_fsync_cfg_stamp,
    output logic        fsync_regs_sf_start,
    output logic        fsync_regs_locked,
    output nat_t        fsync_foe_nat,
    output sf_hdr_t     fsync_foe_hdr,
    output logic        fsync_foe_abandon,
    output logic        fsync_foe_hit,
    output logic        fsync_foe_locked,
    output fsync_stat_t fsync_mon_stat
);

  localparam int unsigned DELAY = 7;
  localparam int unsigned AGE_W = $clog2(3 * B_MAX + FIRST_BEAT + 2);
  localparam int unsigned FIRST_SB_FULL = 3 + (FIRST_BEAT + B_MAX - 1) / B_MAX;
  localparam int unsigned FIRST_SB_HALF = 3 + (FIRST_BEAT + B_MAX / 2 - 1) / (B_MAX / 2);

  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic [BEAT_W-1:0] beat;
    logic sb_first;
    logic [LFSR_W-1:0] sb_lfsr;
    logic hit;
    logic abandon;
    logic locked;
    logic [EPOCH_W-1:0] epoch;
    beat_t data;
  } formed_t;

  // input register
  logic  in_valid_q;
  beat_t in_data_q;
  beat_t prev_q;
  logic  advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= s_axis_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_tvalid) begin
      in_data_q <= s_axis_tdata;
    end
  end

  assign advance = in_valid_q;

  // the beat formed with input beat u is decided one cycle after beat u - 1 enters, when every
  // decision input is known, and leaves once its data is complete, so nothing waits on a gap
  logic decide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q <= 1'b0;
    end else begin
      decide_q <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      prev_q <= in_data_q;
    end
  end

  // hunt
  logic hunt_restart;
  logic hunt_hit;
  logic [LANE_W-1:0] hunt_lane;

  lds_fsync_hunt u_hunt (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (advance),
      .beat_valid_next(s_axis_tvalid),
      .beat_data      (in_data_q),
      .cfg_s_half     (regs_fsync_cfg_active.s_half),
      .cfg_p_sel      (regs_fsync_cfg_active.p_sel),
      .cfg_seed       (regs_fsync_cfg_active.seed),
      .cfg_hunt_thr   (regs_fsync_cfg_active.hunt_thr),
      .hunt_restart   (hunt_restart),
      .hunt_hit       (hunt_hit),
      .hunt_lane      (hunt_lane)
  );

  // hunt age since the last restart
  logic [AGE_W-1:0] hunt_age_q;
  logic [AGE_W-1:0] hunt_need;
  logic hunt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hunt_age_q <= '0;
    end else if (hunt_restart) begin
      hunt_age_q <= '0;
    end else if (advance && hunt_age_q != '1) begin
      hunt_age_q <= hunt_age_q + 1'b1;
    end
  end

  // the hunt patterns change at the end of a restart cycle, so a pass in that cycle is stale
  assign hunt_ready = (hunt_age_q >= hunt_need) && !hunt_restart;
  assign hunt_need = regs_fsync_cfg_active.s_half ? AGE_W'(3 * (B_MAX / 2) + FIRST_BEAT) :
      AGE_W'(3 * B_MAX + FIRST_BEAT);

  // first sub-block state after a hit
  logic [LFSR_W-1:0] hit_lfsr;
  logic [BEAT_W-1:0] hit_beat;

  always_comb begin
    if (regs_fsync_cfg_active.s_half) begin
      hit_lfsr =
          sb_jump(regs_fsync_cfg_active.seed, 1'b1, regs_fsync_cfg_active.p_sel, FIRST_SB_HALF);
      hit_beat = BEAT_W'(3 * (B_MAX / 2) + FIRST_BEAT);
    end else begin
      hit_lfsr =
          sb_jump(regs_fsync_cfg_active.seed, 1'b0, regs_fsync_cfg_active.p_sel, FIRST_SB_FULL);
      hit_beat = BEAT_W'(3 * B_MAX + FIRST_BEAT);
    end
  end

  // head check results
  logic result_valid;
  logic [EPOCH_W-1:0] result_tag;
  logic result_match;
  logic due_valid;
  logic [EPOCH_W-1:0] due_tag;
  logic due_match;

  // framing state
  sync_state_e state_q;
  sync_state_e state_n;
  logic [LANE_W-1:0] lane_q;
  logic [BEAT_W-1:0] beat_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic sf_s_half_q;
  p_sel_e sf_p_sel_q;
  logic [LFSR_W-1:0] tracker_q;
  logic first_pending_q;
  logic lock_new_q;
  logic in_progress_q;
  logic ever_locked_q;
  logic hit_take;
  logic drop;
  logic gained;
  logic lost;
  logic miss_event;
  logic hunt_locked_framing;
  logic cand_result_valid;
  logic [EPOCH_W-1:0] cand_result_tag;
  logic cand_result_match;
  logic cand_held;
  logic [EPOCH_W-1:0] cand_epoch;
  logic cand_take;
  logic switch_take;
  logic start_ok;
  logic [LANE_W-1:0] cand_lane;
  logic cand_last;
  logic cand_penult;
  logic [BEAT_W-1:0] cand_beat_n;
  logic [LFSR_W-1:0] cand_tracker_n;

  // a hit on the superframe start of the locked framing itself is no candidate
  assign hunt_locked_framing = (hunt_lane == lane_q) && (beat_q == hit_beat - 1'b1) &&
      (sf_s_half_q == regs_fsync_cfg_active.s_half);

  lds_fsync_state #(
      .TAG_W(EPOCH_W)
  ) u_state (
      .clk                (clk),
      .rst_n              (rst_n),
      .advance            (decide_q),
      .result_valid       (due_valid),
      .result_tag         (due_tag),
      .result_match       (due_match),
      .cand_result_valid  (cand_result_valid),
      .cand_result_tag    (cand_result_tag),
      .cand_result_match  (cand_result_match),
      .cand_clear         (hunt_restart),
      .cand_sf_last       (cand_last),
      .cand_sf_penult     (cand_penult),
      .hunt_hit           (hunt_hit),
      .hunt_ready         (hunt_ready),
      .hunt_locked_framing(hunt_locked_framing),
      .sync_k             (regs_fsync_cfg_active.sync_k),
      .sync_l             (regs_fsync_cfg_active.sync_l),
      .state              (state_q),
      .state_next         (state_n),
      .start_ok           (start_ok),
      .epoch              (epoch_q),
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

  lds_fsync_cand u_cand (
      .clk         (clk),
      .rst_n       (rst_n),
      .decide      (decide_q),
      .advance     (advance),
      .in_data     (in_data_q),
      .prev_data   (prev_q),
      .cfg_s_half  (regs_fsync_cfg_active.s_half),
      .cfg_p_sel   (regs_fsync_cfg_active.p_sel),
      .cfg_seed    (regs_fsync_cfg_active.seed),
      .check_thr   (regs_fsync_cfg_active.check_thr),
      .cand_held   (cand_held),
      .cand_take   (cand_take),
      .cand_epoch  (cand_epoch),
      .hit_lane    (hunt_lane),
      .hit_beat    (hit_beat),
      .hit_lfsr    (hit_lfsr),
      .cand_lane   (cand_lane),
      .cand_last   (cand_last),
      .cand_penult (cand_penult),
      .cand_beat_n (cand_beat_n),
      .cand_lfsr_n (cand_tracker_n),
      .result_valid(cand_result_valid),
      .result_tag  (cand_result_tag),
      .result_match(cand_result_match)
  );

  // the beat formed in this cycle
  formed_t formed;
  logic sf_cfg_s_half;
  p_sel_e sf_cfg_p_sel;
  logic [LFSR_W-1:0] sf_cfg_seed;
  logic start_beat;
  logic last_beat;
  logic sb_first;
  logic [LFSR_W-1:0] sb_lfsr;
  logic [BEAT_W-1:0] sb_mask;
  logic sof;
  // the upper half of a shifted pair is never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*$bits(pol_iq_t)-1:0] shifted_x;
  logic [2*$bits(pol_iq_t)-1:0] shifted_y;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    formed = '0;
    formed.valid = (state_q != SYNC_HUNT) && (state_n != SYNC_HUNT) && !switch_take && !hit_take;
    formed.beat = beat_q;
    formed.epoch = (hit_take || switch_take) ? epoch_q + 1'b1 : epoch_q;

    start_beat = (beat_q == '0);
    if (start_ok) begin
      sf_cfg_s_half = regs_fsync_cfg_stamp.s_half;
      sf_cfg_p_sel  = regs_fsync_cfg_stamp.p_sel;
      sf_cfg_seed   = regs_fsync_cfg_stamp.seed;
    end else begin
      sf_cfg_s_half = regs_fsync_cfg_active.s_half;
      sf_cfg_p_sel  = regs_fsync_cfg_active.p_sel;
      sf_cfg_seed   = regs_fsync_cfg_active.seed;
    end
    if (start_beat) begin
      sb_mask   = sf_cfg_s_half ? BEAT_W'(B_MAX / 2 - 1) : BEAT_W'(B_MAX - 1);
      last_beat = 1'b0;
    end else begin
      sb_mask = sf_s_half_q ? BEAT_W'(B_MAX / 2 - 1) : BEAT_W'(B_MAX - 1);
      last_beat = sf_s_half_q ? (beat_q == BEAT_W'(S_MAX / 2 - 1)) : (beat_q == BEAT_W'(S_MAX - 1));
    end
    sb_first = (beat_q & sb_mask) == '0;
    sb_lfsr = start_beat ? sf_cfg_seed : tracker_q;
    sof = formed.valid && start_beat && start_ok;

    formed.sof = sof;
    formed.eof = formed.valid && last_beat && in_progress_q;
    formed.sb_first = formed.valid && sb_first;
    formed.sb_lfsr = sb_lfsr;
    formed.hit = formed.valid && first_pending_q;
    formed.abandon = (drop || switch_take || hit_take) && in_progress_q;
    formed.locked = (state_n == SYNC_LOCK);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
      beat_q <= '0;
      sf_s_half_q <= 1'b0;
      sf_p_sel_q <= PSEL_32;
      tracker_q <= '0;
      first_pending_q <= 1'b0;
      lock_new_q <= 1'b0;
      in_progress_q <= 1'b0;
      ever_locked_q <= 1'b0;
    end else if (decide_q) begin
      if (hit_take) begin
        lane_q <= hunt_lane;
        beat_q <= hit_beat;
        sf_s_half_q <= regs_fsync_cfg_active.s_half;
        sf_p_sel_q <= regs_fsync_cfg_active.p_sel;
        tracker_q <= hit_lfsr;
        first_pending_q <= 1'b1;
      end else if (switch_take) begin
        lane_q <= cand_lane;
        beat_q <= cand_beat_n;
        sf_s_half_q <= regs_fsync_cfg_active.s_half;
        sf_p_sel_q <= regs_fsync_cfg_active.p_sel;
        tracker_q <= cand_tracker_n;
        first_pending_q <= 1'b1;
      end else if (formed.valid) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
        first_pending_q <= 1'b0;
        if (start_beat) begin
          sf_s_half_q <= sf_cfg_s_half;
          sf_p_sel_q <= sf_cfg_p_sel;
          tracker_q <= sf_cfg_s_half ? sb_jump(
              sf_cfg_seed, 1'b1, sf_cfg_p_sel, 1
          ) : sb_jump(
              sf_cfg_seed, 1'b0, sf_cfg_p_sel, 1
          );
        end else if (sb_first) begin
          tracker_q <= sf_s_half_q ? sb_jump(tracker_q, 1'b1, sf_p_sel_q, 1) :
              sb_jump(tracker_q, 1'b0, sf_p_sel_q, 1);
        end
      end

      // the first superframe that a framing starts is the first after lock, also when it starts in VERIFY
      if (hit_take || switch_take) begin
        lock_new_q <= 1'b1;
      end else if (sof) begin
        lock_new_q <= 1'b0;
      end

      if (sof) begin
        in_progress_q <= 1'b1;
      end else if (formed.eof || drop || switch_take || hit_take) begin
        in_progress_q <= 1'b0;
      end

      if (gained) begin
        ever_locked_q <= 1'b1;
      end
    end
  end

  assign fsync_regs_sf_start = decide_q && sof;
  // a superframe started in VERIFY holds a commit back as in lock
  assign fsync_regs_locked   = (state_q == SYNC_LOCK) || in_progress_q;

  // header of the formed beat
  sf_hdr_t formed_hdr;

  always_comb begin
    formed_hdr.cfg = regs_fsync_cfg_stamp;
    formed_hdr.first_after_lock = lock_new_q;
    formed_hdr.foe_delta = '0;
  end

  // a decided beat with a shifted framing waits for the input beat that completes it
  formed_t held_q;
  sf_hdr_t held_hdr_q;
  logic [LANE_W-1:0] held_lane_q;
  logic held_wait_q;
  logic emit;
  formed_t emit_beat;
  sf_hdr_t emit_hdr;
  logic [LANE_W-1:0] emit_lane;
  logic emit_now;

  assign emit_now = decide_q && (lane_q == '0 || advance);
  assign emit = emit_now || (held_wait_q && advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_wait_q <= 1'b0;
    end else if (decide_q || advance) begin
      held_wait_q <= decide_q && !emit_now;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_q && !emit_now) begin
      held_q <= formed;
      held_hdr_q <= formed_hdr;
      held_lane_q <= lane_q;
    end
  end

  always_comb begin
    if (decide_q) begin
      emit_beat = formed;
      emit_hdr  = formed_hdr;
      emit_lane = lane_q;
    end else begin
      emit_beat = held_q;
      emit_hdr  = held_hdr_q;
      emit_lane = held_lane_q;
    end
    shifted_x = {in_data_q.x, prev_q.x} >> (emit_lane * $bits(iq_t));
    shifted_y = {in_data_q.y, prev_q.y} >> (emit_lane * $bits(iq_t));
    emit_beat.data.x = shifted_x[$bits(pol_iq_t)-1:0];
    emit_beat.data.y = shifted_y[$bits(pol_iq_t)-1:0];
  end

  // emitted beats wait a fixed number of cycles for their own head check
  logic [DELAY:0] present_q;
  formed_t [DELAY:0] stage_q;
  sf_hdr_t [DELAY:0] hdr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= '0;
    end else begin
      present_q <= {present_q[DELAY-1:0], emit};
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      stage_q[0] <= emit_beat;
      hdr_q[0]   <= emit_hdr;
    end
    for (int unsigned stage = 1; stage <= DELAY; stage++) begin
      if (present_q[stage-1]) begin
        stage_q[stage] <= stage_q[stage-1];
        hdr_q[stage]   <= hdr_q[stage-1];
      end
    end
  end

  // head check
  iq_t [POLS-1:0][HEAD_PILOTS-1:0] check_head;

  always_comb begin
    for (int unsigned n = 0; n < HEAD_PILOTS; n++) begin
      check_head[0][n] = stage_q[0].data.x[n];
      check_head[1][n] = stage_q[0].data.y[n];
    end
  end

  lds_fsync_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (1'b1),
      .head_valid  (present_q[0] && stage_q[0].sb_first),
      .head_tag    (stage_q[0].epoch),
      .head        (check_head),
      .head_lfsr   (stage_q[0].sb_lfsr),
      .check_thr   (regs_fsync_cfg_active.check_thr),
      .result_valid(result_valid),
      .result_tag  (result_tag),
      .result_match(result_match)
  );

  // head results wait for the decision of the beat eight places later
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  logic [DELAY:0] due_q;
  logic [QUEUE_DEPTH-1:0][EPOCH_W:0] queue_q;
  logic [QUEUE_W-1:0] queue_write_q;
  logic [QUEUE_W-1:0] queue_read_q;
  logic [QUEUE_W:0] queue_count_q;
  logic due_take;
  logic queue_bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else if (decide_q) begin
      due_q <= {due_q[DELAY-1:0], formed.sb_first};
    end
  end

  assign due_take = decide_q && due_q[DELAY];
  assign queue_bypass = (queue_count_q == '0);
  assign due_valid = due_take;
  assign due_tag = queue_bypass ? result_tag : queue_q[queue_read_q][EPOCH_W:1];
  assign due_match = queue_bypass ? result_match : queue_q[queue_read_q][0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else if (result_valid || due_take) begin
      if (result_valid && !(due_take && queue_bypass)) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (due_take && !queue_bypass) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(result_valid && !(due_take && queue_bypass)) -
          (QUEUE_W + 1)'(due_take && !queue_bypass);
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid && !(due_take && queue_bypass)) begin
      queue_q[queue_write_q] <= {result_tag, result_match};
    end
  end

  // output
  sf_hdr_t out_hdr_q;
  logic out_locked_q;

  always_ff @(posedge clk) begin
    if (present_q[DELAY-1] && stage_q[DELAY-1].sof && stage_q[DELAY-1].valid) begin
      out_hdr_q <= hdr_q[DELAY-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_locked_q <= 1'b0;
    end else if (present_q[DELAY-1]) begin
      out_locked_q <= stage_q[DELAY-1].locked;
    end
  end

  always_comb begin
    fsync_foe_nat.valid = present_q[DELAY] && stage_q[DELAY].valid;
    fsync_foe_nat.sof = present_q[DELAY] && stage_q[DELAY].sof;
    fsync_foe_nat.eof = present_q[DELAY] && stage_q[DELAY].eof;
    fsync_foe_nat.beat = stage_q[DELAY].beat;
    fsync_foe_nat.sb_first = present_q[DELAY] && stage_q[DELAY].sb_first;
    fsync_foe_nat.sb_miss = present_q[DELAY] && stage_q[DELAY].sb_first && !result_match;
    fsync_foe_nat.sb_lfsr = stage_q[DELAY].sb_lfsr;
    fsync_foe_nat.data = stage_q[DELAY].data;
    fsync_foe_hit = present_q[DELAY] && stage_q[DELAY].hit;
    fsync_foe_abandon = present_q[DELAY] && stage_q[DELAY].abandon;
    fsync_foe_locked = out_locked_q;
  end

  assign fsync_foe_hdr = out_hdr_q;

  // monitor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsync_mon_stat <= '0;
    end else begin
      fsync_mon_stat.state <= state_q;
      fsync_mon_stat.lock_gained <= decide_q && gained;
      fsync_mon_stat.lock_lost <= decide_q && lost;
      fsync_mon_stat.sb_miss <= decide_q && miss_event;
      fsync_mon_stat.reacquired <= decide_q && gained && ever_locked_q;
    end
  end

endmodule
