`ifndef LDS_FORMAL_DATA_BITS
`define LDS_FORMAL_DATA_BITS 1
`endif

module lds_xpose_formal
  import lds_pkg::*;
(
    input logic                clk,
    input logic                in_valid,
    input logic                in_start,
    input logic                in_abandon,
    input logic                in_s_half,
    input logic                in_m_alt,
    input p_sel_e              in_p_sel,
    input logic                in_sb_miss,
    input logic                in_sb_first,
    input logic   [BEAT_W-1:0] in_beat,
    input beat_t               in_data,
    input logic                in_pick,
    input logic   [LANE_W-1:0] in_pick_slot,
    input logic                in_pick_pol
);

  localparam int unsigned DATA_BITS = `LDS_FORMAL_DATA_BITS;
  localparam int unsigned LANE_LAT = 2;
  localparam int unsigned XIN_LAT = 6;
  localparam int unsigned XOUT_LAT = 6;
  localparam int unsigned HALF_DELAY = S_MAX / 2 + XIN_LAT + LANE_LAT + XOUT_LAT - 1;
  localparam int unsigned FULL_DELAY = S_MAX + XIN_LAT + LANE_LAT + XOUT_LAT - 1;
  localparam int unsigned SINCE_W = $clog2(S_MAX + 1);
  localparam int unsigned COUNT_W = $clog2(FULL_DELAY + S_MAX + 1);
  localparam int unsigned AGE_W = $clog2(2 * S_MAX + 2);

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // legal natural-order stream: whole superframes in order, gaps, stray beats, abandon at any time
  logic env_in_sf_q;
  logic env_s_half_q;
  logic [BEAT_W-1:0] env_beat_q;
  sf_hdr_t env_hdr_q;
  sf_hdr_t start_hdr;
  logic env_sof;
  logic env_last;
  logic env_end;
  nat_t nat;
  sf_hdr_t hdr;

  // symbol components sign-extended from DATA_BITS free bits, zero when DATA_BITS is 0
  beat_t symbols;

  if (DATA_BITS == 0) begin : g_no_data
    assign symbols = '0;
  end else begin : g_data
    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        symbols.x[lane].i = IQ_W'($signed(in_data.x[lane].i[DATA_BITS-1:0]));
        symbols.x[lane].q = IQ_W'($signed(in_data.x[lane].q[DATA_BITS-1:0]));
        symbols.y[lane].i = IQ_W'($signed(in_data.y[lane].i[DATA_BITS-1:0]));
        symbols.y[lane].q = IQ_W'($signed(in_data.y[lane].q[DATA_BITS-1:0]));
      end
    end
  end

  always_comb begin
    start_hdr = '0;
    start_hdr.cfg.s_half = in_s_half;
    start_hdr.cfg.bps_m = in_m_alt ? 6'd34 : 6'd32;
    start_hdr.cfg.p_sel = in_p_sel;
  end

  assign env_sof = !env_in_sf_q && in_valid && in_start;
  assign env_last = env_in_sf_q && in_valid &&
      (env_beat_q == (env_s_half_q ? BEAT_W'(S_MAX / 2 - 1) : BEAT_W'(S_MAX - 1)));
  assign env_end = env_in_sf_q && (in_abandon || env_last);

  always_comb begin
    nat = '0;
    nat.valid = in_valid;
    nat.sof = env_sof;
    nat.eof = env_last;
    nat.beat = (env_in_sf_q || env_sof) ? (env_sof ? '0 : env_beat_q) : in_beat;
    nat.data = symbols;
    nat.sb_miss = in_sb_miss;
    if (env_sof) begin
      nat.sb_first = 1'b1;
    end else if (env_in_sf_q) begin
      nat.sb_first = env_s_half_q ? ((env_beat_q & BEAT_W'(S_MAX / 2 / LANES - 1)) == '0) :
                                     ((env_beat_q & BEAT_W'(S_MAX / LANES - 1)) == '0);
    end else begin
      nat.sb_first = in_sb_first;
    end
  end

  assign hdr = env_sof ? start_hdr : env_hdr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_in_sf_q <= 1'b0;
      env_s_half_q <= 1'b0;
      env_beat_q <= '0;
      env_hdr_q <= '0;
    end else begin
      if (env_sof) begin
        env_in_sf_q <= 1'b1;
        env_s_half_q <= in_s_half;
        env_beat_q <= BEAT_W'(1);
        env_hdr_q <= start_hdr;
      end else if (env_end) begin
        env_in_sf_q <= 1'b0;
      end else if (env_in_sf_q && in_valid) begin
        env_beat_q <= env_beat_q + 1'b1;
      end
    end
  end

  // transposer pair with identity lanes, q'' stays zero because every turn is 0
  logic xin_next_buf;
  logic xin_accept;
  lane_ctl_t xin_ctl;
  beat_t xin_data;
  sf_tag_t xin_tag;
  xin_stat_t xin_stat;
  tail_t tail;
  lane_ctl_t [LANE_LAT-1:0] lane_ctl_q;
  beat_t [LANE_LAT-1:0] lane_data_q;
  sf_tag_t [LANE_LAT-1:0] lane_tag_q;
  lanes_pq_t slip_pq;
  side_wr_t slip_side;
  end_wr_t slip_end;
  sof_head_t head;
  tail_t [1:0] tail_q;
  out_t out;
  sf_hdr_t out_hdr;

  lds_xpose_in u_xin (
      .clk             (clk),
      .rst_n           (rst_n),
      .foe_xin_nat     (nat),
      .foe_xin_hdr     (hdr),
      .foe_xin_abandon (in_abandon),
      .xin_pll_next_buf(xin_next_buf),
      .xin_pll_accept  (xin_accept),
      .xin_pll_ctl     (xin_ctl),
      .xin_pll_data    (xin_data),
      .xin_pll_tag     (xin_tag),
      .xin_xout_tail   (tail),
      .xin_mon_stat    (xin_stat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_ctl_q <= '0;
    end else begin
      lane_ctl_q <= {lane_ctl_q[LANE_LAT-2:0], xin_ctl};
    end
  end

  always_ff @(posedge clk) begin
    lane_data_q <= {lane_data_q[LANE_LAT-2:0], xin_data};
    lane_tag_q  <= {lane_tag_q[LANE_LAT-2:0], xin_tag};
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      slip_pq.x[lane].p.i = PQ_W'(lane_data_q[LANE_LAT-1].x[lane].i);
      slip_pq.x[lane].p.q = PQ_W'(lane_data_q[LANE_LAT-1].x[lane].q);
      slip_pq.x[lane].q.i = '0;
      slip_pq.x[lane].q.q = '0;
      slip_pq.y[lane].p.i = PQ_W'(lane_data_q[LANE_LAT-1].y[lane].i);
      slip_pq.y[lane].p.q = PQ_W'(lane_data_q[LANE_LAT-1].y[lane].q);
      slip_pq.y[lane].q.i = '0;
      slip_pq.y[lane].q.q = '0;
    end
    slip_side = '0;
    slip_side.valid = lane_ctl_q[LANE_LAT-1].valid && lane_ctl_q[LANE_LAT-1].first;
    slip_side.last = 1'b1;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        slip_side.cut[pol][lane] = (SEG_W + 1)'(SEG_MAX);
      end
    end
  end

  // every end check passes, and the head phase comes with its tail status as from lds_pll
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else begin
      tail_q <= {tail_q[0], tail};
    end
  end

  always_comb begin
    slip_end = '0;
    slip_end.valid = lane_ctl_q[LANE_LAT-1].valid && lane_ctl_q[LANE_LAT-1].last;
    head = '0;
    head.valid = tail_q[1].valid && !tail_q[1].miss;
  end

  lds_xpose_out u_xout (
      .clk           (clk),
      .rst_n         (rst_n),
      .slip_xout_ctl (lane_ctl_q[LANE_LAT-1]),
      .slip_xout_pq  (slip_pq),
      .slip_xout_tag (lane_tag_q[LANE_LAT-1]),
      .slip_xout_side(slip_side),
      .slip_xout_end (slip_end),
      .xin_xout_tail (tail),
      .pll_xout_head (head),
      .xout_skew_out (out),
      .xout_skew_hdr (out_hdr),
      .xout_mon_stat ()
  );

  // accept rules
  logic ref_fill_q;
  logic ref_prev_seen_q;
  logic ref_prev_s_half_q;
  logic ref_prev_m_alt_q;
  logic ref_prev_halved_q;
  logic ref_done_seen_q;
  logic ref_done_s_half_q;
  logic [SINCE_W-1:0] ref_since_q;
  logic ref_changed;
  logic ref_accept;
  logic ref_complete;

  assign ref_changed = ref_prev_seen_q && (in_s_half != ref_prev_s_half_q || in_m_alt != ref_prev_m_alt_q);
  assign ref_accept = env_sof && !ref_changed && !ref_prev_halved_q &&
      !(ref_done_seen_q && in_s_half && !ref_done_s_half_q && ref_since_q < SINCE_W'(S_MAX));
  assign ref_complete = ref_fill_q && env_last && !in_abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_fill_q <= 1'b0;
      ref_prev_seen_q <= 1'b0;
      ref_prev_s_half_q <= 1'b0;
      ref_prev_m_alt_q <= 1'b0;
      ref_prev_halved_q <= 1'b0;
      ref_done_seen_q <= 1'b0;
      ref_done_s_half_q <= 1'b0;
      ref_since_q <= '0;
    end else begin
      if (env_sof) begin
        ref_fill_q <= ref_accept;
        ref_prev_seen_q <= 1'b1;
        ref_prev_s_half_q <= in_s_half;
        ref_prev_m_alt_q <= in_m_alt;
        ref_prev_halved_q <= ref_changed && in_s_half && !ref_prev_s_half_q;
      end else if (env_end) begin
        ref_fill_q <= 1'b0;
      end
      if (ref_complete) begin
        ref_done_seen_q <= 1'b1;
        ref_done_s_half_q <= env_s_half_q;
        ref_since_q <= '0;
      end else if (ref_since_q != SINCE_W'(S_MAX)) begin
        ref_since_q <= ref_since_q + 1'b1;
      end
    end
  end

  // output schedule: S beats from a fixed delay after every completed superframe
  logic [FULL_DELAY-1:0] done_valid_q;
  logic [FULL_DELAY-1:0] done_half_q;
  logic sched_start;
  logic sched_half;
  logic win_act_q;
  logic win_half_q;
  logic [BEAT_W-1:0] win_beat_q;
  logic exp_valid;
  logic [BEAT_W-1:0] exp_beat;
  logic exp_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= '0;
      done_half_q  <= '0;
    end else begin
      done_valid_q <= {done_valid_q[FULL_DELAY-2:0], ref_complete};
      done_half_q  <= {done_half_q[FULL_DELAY-2:0], env_s_half_q};
    end
  end

  assign sched_start = (done_valid_q[HALF_DELAY-1] && done_half_q[HALF_DELAY-1]) ||
      (done_valid_q[FULL_DELAY-1] && !done_half_q[FULL_DELAY-1]);
  assign sched_half = done_valid_q[HALF_DELAY-1] && done_half_q[HALF_DELAY-1];
  assign exp_valid = sched_start || win_act_q;
  assign exp_beat = sched_start ? '0 : win_beat_q;
  assign exp_half = sched_start ? sched_half : win_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_act_q  <= 1'b0;
      win_half_q <= 1'b0;
      win_beat_q <= '0;
    end else if (exp_valid) begin
      win_act_q  <= exp_beat != (exp_half ? BEAT_W'(S_MAX / 2 - 1) : BEAT_W'(S_MAX - 1));
      win_half_q <= exp_half;
      win_beat_q <= exp_beat + 1'b1;
    end
  end

  // sub-block misses of the superframe at the input
  logic [LANES-1:0] sf_miss_q;
  logic [LANES-1:0] sf_miss;
  logic [BEAT_W-1:0] sf_beat;
  logic sf_half;
  logic sf_written;

  assign sf_beat = env_sof ? '0 : env_beat_q;
  assign sf_half = env_sof ? in_s_half : env_s_half_q;
  assign sf_written = env_sof ? ref_accept : (ref_fill_q && !in_abandon);

  always_comb begin
    sf_miss = env_sof ? '0 : sf_miss_q;
    if (in_valid && (env_sof || env_in_sf_q) && nat.sb_first) begin
      sf_miss[sf_half?LANE_W'(sf_beat>>($clog2(S_MAX/LANES)-1)) :
              LANE_W'(sf_beat>>$clog2(S_MAX/LANES))] = in_sb_miss;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_miss_q <= '0;
    end else begin
      sf_miss_q <= sf_miss;
    end
  end

  // tail status: the first TAIL_HEADS heads of the next superframe, its sof the first valid beat and no abandon
  // or other sof before the last head, within 2S - S/LANES cycles of the eof beat, a miss otherwise
  logic ref_tail_pend_q;
  logic ref_tail_collect_q;
  logic ref_tail_acc_q;
  logic [2:0] ref_tail_heads_q;
  logic ref_tail_half_q;
  logic [AGE_W-1:0] ref_tail_age_q;
  logic [AGE_W-1:0] ref_tail_limit;
  logic ref_tail_late;
  logic ref_tail_cut;
  logic ref_tail_last;
  logic ref_tail_done;
  logic ref_tail_miss;

  assign ref_tail_limit = ref_tail_half_q ? AGE_W'(S_MAX - S_MAX / 2 / LANES) :
                                            AGE_W'(2 * S_MAX - S_MAX / LANES);
  assign ref_tail_late = ref_tail_age_q > ref_tail_limit;
  assign ref_tail_cut = in_abandon || (in_valid && env_sof);
  assign ref_tail_last = in_valid && nat.sb_first && int'(ref_tail_heads_q) + 1 == int'(TAIL_HEADS);
  assign ref_tail_done = ref_tail_pend_q && (ref_tail_late ||
      (!ref_tail_collect_q && in_valid && (!env_sof || TAIL_HEADS == 1)) ||
      (ref_tail_collect_q && (ref_tail_cut || ref_tail_last)));
  assign ref_tail_miss = ref_tail_late || (ref_tail_collect_q ? (ref_tail_cut || ref_tail_acc_q || in_sb_miss) :
                                                                (!env_sof || in_sb_miss));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tail_pend_q <= 1'b0;
      ref_tail_collect_q <= 1'b0;
      ref_tail_acc_q <= 1'b0;
      ref_tail_heads_q <= '0;
      ref_tail_half_q <= 1'b0;
      ref_tail_age_q  <= '0;
    end else if (ref_complete) begin
      ref_tail_pend_q <= 1'b1;
      ref_tail_collect_q <= 1'b0;
      ref_tail_half_q <= env_s_half_q;
      ref_tail_age_q  <= AGE_W'(1);
    end else if (ref_tail_done) begin
      ref_tail_pend_q <= 1'b0;
      ref_tail_collect_q <= 1'b0;
    end else if (ref_tail_pend_q) begin
      ref_tail_age_q <= ref_tail_age_q + 1'b1;
      if (!ref_tail_collect_q && in_valid) begin
        ref_tail_collect_q <= 1'b1;
        ref_tail_acc_q <= in_sb_miss;
        ref_tail_heads_q <= 3'd1;
      end else if (ref_tail_collect_q && in_valid && nat.sb_first) begin
        ref_tail_acc_q <= ref_tail_acc_q || in_sb_miss;
        ref_tail_heads_q <= ref_tail_heads_q + 1'b1;
      end
    end
  end

  // one tracked symbol, chosen by the solver
  logic trk_armed_q;
  logic trk_done_q;
  logic [BEAT_W-1:0] trk_beat_q;
  logic [LANE_W-1:0] trk_slot_q;
  logic trk_pol_q;
  iq_t trk_data_q;
  logic [LANES-1:0] trk_miss_q;
  logic trk_tail_wait_q;
  logic trk_tail_miss_q;
  logic [COUNT_W-1:0] trk_count_q;
  logic trk_pick;
  logic [BEAT_W-1:0] trk_beat;
  logic trk_due;
  logic [LANE_W-1:0] trk_sub_block;
  logic trk_erase;
  logic trk_pilot;
  cplx_t trk_expect;
  cplx_t trk_out;

  assign trk_pick = in_pick && !trk_armed_q && !trk_done_q && in_valid && sf_written;
  assign trk_due  = trk_done_q && (trk_count_q == '0);
  assign trk_beat = trk_pick ? sf_beat : trk_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_armed_q <= 1'b0;
      trk_done_q  <= 1'b0;
      trk_count_q <= '0;
      trk_miss_q  <= '0;
      trk_tail_wait_q <= 1'b0;
      trk_tail_miss_q <= 1'b0;
    end else begin
      if ((trk_pick || trk_armed_q) && env_end) begin
        trk_tail_wait_q <= ref_complete;
      end else if (trk_tail_wait_q && ref_tail_done) begin
        trk_tail_wait_q <= 1'b0;
        trk_tail_miss_q <= ref_tail_miss;
      end
      if (trk_pick) begin
        trk_beat_q <= sf_beat;
        trk_slot_q <= in_pick_slot;
        trk_pol_q  <= in_pick_pol;
        trk_data_q <= in_pick_pol ? symbols.y[in_pick_slot] : symbols.x[in_pick_slot];
      end
      if ((trk_pick || trk_armed_q) && env_end) begin
        trk_armed_q <= 1'b0;
        trk_done_q <= ref_complete;
        trk_count_q <= COUNT_W'(env_s_half_q ? HALF_DELAY - 1 : FULL_DELAY - 1) + COUNT_W'(trk_beat);
        trk_miss_q <= sf_miss;
      end else if (trk_pick) begin
        trk_armed_q <= 1'b1;
      end else if (trk_due) begin
        trk_done_q <= 1'b0;
      end else if (trk_done_q) begin
        trk_count_q <= trk_count_q - 1'b1;
      end
    end
  end

  always_comb begin
    logic [SYM_W-1:0] symbol;
    trk_sub_block =
        LANE_W'(trk_beat_q >> (exp_half ? $clog2(S_MAX / LANES) - 1 : $clog2(S_MAX / LANES)));
    symbol = exp_half ? SYM_W'({trk_beat_q, trk_slot_q} & SYM_W'(S_MAX / 2 - 1)) :
                        SYM_W'({trk_beat_q, trk_slot_q} & SYM_W'(S_MAX - 1));
    trk_pilot = symbol < SYM_W'(HEAD_PILOTS);
    trk_erase = ($countones(trk_miss_q) >= ((LANES / 8 > 2) ? LANES / 8 : 2)) ||
        trk_miss_q[trk_sub_block] ||
        (trk_sub_block != LANE_W'(LANES - 1) && trk_miss_q[trk_sub_block+1'b1]) ||
        (trk_sub_block == LANE_W'(LANES - 1) && trk_tail_miss_q);
    trk_expect.i = PQ_W'(trk_data_q.i);
    trk_expect.q = PQ_W'(trk_data_q.q);
    trk_out = trk_pol_q ? out.data.y[trk_slot_q] : out.data.x[trk_slot_q];
  end

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n) xin_accept == ref_accept);

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out.valid == exp_valid);

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(sched_start && win_act_q));

  a_out_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !exp_valid || out.beat == exp_beat);

  a_out_sof :
  assert property (@(posedge clk) disable iff (!rst_n) !exp_valid || out.sof == (exp_beat == '0));

  a_out_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      !exp_valid || out.eof == (exp_beat == (exp_half ? BEAT_W'(S_MAX / 2 - 1) : BEAT_W'(S_MAX - 1))));

  a_tail_known :
  assert property (@(posedge clk) disable iff (!rst_n) !(trk_due && trk_tail_wait_q));

  a_tracked_position :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_due || (out.valid && out.beat == trk_beat_q));

  a_tracked_data :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_due || trk_out == trk_expect);

  a_tracked_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      !trk_due || (out.erase[trk_pol_q][trk_slot_q] == trk_erase && out.pilot[trk_slot_q] == trk_pilot));

endmodule
