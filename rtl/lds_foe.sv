module lds_foe
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  nat_t                     fsync_foe_nat,
    /* verilator lint_off UNUSEDSIGNAL */
    // foe_delta is zero at this point
    input  sf_hdr_t                  fsync_foe_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     fsync_foe_abandon,
    input  logic                     fsync_foe_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    // the window rules need only hit, abandon and sof
    input  logic                     fsync_foe_locked,
    /* verilator lint_on UNUSEDSIGNAL */
    output nat_t                     foe_xin_nat,
    output sf_hdr_t                  foe_xin_hdr,
    output logic                     foe_xin_abandon,
    output head_tap_t                foe_pll_tap,
    output logic signed [FREQ_W-1:0] foe_pll_correction,
    output logic signed [FREQ_W-1:0] foe_pll_window,
    output foe_stat_t                foe_mon_stat
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned IDLE_W = $clog2(S_MAX + 1);

  // far pilot of a head: beat offset and lane by P
  function automatic logic [BEAT_W-1:0] far_offset(input p_sel_e p_sel);
    case (p_sel)
      PSEL_64:  return BEAT_W'(64 / LANES);
      PSEL_128: return BEAT_W'(128 / LANES);
      default:  return BEAT_W'(32 / LANES);
    endcase
  endfunction

  function automatic iq_t far_sample(input beat_t data, input p_sel_e p_sel,
                                     input int unsigned pol);
    pol_iq_t lanes;
    lanes = pol == 0 ? data.x : data.y;
    case (p_sel)
      PSEL_64:  return lanes[64%LANES];
      PSEL_128: return lanes[128%LANES];
      default:  return lanes[32%LANES];
    endcase
  endfunction

  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic [BEAT_W-1:0] beat;
    logic sb_first;
    logic sb_miss;
    logic [LFSR_W-1:0] sb_lfsr;
    logic abandon;
  } control_t;

  typedef struct packed {
    logic head;
    logic restart;
    logic close;
  } window_t;

  typedef struct packed {
    logic   hit;
    logic   enable;
    p_sel_e p_sel;
  } far_ctl_t;

  // word state
  logic signed [FREQ_W-1:0] word_q;
  logic signed [FREQ_W-1:0] word_next_q;
  logic signed [FREQ_W-1:0] target_next_q;
  logic signed [PHASE_W-1:0] coarse_q;
  logic signed [PHASE_W-1:0] coarse_next_q;
  logic settled_q;
  logic settled_next_q;
  logic [FAGE_W-1:0] age_q;
  logic [FAGE_W-1:0] age_next_q;
  logic oor_next_q;
  logic refined_next_q;
  logic kept_next_q;
  logic word_refined_q;
  logic word_tracked_q;
  logic [LFSR_W-1:0] tracked_seed_q;
  logic frame_missed_q;
  logic [IDLE_W-1:0] idle_q;
  logic signed [FREQ_W-1:0] confirm_q;
  logic signed [FREQ_W-1:0] second_next_q;
  logic far_next_q;
  logic relock_q;
  logic signed [FREQ_W-1:0] relock_word_q;
  logic [LFSR_W-1:0] relock_seed_q;
  logic retry_q;
  logic short_next_q;
  logic frame_s_half_q;
  logic checked_next_q;
  logic disagree_next_q;
  logic failed_next_q;
  logic checked_q;
  logic disagree_q;
  logic failed_q;
  logic ready_q;
  logic pending_q;
  logic tracked_q;
  logic track_enable_q;
  logic [3:0] track_shift_q;
  fmt_e frame_fmt_q;
  p_sel_e frame_p_sel_q;
  logic [LFSR_W-1:0] frame_seed_q;
  logic far_enable_q;
  logic oor_q;
  logic update_q;
  window_t window1_q;
  window_t window2_q;
  window_t window3_q;

  logic boundary;
  logic apply;
  logic carry_window;
  logic track_apply;
  foe_window_t window;
  logic beat_hit;
  logic beat_far_enable;
  logic signed [FREQ_W-1:0] beat_word;

  assign boundary = fsync_foe_nat.valid && (fsync_foe_nat.beat == '0);
  assign apply = boundary && ready_q;
  assign beat_hit = fsync_foe_nat.valid && fsync_foe_hit;

  // a failed check and the last acquisition in QPSK keep a short window for the next update unless S or P changes
  assign carry_window = apply && (failed_next_q || (pending_q && frame_fmt_q == FMT_QPSK)) && short_next_q &&
      fsync_foe_nat.sof &&
      (fsync_foe_hdr.cfg.s_half == frame_s_half_q) && (fsync_foe_hdr.cfg.p_sel == frame_p_sel_q);

  // a tracking update at SHIFT of 1 or more that made its agreement check
  assign track_apply = apply && !pending_q && !failed_next_q && track_shift_q != '0;

  // heads take far pilots from the first sof after a hit, where the header gives P
  assign beat_far_enable = (fsync_foe_nat.valid && fsync_foe_nat.sof) || (far_enable_q && !beat_hit);

  // update result
  logic result_valid;
  logic signed [FREQ_W-1:0] result_word;
  logic signed [FREQ_W-1:0] result_target;
  logic signed [PHASE_W-1:0] result_coarse;
  logic result_settled;
  logic [FAGE_W-1:0] result_age;
  logic result_oor;
  logic result_refined;
  logic result_kept;
  logic result_checked;
  logic result_disagree;
  logic result_failed;
  logic result_far;
  logic signed [FREQ_W-1:0] result_second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oor_q <= 1'b0;
      update_q <= 1'b0;
      ready_q <= 1'b0;
      word_next_q <= '0;
      target_next_q <= '0;
      coarse_q <= '0;
      coarse_next_q <= '0;
      settled_q <= 1'b0;
      settled_next_q <= 1'b0;
      age_q <= '0;
      age_next_q <= '0;
      oor_next_q <= 1'b0;
      refined_next_q <= 1'b0;
      kept_next_q <= 1'b0;
      word_refined_q <= 1'b0;
      word_tracked_q <= 1'b0;
      tracked_seed_q <= '0;
      frame_missed_q <= 1'b0;
      idle_q <= '0;
      confirm_q <= '0;
      second_next_q <= '0;
      far_next_q <= 1'b0;
      relock_q <= 1'b0;
      relock_word_q <= '0;
      relock_seed_q <= '0;
      retry_q <= 1'b0;
      short_next_q <= 1'b0;
      frame_s_half_q <= 1'b0;
      checked_next_q <= 1'b0;
      disagree_next_q <= 1'b0;
      failed_next_q <= 1'b0;
      checked_q <= 1'b0;
      disagree_q <= 1'b0;
      failed_q <= 1'b0;
      pending_q <= 1'b0;
      tracked_q <= 1'b0;
      track_enable_q <= 1'b0;
      track_shift_q <= '0;
      frame_fmt_q <= FMT_QPSK;
      frame_p_sel_q <= PSEL_32;
      frame_seed_q <= '0;
      far_enable_q <= 1'b0;
    end else begin
      update_q   <= apply;
      checked_q  <= apply && checked_next_q;
      disagree_q <= apply && disagree_next_q;
      failed_q   <= apply && failed_next_q;

      if (apply) begin
        oor_q <= oor_next_q;
        coarse_q <= coarse_next_q;
        settled_q <= settled_next_q;
        age_q <= age_next_q;
        confirm_q <= failed_next_q ? second_next_q : word_next_q;
      end

      // a hit leaves no refined word, a failed check leaves its own refined m
      if (beat_hit) begin
        word_refined_q <= 1'b0;
      end else if (apply) begin
        word_refined_q <= refined_next_q || failed_next_q;
      end

      // a refined tracked word of the old lock is the second word of the next acquisition with far products
      if (beat_hit) begin
        // a hit right after a gap of S_MAX cycles comes before K is cleared
        relock_q <= word_tracked_q && word_refined_q && (idle_q != IDLE_W'(S_MAX));
        relock_word_q <= word_q;
        relock_seed_q <= tracked_seed_q;
        retry_q <= 1'b0;
      end else if (apply) begin
        relock_q <= relock_q && !far_next_q;
        retry_q  <= failed_next_q;
      end

      // the word stays the tracked word of its SEED until another update, a tracked superframe without one or a
      // long gap, and a tracked superframe with a missed head leaves it as it is
      if (track_apply && !frame_missed_q) begin
        word_tracked_q <= 1'b1;
        tracked_seed_q <= frame_seed_q;
      end else if ((apply && !kept_next_q && !track_apply) || (boundary && tracked_q && !apply) ||
                   idle_q == IDLE_W'(S_MAX)) begin
        word_tracked_q <= 1'b0;
      end

      if (boundary) begin
        frame_missed_q <= fsync_foe_nat.sb_first && fsync_foe_nat.sb_miss;
      end else if (fsync_foe_nat.valid && fsync_foe_nat.sb_first && fsync_foe_nat.sb_miss) begin
        frame_missed_q <= 1'b1;
      end

      if (fsync_foe_nat.valid) begin
        idle_q <= '0;
      end else if (idle_q != IDLE_W'(S_MAX)) begin
        idle_q <= idle_q + 1'b1;
      end

      if (fsync_foe_nat.valid) begin
        far_enable_q <= beat_far_enable;
      end

      // every copy supersedes the result of the copy before it, also when its own update is dropped
      if (boundary || beat_hit || window3_q.close) begin
        ready_q <= 1'b0;
      end else if (result_valid) begin
        ready_q <= 1'b1;
        word_next_q <= result_word;
        target_next_q <= result_target;
        coarse_next_q <= result_coarse;
        settled_next_q <= result_settled;
        age_next_q <= result_age;
        oor_next_q <= result_oor;
        refined_next_q <= result_refined;
        kept_next_q <= result_kept;
        checked_next_q <= result_checked;
        disagree_next_q <= result_disagree;
        failed_next_q <= result_failed;
        second_next_q <= result_second;
        far_next_q <= result_far;
        short_next_q <= 32'(window.heads) < 2 * LANES;
      end

      // an acquisition applies at every boundary up to the end of the first tracked superframe
      if (fsync_foe_nat.valid && fsync_foe_hit) begin
        pending_q <= 1'b1;
      end else if (apply && failed_next_q) begin
        pending_q <= 1'b1;
      end else if (boundary && tracked_q) begin
        pending_q <= 1'b0;
      end

      if (boundary && fsync_foe_nat.sof) begin
        frame_fmt_q <= fsync_foe_hdr.cfg.fmt;
        frame_p_sel_q <= fsync_foe_hdr.cfg.p_sel;
        frame_s_half_q <= fsync_foe_hdr.cfg.s_half;
        frame_seed_q <= fsync_foe_hdr.cfg.seed;
      end

      if (boundary) begin
        tracked_q <= fsync_foe_nat.sof;
        track_enable_q <= fsync_foe_hdr.cfg.foe_track;
        track_shift_q <= fsync_foe_hdr.cfg.foe_shift;
      end else if (fsync_foe_abandon || (fsync_foe_nat.valid && fsync_foe_hit)) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // correction of the superframe that ends, final at its eof beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_pll_correction <= '0;
      foe_pll_window <= '0;
    end else if (fsync_foe_nat.valid && fsync_foe_nat.eof) begin
      foe_pll_correction <= ready_q ? word_next_q - word_q : '0;
      // both words lie within FREQ_LIMIT, so the difference needs no extra bit
      foe_pll_window <= ready_q ? target_next_q - word_q : '0;
    end
  end

  // first stage, tap
  control_t control_q[STAGES];
  beat_t data1_q;
  logic [PHASE_W-1:0] phase1_q;
  logic signed [FREQ_W-1:0] word1_q;
  // the table takes the top bits, the full phases are kept for the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0][PHASE_W-1:0] lane_phase3_q;
  /* verilator lint_on UNUSEDSIGNAL */

  lds_foe_nco u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(fsync_foe_nat.valid),
      .beat_hit  (fsync_foe_hit),
      .apply     (apply),
      .word_next (word_next_q),
      .word      (word_q),
      .beat_word (beat_word),
      .phase1    (phase1_q),
      .word1     (word1_q),
      .lane_phase(lane_phase3_q)
  );
  far_ctl_t far1_q;
  sf_hdr_t  hdr_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        control_q[stage] <= '0;
      end
      window1_q <= '0;
      far1_q <= '0;
    end else begin
      control_q[0].valid <= fsync_foe_nat.valid;
      control_q[0].sof <= fsync_foe_nat.sof;
      control_q[0].eof <= fsync_foe_nat.eof;
      control_q[0].beat <= fsync_foe_nat.beat;
      control_q[0].sb_first <= fsync_foe_nat.sb_first;
      control_q[0].sb_miss <= fsync_foe_nat.sb_miss;
      control_q[0].sb_lfsr <= fsync_foe_nat.sb_lfsr;
      control_q[0].abandon <= fsync_foe_abandon;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        control_q[stage] <= control_q[stage-1];
      end
      window1_q.head <= fsync_foe_nat.valid && fsync_foe_nat.sb_first;
      window1_q.restart <= (boundary && !(pending_q && !tracked_q) && !carry_window) || beat_hit;
      window1_q.close <= fsync_foe_nat.valid &&
          (fsync_foe_nat.beat == BEAT_W'(S_MAX / 2 - CLOSE_BEATS) ||
           fsync_foe_nat.beat == BEAT_W'(S_MAX - CLOSE_BEATS));
      far1_q.hit <= beat_hit;
      far1_q.enable <= beat_far_enable;
      far1_q.p_sel <= fsync_foe_hdr.cfg.p_sel;
    end
  end

  always_ff @(posedge clk) begin
    data1_q <= fsync_foe_nat.data;
    if (fsync_foe_nat.sof) begin
      hdr_hold_q.cfg <= fsync_foe_hdr.cfg;
      // a word that failed the agreement check blanks its superframe and restarts the lanes
      hdr_hold_q.first_after_lock <= fsync_foe_hdr.first_after_lock || (apply && failed_next_q);
      hdr_hold_q.foe_delta <= beat_word - word_q;
    end
  end

  always_comb begin
    foe_pll_tap.valid = control_q[0].valid && control_q[0].sb_first;
    foe_pll_tap.sof = control_q[0].sof;
    foe_pll_tap.sb_first = control_q[0].sb_first;
    foe_pll_tap.beat = control_q[0].beat;
    foe_pll_tap.phase = phase1_q;
    foe_pll_tap.freq = word1_q;
    for (int unsigned n = 0; n < HEAD_PILOTS; n++) begin
      foe_pll_tap.head[0][n] = data1_q.x[n];
      foe_pll_tap.head[1][n] = data1_q.y[n];
    end
    foe_pll_tap.sb_lfsr = control_q[0].sb_lfsr;
  end

  // data waits for the lane phases
  beat_t data2_q;
  beat_t data3_q;

  always_ff @(posedge clk) begin
    data2_q <= data1_q;
    data3_q <= data2_q;
  end

  // de-rotation
  beat_t rotated;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    iq_t [POLS-1:0] lane_out;

    lds_foe_lane u_lane (
        .clk     (clk),
        .index   (lane_phase3_q[lane][PHASE_W-1-:TRIG_IDX_W]),
        .in_data ({data3_q.y[lane], data3_q.x[lane]}),
        .out_data(lane_out)
    );

    assign rotated.x[lane] = lane_out[0];
    assign rotated.y[lane] = lane_out[1];
  end

  // output
  sf_hdr_t out_hdr_q;

  always_ff @(posedge clk) begin
    if (control_q[STAGES-2].sof) begin
      out_hdr_q <= hdr_hold_q;
    end
  end

  always_comb begin
    foe_xin_nat.valid = control_q[STAGES-1].valid;
    foe_xin_nat.sof = control_q[STAGES-1].sof;
    foe_xin_nat.eof = control_q[STAGES-1].eof;
    foe_xin_nat.beat = control_q[STAGES-1].beat;
    foe_xin_nat.sb_first = control_q[STAGES-1].sb_first;
    foe_xin_nat.sb_miss = control_q[STAGES-1].sb_miss;
    foe_xin_nat.sb_lfsr = control_q[STAGES-1].sb_lfsr;
    foe_xin_nat.data = rotated;
    foe_xin_abandon = control_q[STAGES-1].abandon;
  end

  assign foe_xin_hdr = out_hdr_q;

  // pilot quarters of the head and its far pilot
  logic [POLS-1:0][FOE_PILOTS-1:0][1:0] quarter1;
  logic head1;
  logic far_same1;
  logic far_held1;
  iq_t [POLS-1:0] far_pilot1;
  iq_t [POLS-1:0] far_first1;
  logic [POLS-1:0][1:0] far_strip1;

  assign quarter1 = foe_quarters(foe_bits(control_q[0].sb_lfsr));
  assign head1 = control_q[0].valid && control_q[0].sb_first;

  // far pilot on the head beat itself, or held until its beat
  logic hold_valid_q;
  logic [BEAT_W-1:0] hold_beat_q;
  iq_t [POLS-1:0] hold_first_q;
  logic [POLS-1:0][1:0] hold_strip_q;

  assign far_same1 = head1 && far1_q.enable && (far_offset(far1_q.p_sel) == '0);
  assign far_held1 = hold_valid_q && control_q[0].valid && !far1_q.hit &&
      (control_q[0].beat == hold_beat_q);

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      if (far_same1) begin
        far_pilot1[pol] = far_sample(data1_q, far1_q.p_sel, pol);
        far_first1[pol] = pol == 0 ? data1_q.x[0] : data1_q.y[0];
        far_strip1[pol] = quarter1[pol][0] - quarter1[pol][FOE_PILOTS-1];
      end else begin
        far_pilot1[pol] = pol == 0 ? data1_q.x[0] : data1_q.y[0];
        far_first1[pol] = hold_first_q[pol];
        far_strip1[pol] = hold_strip_q[pol];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (far1_q.hit || head1 || far_held1) begin
      hold_valid_q <= head1 && far1_q.enable && (far_offset(far1_q.p_sel) != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (head1) begin
      hold_beat_q <= control_q[0].beat + far_offset(far1_q.p_sel);
      hold_first_q[0] <= data1_q.x[0];
      hold_first_q[1] <= data1_q.y[0];
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        hold_strip_q[pol] <= quarter1[pol][0] - quarter1[pol][FOE_PILOTS-1];
      end
    end
  end

  // products and their strip and parity class
  pair_class_e [POLS-1:0][HEAD_PILOTS-2:0] class2_q;
  pair_class_e [POLS-1:0] span_class2_q;
  logic far2_q;
  logic far3_q;
  fhead_t [POLS-1:0] sum_eq3_q;
  fhead_t [POLS-1:0] sum_a3_q;
  fhead_t [POLS-1:0] sum_b3_q;
  logic [POLS-1:0][1:0] count_a3_q;
  logic [POLS-1:0][1:0] count_b3_q;
  fhead_t [POLS-1:0] span3_q;
  pair_class_e [POLS-1:0] span_class3_q;
  fhead_t far_sum3_q;
  logic stepped3_q;
  logic held_stepped_q;
  logic stepped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window2_q <= '0;
      window3_q <= '0;
      far2_q <= 1'b0;
      far3_q <= 1'b0;
      stepped3_q <= 1'b0;
      held_stepped_q <= 1'b0;
    end else begin
      // A hit cancels the copies and the update of the old framing still in flight, because the first boundary
      // of the new framing can come less than 48 cycles after the last close beat of the old one.
      window2_q <= window1_q;
      window2_q.close <= window1_q.close && !beat_hit;
      window3_q <= window2_q;
      window3_q.close <= window2_q.close && !beat_hit;
      far2_q <= far_same1 || far_held1;
      far3_q <= far2_q;
      stepped3_q <= window2_q.head && stepped;
      if (window3_q.head) begin
        held_stepped_q <= stepped3_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
        if (quarter1[pol][n][0] == quarter1[pol][n+1][0]) begin
          class2_q[pol][n] <= CLASS_EQ;
        end else if (quarter1[pol][n+1][0]) begin
          class2_q[pol][n] <= CLASS_A;
        end else begin
          class2_q[pol][n] <= CLASS_B;
        end
      end
      if (quarter1[pol][0][0] == quarter1[pol][HEAD_PILOTS-1][0]) begin
        span_class2_q[pol] <= CLASS_EQ;
      end else if (quarter1[pol][HEAD_PILOTS-1][0]) begin
        span_class2_q[pol] <= CLASS_A;
      end else begin
        span_class2_q[pol] <= CLASS_B;
      end
    end
  end

  // stripped lag-1, span and far products
  // Each product sits in a block of its own, which registers the product and its strip and
  // turns it on the way out, so that the layout of lds_foe places the multipliers as routed
  // blocks.
  prod_f_t [POLS-1:0][HEAD_PILOTS-2:0] term2;
  prod_f_t [POLS-1:0] span_term2;
  prod_f_t [POLS-1:0] far_term2;
  pol_iq_t [POLS-1:0] pilots1;

  assign pilots1[0] = data1_q.x;
  assign pilots1[1] = data1_q.y;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_product
    for (genvar n = 0; n < HEAD_PILOTS - 1; n++) begin : g_lag
      lds_foe_product u_lag (
          .clk    (clk),
          .later  (pilots1[pol][n+1]),
          .earlier(pilots1[pol][n]),
          .strip  (quarter1[pol][n] - quarter1[pol][n+1]),
          .term   (term2[pol][n])
      );
    end

    lds_foe_product u_span (
        .clk    (clk),
        .later  (pilots1[pol][HEAD_PILOTS-1]),
        .earlier(pilots1[pol][0]),
        .strip  (quarter1[pol][0] - quarter1[pol][HEAD_PILOTS-1]),
        .term   (span_term2[pol])
    );

    lds_foe_product u_far (
        .clk    (clk),
        .later  (far_pilot1[pol]),
        .earlier(far_first1[pol]),
        .strip  (far_strip1[pol]),
        .term   (far_term2[pol])
    );
  end

  // pair test, a quarter or half step inside the head
  logic [POLS-1:0][HEAD_PILOTS-2:0] apart;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
        apart[pol][n] = pair_apart(term2[pol][n]);
      end
    end
    stepped = 1'b0;
    for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
      stepped = stepped || (apart[0] == (HEAD_PILOTS - 1)'(1) << n && apart[1] == (HEAD_PILOTS - 1)'(1) << n);
    end
  end

  // sums of one head by class
  always_ff @(posedge clk) begin
    fhead_t far_sum;
    far_sum = '0;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      fhead_t sum_eq;
      fhead_t sum_a;
      fhead_t sum_b;
      logic [1:0] count_a;
      logic [1:0] count_b;
      sum_eq  = '0;
      sum_a   = '0;
      sum_b   = '0;
      count_a = '0;
      count_b = '0;
      for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
        case (class2_q[pol][n])
          CLASS_A: begin
            sum_a.i = sum_a.i + FHEAD_W'(term2[pol][n].i);
            sum_a.q = sum_a.q + FHEAD_W'(term2[pol][n].q);
            count_a = count_a + 1'b1;
          end
          CLASS_B: begin
            sum_b.i = sum_b.i + FHEAD_W'(term2[pol][n].i);
            sum_b.q = sum_b.q + FHEAD_W'(term2[pol][n].q);
            count_b = count_b + 1'b1;
          end
          default: begin
            sum_eq.i = sum_eq.i + FHEAD_W'(term2[pol][n].i);
            sum_eq.q = sum_eq.q + FHEAD_W'(term2[pol][n].q);
          end
        endcase
      end
      far_sum.i = far_sum.i + FHEAD_W'(far_term2[pol].i);
      far_sum.q = far_sum.q + FHEAD_W'(far_term2[pol].q);
      sum_eq3_q[pol] <= sum_eq;
      sum_a3_q[pol] <= sum_a;
      sum_b3_q[pol] <= sum_b;
      count_a3_q[pol] <= count_a;
      count_b3_q[pol] <= count_b;
      span3_q[pol].i <= FHEAD_W'(span_term2[pol].i);
      span3_q[pol].q <= FHEAD_W'(span_term2[pol].q);
      span_class3_q[pol] <= span_class2_q[pol];
    end
    far_sum3_q <= far_sum;
  end

  // window and update
  foe_beat_t share;

  always_comb begin
    share.restart = window3_q.restart;
    share.close = window3_q.close;
    // A head with a step inside it is left out whole. Its far product comes in a later beat, after the
    // flag of the head has been taken over into held_stepped_q.
    share.head = window3_q.head && !stepped3_q;
    share.far_valid = far3_q && !(window3_q.head ? stepped3_q : held_stepped_q);
    share.sum_eq = sum_eq3_q;
    share.sum_a = sum_a3_q;
    share.sum_b = sum_b3_q;
    share.count_a = count_a3_q;
    share.count_b = count_b3_q;
    share.span = span3_q;
    share.span_class = span_class3_q;
    share.far_sum = far_sum3_q;
  end

  lds_foe_window u_window (
      .clk   (clk),
      .rst_n (rst_n),
      .share (share),
      .cancel(beat_hit),
      .window(window)
  );

  lds_foe_update u_update (
      .clk            (clk),
      .rst_n          (rst_n),
      .window         (window),
      .cancel         (beat_hit),
      .acquire        (pending_q),
      .track          (tracked_q && track_enable_q),
      .shift          (track_shift_q),
      .fmt            (frame_fmt_q),
      .p_sel          (frame_p_sel_q),
      .word           (word_q),
      .word_refined   (word_refined_q),
      .word_tracked   (word_tracked_q && (tracked_seed_q == frame_seed_q)),
      .confirm        (word_refined_q ? confirm_q : relock_word_q),
      .relock         (relock_q && (relock_seed_q == frame_seed_q)),
      .retry          (retry_q),
      .coarse_word    (coarse_q),
      .settled        (settled_q),
      .age            (age_q),
      .result_valid   (result_valid),
      .result_word    (result_word),
      .result_target  (result_target),
      .result_oor     (result_oor),
      .result_coarse  (result_coarse),
      .result_settled (result_settled),
      .result_age     (result_age),
      .result_refined (result_refined),
      .result_kept    (result_kept),
      .result_checked (result_checked),
      .result_disagree(result_disagree),
      .result_failed  (result_failed),
      .result_far     (result_far),
      .result_second  (result_second)
  );

  // monitor
  always_comb begin
    foe_mon_stat.word = word_q;
    foe_mon_stat.out_of_range = oor_q;
    foe_mon_stat.update = update_q;
    foe_mon_stat.checked = checked_q;
    foe_mon_stat.disagree = disagree_q;
    foe_mon_stat.failed = failed_q;
  end

endmodule
