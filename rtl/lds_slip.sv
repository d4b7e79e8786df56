module lds_slip
  import lds_pkg::*;
  import lds_slip_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  lane_ctl_t   bps_slip_ctl,
    input  lanes_pq_t   bps_slip_pq,
    input  sf_tag_t     bps_slip_tag,
    input  angles_t     bps_slip_angle,
    input  fits_t       bps_slip_fit,
    input  angles_t     pll_slip_end,
    input  lock_flags_t pll_slip_lock,
    /* verilator lint_off UNUSEDSIGNAL */
    // only valid, first, last, j and the framing fields are used here
    input  lane_ctl_t   bps_slip_next_ctl,
    input  cfg_t        bps_slip_next_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_ctl_t   slip_xout_ctl,
    output lanes_pq_t   slip_xout_pq,
    output sf_tag_t     slip_xout_tag,
    output side_wr_t    slip_xout_side,
    output end_wr_t     slip_xout_end,
    output slip_stat_t  slip_mon_stat
);

  localparam int unsigned GROUP = (LANES < 16) ? LANES : 16;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned GROUP_W = $clog2(2 * GROUP + 1);
  localparam int unsigned P_SHIFT_W = 3;
  localparam int unsigned M_W = 6;
  localparam int unsigned DECIDE_STAGE = WRITE_STAGE - 1;

  typedef struct packed {
    fmt_e fmt;
    logic [P_SHIFT_W-1:0] p_shift;
    logic s_half;
    logic narrow;
    logic b16;
    logic [M_W-1:0] m;
  } frame_t;

  // The framing and the pilot positions are decoded from the next-cycle ports, a cycle ahead
  // of bps_slip_ctl, so that the lane command can leave a register.
  frame_t frame_q;
  frame_t frame;

  always_comb begin
    frame = frame_q;
    if (bps_slip_next_ctl.first) begin
      frame.fmt = bps_slip_next_cfg.fmt;
      frame.s_half = bps_slip_next_cfg.s_half;
      frame.narrow = bps_slip_next_cfg.bps_narrow;
      frame.b16 = bps_slip_next_cfg.bps_b16;
      frame.m = bps_slip_next_cfg.bps_m;
      case (bps_slip_next_cfg.p_sel)
        PSEL_64:  frame.p_shift = P_SHIFT_W'(6);
        PSEL_128: frame.p_shift = P_SHIFT_W'(7);
        default:  frame.p_shift = P_SHIFT_W'(5);
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '{
          fmt: FMT_QPSK,
          p_shift: P_SHIFT_W'(5),
          s_half: 1'b0,
          narrow: 1'b0,
          b16: 1'b0,
          m: '0
      };
    end else if (bps_slip_next_ctl.valid && bps_slip_next_ctl.first) begin
      frame_q <= frame;
    end
  end

  // pilot positions
  logic [SYM_W-1:0] period_mask;
  logic [SYM_W:0] last_pilot;
  logic is_head;
  logic is_body;
  logic is_last;
  logic [SEG_W-1:0] close_seg;
  logic [SEG_W:0] segments;
  logic [LEVEL_W-1:0] level;
  logic [LEVEL_W-1:0] margin;

  always_comb begin
    logic [SYM_W:0] length;
    period_mask = SYM_W'((1 << frame.p_shift) - 1);
    length = frame.s_half ? (SYM_W + 1)'(S_MAX / 2) : (SYM_W + 1)'(S_MAX);
    last_pilot = length - (SYM_W + 1)'(1 << frame.p_shift);
    is_head = bps_slip_next_ctl.valid && bps_slip_next_ctl.j < SYM_W'(HEAD_PILOTS);
    is_body = bps_slip_next_ctl.valid && bps_slip_next_ctl.j != '0 &&
        (bps_slip_next_ctl.j & period_mask) == '0;
    is_last = is_body && (SYM_W + 1)'(bps_slip_next_ctl.j) == last_pilot;
    close_seg = SEG_W'((bps_slip_next_ctl.j >> frame.p_shift) - 1'b1);
    segments = (SEG_W + 1)'(length >> frame.p_shift);
    case (frame.fmt)
      FMT_QAM16: begin
        level  = LEVEL_W'(3 << 5);
        margin = LEVEL_W'(MARGIN_QAM16);
      end
      FMT_QAM64: begin
        level  = LEVEL_W'(7 << 4);
        margin = LEVEL_W'(MARGIN_QAM64);
      end
      default: begin
        level  = LEVEL_W'(1 << 6);
        margin = LEVEL_W'(MARGIN_QPSK);
      end
    endcase
  end

  // check pipeline control, one stage longer for the decode ahead
  logic [DECIDE_STAGE:1] head_q;
  logic [DECIDE_STAGE:1] head_first_q;
  logic [DECIDE_STAGE:1] head_end_q;
  logic [DECIDE_STAGE+1:1] body_q;
  logic [WRITE_STAGE+1:1] last_q;
  logic [WRITE_STAGE+1:1][SEG_W-1:0] seg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      head_first_q <= '0;
      head_end_q <= '0;
      body_q <= '0;
      last_q <= '0;
      seg_q <= '0;
    end else begin
      head_q <= {head_q[DECIDE_STAGE-1:1], is_head};
      head_first_q <= {head_first_q[DECIDE_STAGE-1:1], is_head && bps_slip_next_ctl.j == '0};
      head_end_q <= {
        head_end_q[DECIDE_STAGE-1:1], is_head && bps_slip_next_ctl.j == SYM_W'(HEAD_PILOTS - 1)
      };
      body_q <= {body_q[DECIDE_STAGE:1], is_body};
      last_q <= {last_q[WRITE_STAGE:1], is_last};
      seg_q <= {seg_q[WRITE_STAGE:1], close_seg};
    end
  end

  // Misfit reference. At every segment close the segment sums of lanes 0 to REF_LANES - 1 of each
  // polarization are ranked, and the REF_KEEP sums in the middle are added up over the superframe, so
  // that one or two reference lanes without signal leave it unchanged. It holds for the next
  // superframe with the same format, framing and BPS settings that is not the first after a lock.
  localparam int unsigned REF_STAGES = 5;
  localparam int unsigned RANK_W = $clog2(REF_LANES + 1);
  localparam int unsigned REF_SHIFT_W = 4;

  logic [POLS-1:0][REF_LANES-1:0][FIT_SUM_W-1:0] lane_ref_fit;
  logic fit_take;
  logic [POLS-1:0][REF_LANES-1:0][FIT_SUM_W-1:0] fit_seg_q;
  logic [POLS-1:0][REF_LANES-1:0][REF_LANES-1:0] fit_order_q;
  logic [POLS-1:0][REF_LANES-1:0] fit_keep_q;
  logic [POLS-1:0][FIT_REF_W-1:0] fit_middle_q;
  logic [POLS-1:0][FIT_REF_W-1:0] fit_total_q;
  logic [POLS-1:0][FIT_REF_W-1:0] fit_ref_q;
  logic [REF_STAGES:1] fit_step_q;
  logic [REF_STAGES-1:1] fit_open_q;
  logic [REF_STAGES:1] fit_close_q;
  logic fit_last_q;
  logic fit_locked_q;
  frame_t fit_key_q;
  frame_t fit_ref_key_q;
  logic fit_ref_valid_q;
  logic fit_on;
  logic [POLS-1:0][FIT_BOUND_W-1:0] fit_bound;

  // The lanes hold the sum of the closed segment in the cycle of its closing pilot, and the sum of
  // the last segment from the cycle after the last symbol until the next valid symbol.
  assign fit_take = body_q[1] || fit_last_q;

  // lanes ranked ahead of each lane, equal sums by lane number
  function automatic logic [REF_LANES-1:0][REF_LANES-1:0] order_of(
      input logic [REF_LANES-1:0][FIT_SUM_W-1:0] sums);
    logic [REF_LANES-1:0][REF_LANES-1:0] ahead;
    ahead = '0;
    for (int unsigned lane = 0; lane < REF_LANES; lane++) begin
      for (int unsigned other = lane + 1; other < REF_LANES; other++) begin
        ahead[other][lane] = sums[lane] >= sums[other];
        ahead[lane][other] = !ahead[other][lane];
      end
    end
    return ahead;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_step_q <= '0;
      fit_open_q <= '0;
      fit_close_q <= '0;
      fit_last_q <= 1'b0;
      fit_locked_q <= 1'b0;
      fit_key_q <= '0;
      fit_ref_key_q <= '0;
      fit_ref_valid_q <= 1'b0;
      fit_seg_q <= '0;
      fit_order_q <= '0;
      fit_keep_q <= '0;
      fit_middle_q <= '0;
      fit_total_q <= '0;
      fit_ref_q <= '0;
    end else begin
      fit_step_q  <= {fit_step_q[REF_STAGES-1:1], fit_take};
      fit_open_q  <= {fit_open_q[REF_STAGES-2:1], body_q[1] && seg_q[1] == '0};
      fit_close_q <= {fit_close_q[REF_STAGES-1:1], fit_last_q};
      fit_last_q  <= bps_slip_ctl.valid && bps_slip_ctl.last;
      if (bps_slip_ctl.valid && bps_slip_ctl.first) begin
        fit_locked_q <= bps_slip_tag.hdr.first_after_lock;
      end
      if (bps_slip_ctl.valid && bps_slip_ctl.last) begin
        fit_key_q <= frame_q;
      end

      // segment sums, their order, the middle ranks and their sum
      if (fit_take) begin
        fit_seg_q <= lane_ref_fit;
      end
      for (int pol = 0; pol < POLS; pol++) begin
        if (fit_step_q[1]) begin
          fit_order_q[pol] <= order_of(fit_seg_q[pol]);
        end
        if (fit_step_q[2]) begin
          for (int unsigned lane = 0; lane < REF_LANES; lane++) begin
            logic [RANK_W-1:0] rank;
            rank = '0;
            for (int unsigned other = 0; other < REF_LANES; other++) begin
              rank = rank + RANK_W'(fit_order_q[pol][lane][other]);
            end
            fit_keep_q[pol][lane] <= rank >= RANK_W'(REF_DROP) && rank < RANK_W'(REF_LANES - REF_DROP);
          end
        end
        if (fit_step_q[3]) begin
          logic [FIT_REF_W-1:0] middle;
          middle = '0;
          for (int unsigned lane = 0; lane < REF_LANES; lane++) begin
            middle = middle + (fit_keep_q[pol][lane] ? FIT_REF_W'(fit_seg_q[pol][lane]) : '0);
          end
          fit_middle_q[pol] <= middle;
        end
        if (fit_step_q[4]) begin
          fit_total_q[pol] <= (fit_open_q[4] ? '0 : fit_total_q[pol]) + fit_middle_q[pol];
        end
        if (fit_step_q[5] && fit_close_q[5]) begin
          fit_ref_q[pol] <= fit_total_q[pol];
        end
      end
      if (fit_step_q[5] && fit_close_q[5]) begin
        fit_ref_key_q   <= fit_key_q;
        fit_ref_valid_q <= 1'b1;
      end
    end
  end

  // A segment misfits when 20 sum 2^k >= 27 ref and sum 2^k >= ref + FIT_FLOOR 2^k P, with
  // 2^k = REF_KEEP S / P, that is when 20 sum reaches the larger of ceil(27 ref / 2^k) and
  // 20 (ceil(ref / 2^k) + FIT_FLOOR P). Segments 0 and N - 1 sum shorter BPS windows, so their
  // bound is lowered by floor(bound M / (8 P)). The bounds follow frame_q by up to four cycles, which
  // the first segment close, P symbols into the superframe, never sees.
  localparam int unsigned SCALED_W = FIT_BOUND_W + REF_SHIFT_MIN + 4;
  localparam int unsigned EDGE_W = FIT_BOUND_W + M_W;

  logic [POLS-1:0][FIT_BOUND_W-1:0] ratio_bound_q;
  logic [POLS-1:0][FIT_BOUND_W-1:0] floor_bound_q;
  logic [POLS-1:0][FIT_BOUND_W-1:0] fit_bound_q;
  logic [POLS-1:0][EDGE_W-1:0] edge_cut_q;
  logic [POLS-1:0][FIT_BOUND_W-1:0] edge_bound_q;
  logic edge_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_bound_q <= '0;
      floor_bound_q <= '0;
      fit_bound_q   <= '0;
      edge_cut_q    <= '0;
      edge_bound_q  <= '0;
    end else begin
      logic [REF_SHIFT_W-1:0] shift;
      logic [SCALED_W-1:0] round;
      shift = REF_SHIFT_W'($clog2(REF_KEEP) + $clog2(S_MAX)) - REF_SHIFT_W'(frame_q.s_half) -
          REF_SHIFT_W'(frame_q.p_shift);
      round = (SCALED_W'(1) << shift) - 1'b1;
      for (int pol = 0; pol < POLS; pol++) begin
        logic [FIT_BOUND_W-1:0] mean;
        logic [FIT_BOUND_W-1:0] floor_sum;
        ratio_bound_q[pol] <= FIT_BOUND_W'((SCALED_W'(FIT_RATIO_NUM * fit_ref_q[pol]) + round) >> shift);
        mean = FIT_BOUND_W'((SCALED_W'(fit_ref_q[pol]) + round) >> shift);
        floor_sum = mean + (FIT_BOUND_W'(FIT_FLOOR) << frame_q.p_shift);
        floor_bound_q[pol] <= FIT_BOUND_W'(FIT_RATIO_DEN * floor_sum);
        fit_bound_q[pol] <= (ratio_bound_q[pol] > floor_bound_q[pol]) ?
            ratio_bound_q[pol] : floor_bound_q[pol];

        // edge segments
        edge_cut_q[pol] <= EDGE_W'(fit_bound_q[pol]) * EDGE_W'(frame_q.m);
        edge_bound_q[pol] <= fit_bound_q[pol] -
            FIT_BOUND_W'(edge_cut_q[pol] >> (REF_SHIFT_W'(3) + REF_SHIFT_W'(frame_q.p_shift)));
      end
    end
  end

  // segment 0 closes at its pilot P, the last one at symbol S - 1
  assign edge_close = bps_slip_next_ctl.valid && (bps_slip_next_ctl.last ||
      (SYM_W + 1)'(bps_slip_next_ctl.j) == (SYM_W + 1)'(1 << frame.p_shift));

  assign fit_on = fit_ref_valid_q && !fit_locked_q && frame.fmt == FMT_QAM64 && fit_ref_key_q == frame;
  assign fit_bound = edge_close ? edge_bound_q : fit_bound_q;

  slip_cmd_t lane_cmd_next;

  assign lane_cmd_next = '{
          pilot: is_head || is_body,
          first: bps_slip_next_ctl.first,
          qam: frame.fmt != FMT_QPSK,
          qam64: frame.fmt == FMT_QAM64,
          level: level,
          margin: margin,
          segments: segments,
          pick: head_q[1] || body_q[1],
          head: head_q[2],
          head_first: head_first_q[2],
          head_end: head_end_q[2],
          body: body_q[2],
          body_last: last_q[2],
          seg: seg_q[2],
          last_write: last_q[3],
          end_check: bps_slip_next_ctl.valid && bps_slip_next_ctl.last,
          drift_en: bps_slip_next_ctl.valid,
          drift_open: is_body || (is_head && bps_slip_next_ctl.j == '0),
          narrow: frame.narrow,
          fit_on: fit_on,
          fit_bound: fit_bound
      };

  // lane groups, each with its own copy of the command
  typedef struct packed {
    logic pilot;
    logic first;
    logic qam;
    logic qam64;
    logic [LEVEL_W-1:0] level;
    logic [LEVEL_W-1:0] margin;
    logic [SEG_W:0] segments;
    logic end_check;
    logic drift_en;
    logic drift_open;
    logic narrow;
    logic fit_on;
    logic [POLS-1:0][FIT_BOUND_W-1:0] fit_bound;
  } symbol_cmd_t;

  typedef struct packed {
    logic pick;
    logic head;
    logic head_first;
    logic head_end;
    logic body;
    logic body_last;
    logic [SEG_W-1:0] seg;
    logic last_write;
  } check_cmd_t;

  slip_cmd_t [CMD_GROUPS-1:0] lane_cmd;

  for (genvar group = 0; group < CMD_GROUPS; group++) begin : g_group
    symbol_cmd_t symbol_q;
    check_cmd_t  check_q;

    // Each copy sits in its own blocks marked keep, because merged copies would drive every
    // lane from one flop. The fields decoded from the symbol itself have no reset, so that they
    // follow bps_slip_next_ctl through reset, and the check pipeline fields reset to zero.
    (* keep *)
    always_ff @(posedge clk) begin
      symbol_q <= '{
          pilot: lane_cmd_next.pilot,
          first: lane_cmd_next.first,
          qam: lane_cmd_next.qam,
          qam64: lane_cmd_next.qam64,
          level: lane_cmd_next.level,
          margin: lane_cmd_next.margin,
          segments: lane_cmd_next.segments,
          end_check: lane_cmd_next.end_check,
          drift_en: lane_cmd_next.drift_en,
          drift_open: lane_cmd_next.drift_open,
          narrow: lane_cmd_next.narrow,
          fit_on: lane_cmd_next.fit_on,
          fit_bound: lane_cmd_next.fit_bound
      };
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_q <= '0;
      end else begin
        check_q <= '{
            pick: lane_cmd_next.pick,
            head: lane_cmd_next.head,
            head_first: lane_cmd_next.head_first,
            head_end: lane_cmd_next.head_end,
            body: lane_cmd_next.body,
            body_last: lane_cmd_next.body_last,
            seg: lane_cmd_next.seg,
            last_write: lane_cmd_next.last_write
        };
      end
    end

    assign lane_cmd[group] = '{
            pilot: symbol_q.pilot,
            first: symbol_q.first,
            qam: symbol_q.qam,
            qam64: symbol_q.qam64,
            level: symbol_q.level,
            margin: symbol_q.margin,
            segments: symbol_q.segments,
            pick: check_q.pick,
            head: check_q.head,
            head_first: check_q.head_first,
            head_end: check_q.head_end,
            body: check_q.body,
            body_last: check_q.body_last,
            seg: check_q.seg,
            last_write: check_q.last_write,
            end_check: symbol_q.end_check,
            drift_en: symbol_q.drift_en,
            drift_open: symbol_q.drift_open,
            narrow: symbol_q.narrow,
            fit_on: symbol_q.fit_on,
            fit_bound: symbol_q.fit_bound
        };
  end

  // lanes
  logic [POLS-1:0][LANES-1:0][1:0] side_turn;
  logic [POLS-1:0][LANES-1:0] side_erase;
  logic [POLS-1:0][LANES-1:0][SEG_W:0] side_cut;
  logic [POLS-1:0][LANES-1:0] side_foreign;
  logic [POLS-1:0][LANES-1:0] stat_slip;
  logic [POLS-1:0][LANES-1:0] stat_fail;
  logic [POLS-1:0][LANES-1:0][1:0] stat_erased;
  logic [POLS-1:0][LANES-1:0] end_fail;
  logic [POLS-1:0][LANES-1:0] lock_side;
  logic [POLS-1:0][LANES-1:0] lock_end;
  logic [POLS-1:0][END_W-1:0] end_sum;
  logic [POLS-1:0][LANES-1:0] end_drift;
  logic end_q;
  logic write_q;
  logic write_last_q;
  logic [SEG_W-1:0] write_seg_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [POLS-1:0][1:0] turn;
    logic [POLS-1:0] erase;
    logic [POLS-1:0][SEG_W:0] cut;
    logic [POLS-1:0] foreign;
    logic [POLS-1:0] slip;
    logic [POLS-1:0] fail;
    logic [POLS-1:0][1:0] erased;
    /* verilator lint_off UNUSEDSIGNAL */
    // the last lane gives only its sum, which lds_xpose_out completes, and the others only their fail bits
    logic [POLS-1:0] fail_end;
    logic [POLS-1:0][END_W-1:0] sum_end;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [POLS-1:0] drift_end;
    /* verilator lint_off UNUSEDSIGNAL */
    // only the reference lanes give their segment sums
    logic [POLS-1:0][FIT_SUM_W-1:0] ref_fit;
    /* verilator lint_on UNUSEDSIGNAL */

    lds_slip_lane u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .ctl_lane_cmd     (lane_cmd[lane/CMD_GROUP]),
        .tag_lane_lfsr    (bps_slip_tag.sb_lfsr[lane]),
        .bps_lane_pq      ({bps_slip_pq.y[lane], bps_slip_pq.x[lane]}),
        .pll_lane_end     ({pll_slip_end[1][lane], pll_slip_end[0][lane]}),
        .bps_lane_angle   ({bps_slip_angle[1][lane], bps_slip_angle[0][lane]}),
        .bps_lane_fit     ({bps_slip_fit[1][lane], bps_slip_fit[0][lane]}),
        .lane_side_turn   (turn),
        .lane_side_erase  (erase),
        .lane_side_cut    (cut),
        .lane_side_foreign(foreign),
        .lane_stat_slip   (slip),
        .lane_stat_fail   (fail),
        .lane_stat_erased (erased),
        .lane_end_fail    (fail_end),
        .lane_end_sum     (sum_end),
        .lane_end_drift   (drift_end),
        .lane_ref_fit     (ref_fit)
    );

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign side_turn[pol][lane] = turn[pol];
      assign side_erase[pol][lane] = erase[pol];
      assign side_cut[pol][lane] = cut[pol];
      assign side_foreign[pol][lane] = foreign[pol];
      assign stat_slip[pol][lane] = slip[pol];
      assign stat_fail[pol][lane] = fail[pol];
      assign lock_side[pol][lane] = write_q && !write_last_q && pll_slip_lock[pol][lane][write_seg_q[0]];
      assign lock_end[pol][lane] = pll_slip_lock[pol][lane][1];
      assign end_drift[pol][lane] = drift_end[pol];
      if (lane < REF_LANES) begin : g_ref
        assign lane_ref_fit[pol][lane] = ref_fit[pol];
      end
      assign stat_erased[pol][lane] = erased[pol] + 2'(end_q && end_fail[pol][lane]) +
          2'(end_q && drift_end[pol]) + 2'(lock_side[pol][lane] && !erase[pol]);

      if (lane + 1 < LANES) begin : g_inner
        assign end_fail[pol][lane] = fail_end[pol] || lock_end[pol][lane];
      end else begin : g_last
        assign end_fail[pol][lane] = 1'b0;
        assign end_sum[pol] = sum_end[pol];
      end
    end
  end

  // end write with the last symbol, the last lane completed in lds_xpose_out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q <= 1'b0;
    end else begin
      end_q <= bps_slip_ctl.valid && bps_slip_ctl.last;
    end
  end

  always_comb begin
    slip_xout_end.valid = end_q;
    slip_xout_end.fail  = end_fail | lock_end;
    slip_xout_end.drift = end_drift;
    slip_xout_end.phase = end_sum;
  end

  // side table writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      write_last_q <= 1'b0;
      write_seg_q <= '0;
    end else begin
      write_q <= body_q[3] || last_q[4];
      write_last_q <= last_q[4];
      if (body_q[3]) begin
        write_seg_q <= seg_q[3];
      end else if (last_q[4]) begin
        write_seg_q <= seg_q[4] + 1'b1;
      end
    end
  end

  // lanes flagged in every segment before the last
  logic [POLS-1:0][LANES-1:0] lock_all_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_all_q <= '0;
    end else if (write_q && !write_last_q) begin
      lock_all_q <= ((write_seg_q == '0) ? '1 : lock_all_q) & lock_side;
    end
  end

  // A QPSK lane that does not track fails its pilots without any shift, so it raises no foreign
  // flag. A shifted lane pulls in from the head phase of data and is nearly always settled before
  // its last segment, so one unflagged segment keeps its flag.
  logic [POLS-1:0][LANES-1:0] foreign_kept;

  assign foreign_kept = (frame_q.fmt == FMT_QPSK) ? side_foreign & ~lock_all_q : side_foreign;

  assign slip_xout_side = '{
          valid: write_q,
          last: write_last_q,
          seg: write_seg_q,
          turn: side_turn,
          erase: side_erase | lock_side,
          cut: side_cut,
          foreign: foreign_kept
      };

  // event counts, one adder tree level per stage
  logic [POLS-1:0][GROUPS-1:0][GROUP_W-1:0] slip_part_q;
  logic [POLS-1:0][GROUPS-1:0][GROUP_W-1:0] fail_part_q;
  logic [POLS-1:0][GROUPS-1:0][GROUP_W-1:0] erased_part_q;

  function automatic logic [GROUP_W-1:0] count_group(input logic [LANES-1:0][1:0] values,
                                                     input int unsigned group);
    logic [GROUP_W-1:0] total;
    total = '0;
    for (int unsigned index = 0; index < GROUP; index++) begin
      total = total + GROUP_W'(values[group*GROUP+index]);
    end
    return total;
  endfunction

  function automatic logic [LANES-1:0][1:0] widen(input logic [LANES-1:0] bits);
    logic [LANES-1:0][1:0] values;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      values[lane] = 2'(bits[lane]);
    end
    return values;
  endfunction

  function automatic logic [CNT_W-1:0] count_all(input logic [GROUPS-1:0][GROUP_W-1:0] parts);
    logic [CNT_W-1:0] total;
    total = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      total = total + CNT_W'(parts[group]);
    end
    return total;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_part_q   <= '0;
      fail_part_q   <= '0;
      erased_part_q <= '0;
      slip_mon_stat <= '0;
    end else begin
      for (int pol = 0; pol < POLS; pol++) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          slip_part_q[pol][group]   <= count_group(widen(stat_slip[pol]), group);
          fail_part_q[pol][group]   <= count_group(widen(stat_fail[pol]), group);
          erased_part_q[pol][group] <= count_group(stat_erased[pol], group);
        end
        slip_mon_stat.slips[pol] <= count_all(slip_part_q[pol]);
        slip_mon_stat.pilot_fail[pol] <= count_all(fail_part_q[pol]);
        slip_mon_stat.seg_erased[pol] <= count_all(erased_part_q[pol]);
      end
    end
  end

  // data path, one register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_xout_ctl <= '0;
    end else begin
      slip_xout_ctl <= bps_slip_ctl;
    end
  end

  always_ff @(posedge clk) begin
    if (bps_slip_ctl.valid) begin
      slip_xout_pq <= bps_slip_pq;
    end
    if (bps_slip_ctl.valid && bps_slip_ctl.first) begin
      slip_xout_tag <= bps_slip_tag;
    end
  end

endmodule
