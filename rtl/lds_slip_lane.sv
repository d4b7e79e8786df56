module lds_slip_lane
  import lds_pkg::*;
  import lds_slip_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  slip_cmd_t                             ctl_lane_cmd,
    input  logic      [LFSR_W-1:0]                tag_lane_lfsr,
    input  pq_t       [  POLS-1:0]                bps_lane_pq,
    input  logic      [  POLS-1:0][    END_W-1:0] pll_lane_end,
    input  logic      [  POLS-1:0][    END_W-1:0] bps_lane_angle,
    input  logic      [  POLS-1:0][    FIT_W-1:0] bps_lane_fit,
    output logic      [  POLS-1:0][          1:0] lane_side_turn,
    output logic      [  POLS-1:0]                lane_side_erase,
    output logic      [  POLS-1:0][      SEG_W:0] lane_side_cut,
    output logic      [  POLS-1:0]                lane_side_foreign,
    output logic      [  POLS-1:0]                lane_stat_slip,
    output logic      [  POLS-1:0]                lane_stat_fail,
    output logic      [  POLS-1:0][          1:0] lane_stat_erased,
    output logic      [  POLS-1:0]                lane_end_fail,
    output logic      [  POLS-1:0][    END_W-1:0] lane_end_sum,
    output logic      [  POLS-1:0]                lane_end_drift,
    output logic      [  POLS-1:0][FIT_SUM_W-1:0] lane_ref_fit
);

  /*verilator no_inline_module*/

  typedef logic signed [CAND_W-1:0] cand_t;
  typedef logic [DIST_W-1:0] dist_t;

  function automatic dist_t abs_diff(input cand_t value, input cand_t target);
    logic signed [CAND_W:0] diff;
    diff = (CAND_W + 1)'(value) - (CAND_W + 1)'(target);
    return diff[CAND_W] ? DIST_W'(-diff) : DIST_W'(diff);
  endfunction

  // pilot side with margin
  function automatic logic side_ok(input cand_t value, input logic positive,
                                   input cand_t pass_margin);
    return positive ? (value >= pass_margin) : (value <= -pass_margin);
  endfunction

  // qpsk pilot candidate far enough from the origin
  function automatic logic side_sum_ok(input cand_t value_i, input logic positive_i,
                                       input cand_t value_q, input logic positive_q);
    logic signed [CAND_W:0] side_i;
    logic signed [CAND_W:0] side_q;
    side_i = positive_i ? (CAND_W + 1)'(value_i) : -(CAND_W + 1)'(value_i);
    side_q = positive_q ? (CAND_W + 1)'(value_q) : -(CAND_W + 1)'(value_q);
    return side_i + side_q >= $signed((CAND_W + 1)'(SUM_QPSK));
  endfunction

  // components of a 64-QAM pilot candidate far apart in magnitude
  function automatic logic spread_out(input cand_t value_i, input cand_t value_q);
    cand_t size_i;
    cand_t size_q;
    cand_t bound;
    size_i = value_i[CAND_W-1] ? -value_i : value_i;
    size_q = value_q[CAND_W-1] ? -value_q : value_q;
    bound  = cand_t'(LOOSE_QAM64);
    return (size_i - size_q >= bound) || (size_q - size_i >= bound);
  endfunction

  // BPS angle a walk bound or more from its value at the opening pilot
  function automatic logic walked(input logic [END_W-1:0] angle, input logic [END_W-1:0] opening,
                                  input logic narrow);
    logic [END_W-1:0] diff;
    logic [END_W-1:0] bound;
    diff  = angle - opening;
    bound = narrow ? END_W'(WALK_QAM64_NARROW) : END_W'(WALK_QAM64);
    return diff >= bound && diff <= END_W'(0) - bound;
  endfunction

  // segment walked, or its mean misfit at least FIT_RATIO_NUM / FIT_RATIO_DEN of the reference
  function automatic logic drifted(input logic walk, input logic [FIT_SUM_W-1:0] sum,
                                   input logic fit_on, input logic [FIT_BOUND_W-1:0] bound);
    return walk || (fit_on && FIT_BOUND_W'(FIT_RATIO_DEN * sum) >= bound);
  endfunction

  // pilot bits, four lfsr steps per pilot position
  logic [LFSR_W-1:0] lfsr_q;
  logic [LFSR_W-1:0] state;
  logic [3:0] bits;

  assign state = ctl_lane_cmd.first ? tag_lane_lfsr : lfsr_q;
  assign bits = {
    state[14] ^ state[13], state[13] ^ state[12], state[12] ^ state[11], state[11] ^ state[10]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= '0;
    end else if (ctl_lane_cmd.pilot) begin
      lfsr_q <= {state[LFSR_W-5:0], bits};
    end
  end

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    // candidate distances
    cand_t level;
    cand_t margin;
    cand_t guard;
    cand_t target_i;
    cand_t target_q;
    cand_t [3:0] cand_i;
    cand_t [3:0] cand_q;
    dist_t [3:0] dist_s1;
    logic [3:0] pass_s1;
    logic [3:0] strong_s1;
    logic [1:0] loose_s1;

    assign level = CAND_W'(ctl_lane_cmd.level);
    assign margin = CAND_W'(ctl_lane_cmd.margin);
    assign guard = ctl_lane_cmd.qam ? margin : CAND_W'(GUARD_QPSK);
    assign target_i = bits[3-2*pol] ? level : -level;
    assign target_q = bits[2-2*pol] ? level : -level;
    assign cand_i[0] = CAND_W'(bps_lane_pq[pol].p.i);
    assign cand_q[0] = CAND_W'(bps_lane_pq[pol].p.q);
    assign cand_i[1] = CAND_W'(bps_lane_pq[pol].q.i);
    assign cand_q[1] = CAND_W'(bps_lane_pq[pol].q.q);
    assign cand_i[2] = -CAND_W'(bps_lane_pq[pol].p.i);
    assign cand_q[2] = -CAND_W'(bps_lane_pq[pol].p.q);
    assign cand_i[3] = -CAND_W'(bps_lane_pq[pol].q.i);
    assign cand_q[3] = -CAND_W'(bps_lane_pq[pol].q.q);

    always_ff @(posedge clk) begin
      if (ctl_lane_cmd.pilot) begin
        for (int turn = 0; turn < 4; turn++) begin
          dist_s1[turn] <= abs_diff(cand_i[turn], target_i) + abs_diff(cand_q[turn], target_q);
          pass_s1[turn] <= side_ok(
              cand_i[turn], !target_i[CAND_W-1], margin
          ) && side_ok(
              cand_q[turn], !target_q[CAND_W-1], margin
          ) && (ctl_lane_cmd.qam || side_sum_ok(
              cand_i[turn], !target_i[CAND_W-1], cand_q[turn], !target_q[CAND_W-1]
          ));
          strong_s1[turn] <= side_ok(
              cand_i[turn], !target_i[CAND_W-1], guard
          ) && side_ok(
              cand_q[turn], !target_q[CAND_W-1], guard
          );
        end
        // a half turn keeps both magnitudes, so p and q cover all four turns
        for (int turn = 0; turn < 2; turn++) begin
          loose_s1[turn] <= ctl_lane_cmd.qam64 && spread_out(cand_i[turn], cand_q[turn]);
        end
      end
    end

    // closest turn, lowest on ties
    logic [1:0] turn_s2;
    logic pass_s2;
    logic strong_s2;
    logic loose_s2;

    always_ff @(posedge clk) begin
      if (ctl_lane_cmd.pick) begin
        logic low;
        logic high;
        low  = dist_s1[1] < dist_s1[0];
        high = dist_s1[3] < dist_s1[2];
        if (dist_s1[{1'b1, high}] < dist_s1[{1'b0, low}]) begin
          turn_s2   <= {1'b1, high};
          pass_s2   <= pass_s1[{1'b1, high}];
          strong_s2 <= strong_s1[{1'b1, high}];
          loose_s2  <= loose_s1[high];
        end else begin
          turn_s2   <= {1'b0, low};
          pass_s2   <= pass_s1[{1'b0, low}];
          strong_s2 <= strong_s1[{1'b0, low}];
          loose_s2  <= loose_s1[low];
        end
      end
    end

    // head votes
    logic [3:0][VOTE_W-1:0] votes_q;
    logic [3:0][VOTE_W-1:0] votes;
    logic [1:0] head_turn;
    logic head_pass;

    always_comb begin
      logic [1:0] low;
      logic [1:0] high;
      for (int turn = 0; turn < 4; turn++) begin
        votes[turn] = ctl_lane_cmd.head_first ? '0 : votes_q[turn];
        if (pass_s2 && turn_s2 == 2'(turn)) begin
          votes[turn] = votes[turn] + 1'b1;
        end
      end
      low = (votes[1] > votes[0]) ? 2'd1 : 2'd0;
      high = (votes[3] > votes[2]) ? 2'd3 : 2'd2;
      head_turn = (votes[high] > votes[low]) ? high : low;
      head_pass = votes[head_turn] >= VOTE_W'(HEAD_PASS);
    end

    // outcome of a body pilot against the opening pilot, the reference and the break
    logic agree_open;
    logic agree_ref;
    logic agree_held;
    logic agree_break;

    // tail rule state
    logic [1:0] ref_turn_q;
    logic ref_pass_q;
    logic held_q;
    logic [1:0] held_turn_q;
    logic held_pass_q;
    logic [SEG_W-1:0] held_cut_q;
    logic break_q;
    logic [1:0] break_turn_q;
    logic break_pass_q;
    logic [SEG_W-1:0] cut_q;
    logic [1:0] later_q;
    logic confirm_q;
    logic cut_taken;

    assign agree_ref   = pass_s2 && ref_pass_q && turn_s2 == ref_turn_q;
    assign agree_held  = pass_s2 && held_pass_q && turn_s2 == held_turn_q;
    assign agree_break = pass_s2 && break_pass_q && turn_s2 == break_turn_q;
    assign cut_taken   = break_q && !(later_q == 2'd2 && confirm_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_turn_q <= '0;
        ref_pass_q <= 1'b0;
        held_q <= 1'b0;
        held_turn_q <= '0;
        held_pass_q <= 1'b0;
        held_cut_q <= '0;
        break_q <= 1'b0;
        break_turn_q <= '0;
        break_pass_q <= 1'b0;
        cut_q <= '0;
        later_q <= '0;
        confirm_q <= 1'b0;
      end else if (ctl_lane_cmd.head_end) begin
        ref_turn_q <= head_turn;
        ref_pass_q <= head_pass;
        held_q <= 1'b0;
        break_q <= 1'b0;
      end else if (ctl_lane_cmd.body) begin
        if (break_q) begin
          later_q   <= (later_q == 2'd2) ? later_q : later_q + 1'b1;
          confirm_q <= confirm_q && agree_break;
        end else if (held_q) begin
          // the held pilot was lone when this one agrees with the reference, else it is the break
          held_q <= 1'b0;
          if (agree_ref) begin
            ref_turn_q <= turn_s2;
          end else begin
            break_q <= 1'b1;
            break_turn_q <= held_turn_q;
            break_pass_q <= held_pass_q;
            cut_q <= held_cut_q;
            later_q <= 2'd1;
            confirm_q <= agree_held;
          end
        end else if (agree_ref) begin
          ref_turn_q <= turn_s2;
        end else if (ctl_lane_cmd.qam && !ctl_lane_cmd.body_last) begin
          held_q <= 1'b1;
          held_turn_q <= turn_s2;
          held_pass_q <= pass_s2;
          held_cut_q <= ctl_lane_cmd.seg;
        end else begin
          break_q <= 1'b1;
          break_turn_q <= turn_s2;
          break_pass_q <= pass_s2;
          cut_q <= ctl_lane_cmd.seg;
          later_q <= 2'd0;
          confirm_q <= 1'b1;
        end
      end
    end

    // A shift puts data under the pilots, which noise alone would not turn this far from the head decision.
    logic [1:0] head_turn_q;
    logic foreign_q;
    logic foreign_pilot;

    assign foreign_pilot = ctl_lane_cmd.qam ? !(pass_s2 && turn_s2 == head_turn_q) :
                                              (strong_s2 && turn_s2 != head_turn_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_turn_q <= '0;
        foreign_q <= 1'b0;
        lane_side_foreign[pol] <= 1'b0;
      end else begin
        if (ctl_lane_cmd.head_end) begin
          head_turn_q <= head_turn;
          foreign_q   <= !head_pass;
        end else if (ctl_lane_cmd.body) begin
          foreign_q <= foreign_q || foreign_pilot;
        end
        if (ctl_lane_cmd.last_write) begin
          lane_side_foreign[pol] <= foreign_q;
        end
      end
    end

    // 64-QAM drift inside a segment, closed at the next pilot or at the last symbol
    logic [END_W-1:0] open_angle_q;
    logic walk_q;
    logic walk_far;
    logic [FIT_SUM_W-1:0] fit_sum_q;
    logic [FIT_SUM_W-1:0] fit_sum;
    logic drift_closed_q;
    logic drift_end;

    assign walk_far = ctl_lane_cmd.qam64 && walked(
        bps_lane_angle[pol], open_angle_q, ctl_lane_cmd.narrow
    );
    assign fit_sum = fit_sum_q + FIT_SUM_W'(bps_lane_fit[pol]);
    assign drift_end = drifted(
        walk_q || walk_far, fit_sum, ctl_lane_cmd.fit_on, ctl_lane_cmd.fit_bound[pol]
    );
    assign lane_ref_fit[pol] = fit_sum_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_angle_q <= '0;
        walk_q <= 1'b0;
        fit_sum_q <= '0;
        drift_closed_q <= 1'b0;
      end else if (ctl_lane_cmd.drift_en) begin
        if (ctl_lane_cmd.drift_open) begin
          open_angle_q <= bps_lane_angle[pol];
          walk_q <= 1'b0;
          fit_sum_q <= FIT_SUM_W'(bps_lane_fit[pol]);
          drift_closed_q <= drifted(
              walk_q || walk_far, fit_sum_q, ctl_lane_cmd.fit_on, ctl_lane_cmd.fit_bound[pol]
          );
        end else begin
          walk_q <= walk_q || walk_far;
          fit_sum_q <= fit_sum;
        end
      end
    end

    // segment turns, where a loose pilot counts as failed
    logic pass_segment;
    logic [1:0] open_turn_q;
    logic open_fail_q;
    logic open_weak_q;
    logic [1:0] applied_q;

    assign pass_segment = pass_s2 && !loose_s2;
    assign agree_open   = pass_segment && !open_fail_q && turn_s2 == open_turn_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        votes_q <= '0;
        open_turn_q <= '0;
        open_fail_q <= 1'b0;
        open_weak_q <= 1'b0;
        applied_q <= '0;
        lane_side_turn[pol] <= '0;
        lane_side_erase[pol] <= 1'b0;
        lane_side_cut[pol] <= '0;
        lane_stat_slip[pol] <= 1'b0;
        lane_stat_fail[pol] <= 1'b0;
        lane_stat_erased[pol] <= '0;
      end else begin
        lane_stat_slip[pol]   <= 1'b0;
        lane_stat_fail[pol]   <= 1'b0;
        lane_stat_erased[pol] <= '0;
        if (ctl_lane_cmd.head) begin
          votes_q <= votes;
        end
        if (ctl_lane_cmd.head_end) begin
          open_turn_q <= head_turn;
          open_fail_q <= !head_pass;
          open_weak_q <= 1'b0;
          applied_q <= '0;
          lane_stat_fail[pol] <= !head_pass;
        end
        // a new turn from a weak opening pilot may belong to a slip later in its segment
        if (ctl_lane_cmd.body) begin
          logic [1:0] applied;
          logic erase;
          applied = agree_open ? open_turn_q : applied_q;
          erase   = !agree_open || (applied != applied_q && open_weak_q) || drift_closed_q;
          open_turn_q <= turn_s2;
          open_fail_q <= !pass_segment;
          open_weak_q <= !strong_s2;
          applied_q <= applied;
          lane_side_turn[pol] <= applied;
          lane_side_erase[pol] <= erase;
          lane_stat_slip[pol] <= applied != applied_q;
          lane_stat_fail[pol] <= !pass_s2;
          lane_stat_erased[pol] <= {1'b0, erase};
        end
        // a failed last pilot keeps the previous turn, its own is arbitrary
        if (ctl_lane_cmd.last_write) begin
          logic [1:0] applied;
          logic erase;
          applied = open_fail_q ? applied_q : open_turn_q;
          erase   = open_fail_q || open_turn_q != applied_q;
          applied_q <= applied;
          lane_side_turn[pol] <= applied;
          lane_side_erase[pol] <= erase;
          lane_side_cut[pol] <= cut_taken ? {1'b0, cut_q} : ctl_lane_cmd.segments;
          lane_stat_slip[pol] <= applied != applied_q;
          lane_stat_erased[pol] <= 2'(erase) + 2'(cut_taken);
        end
      end
    end

    // end check of the last symbol against the next head
    always_ff @(posedge clk) begin
      if (ctl_lane_cmd.end_check) begin
        logic [END_W-1:0] sum;
        sum = pll_lane_end[pol] + bps_lane_angle[pol] + {applied_q, 7'b0};
        lane_end_sum[pol]   <= sum;
        lane_end_fail[pol]  <= end_check_fails(sum, ctl_lane_cmd.qam64);
        lane_end_drift[pol] <= drift_end;
      end
    end
  end

endmodule
