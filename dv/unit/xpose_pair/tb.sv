module tb;
  import lds_pkg::*;

  localparam int unsigned LANE_LAT = 5;
  localparam int unsigned XIN_LAT = 6;
  localparam int unsigned XOUT_LAT = 6;
  localparam longint WATCHDOG = 600000;

  typedef struct {
    sf_hdr_t hdr;
    logic [LANES-1:0] sb_miss;
    logic [LANES-1:0][LFSR_W-1:0] sb_lfsr;
    beat_t beats[S_MAX];
    logic [1:0] turn[POLS][LANES][SEG_MAX];
    logic erase[POLS][LANES][SEG_MAX];
    int cut[POLS][LANES];
    bit end_fail[POLS][LANES];
    bit end_drift[POLS][LANES];
    bit foreign[POLS][LANES];
    int end_phase[POLS];
    int next_head[POLS];
    bit tail_miss;
    longint eof_cycle;
  } sf_rec_t;

  // end sums that the head phase of the next sof makes for the last lane
  localparam int END_TARGETS[12] = '{0, 55, 56, 63, 64, 200, 300, 447, 448, 455, 456, 511};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int drift_draws = 0;

  always #5 clk = ~clk;

  // stimulus
  nat_t nat;
  sf_hdr_t hdr;
  logic abandon;

  // transposer pair
  logic xin_next_buf;
  logic xin_accept;
  lane_ctl_t xin_ctl;
  beat_t xin_data;
  sf_tag_t xin_tag;
  xin_stat_t xin_stat;
  lane_ctl_t slip_ctl;
  lanes_pq_t slip_pq;
  sf_tag_t slip_tag;
  side_wr_t slip_side;
  end_wr_t slip_end;
  sof_head_t head;
  sof_head_t head_d[3];
  tail_t tail;
  out_t out;
  sf_hdr_t out_hdr;
  xout_stat_t out_stat;

  lds_xpose_in u_xin (
      .clk             (clk),
      .rst_n           (rst_n),
      .foe_xin_nat     (nat),
      .foe_xin_hdr     (hdr),
      .foe_xin_abandon (abandon),
      .xin_pll_next_buf(xin_next_buf),
      .xin_pll_accept  (xin_accept),
      .xin_pll_ctl     (xin_ctl),
      .xin_pll_data    (xin_data),
      .xin_pll_tag     (xin_tag),
      .xin_xout_tail   (tail),
      .xin_mon_stat    (xin_stat)
  );

  lds_xpose_out u_xout (
      .clk           (clk),
      .rst_n         (rst_n),
      .slip_xout_ctl (slip_ctl),
      .slip_xout_pq  (slip_pq),
      .slip_xout_tag (slip_tag),
      .slip_xout_side(slip_side),
      .slip_xout_end (slip_end),
      .xin_xout_tail (tail),
      .pll_xout_head (head),
      .xout_skew_out (out),
      .xout_skew_hdr (out_hdr),
      .xout_mon_stat (out_stat)
  );

  // reference state
  sf_rec_t recs[$];
  int xin_queue[$];
  int out_queue[$];
  longint cycle = 0;
  int errors = 0;
  int mode = 0;
  int beats_checked = 0;
  int lane_beats_checked = 0;
  int sf_accepted = 0;
  int sf_dropped = 0;
  int sf_abandoned = 0;
  int sf_written = 0;
  int sf_out = 0;
  int tail_misses = 0;
  int flags_carried = 0;
  int commits_exempted = 0;
  int heads_forgiven = 0;
  int turns_erased = 0;
  int turns_kept = 0;
  int sf_whole = 0;
  int sf_one_short = 0;
  int sf_kept_by_confirm = 0;
  int loads_merged = 0;
  int loads_left_by_abandon = 0;
  int loads_left_by_sof = 0;
  int erase_pct = 10;
  int force_lock_flag = -1;
  int last_end_fails = 0;
  int last_end_checks = 0;
  int last_end_counted = 0;
  // failed end checks of the last lane of the superframe out before, which reach the next sof head
  bit [POLS-1:0] last_lane_end = '0;
  int next_heads_erased = 0;
  int force_loads = -1;
  bit expect_accept_known = 1'b0;
  bit expect_accept_flag = 1'b0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int unsigned s_of(input sf_hdr_t h);
    return s_len(h.cfg.s_half);
  endfunction

  // a missed head erases unless at least 8 segments all pass in both polarizations
  function automatic bit confirmed(input int id, input int unsigned k);
    return s_of(recs[id].hdr) / p_len(recs[id].hdr.cfg.p_sel) >= 8 && clean(id, k);
  endfunction

  // no erase bit and no cut in either polarization
  function automatic bit clean(input int id, input int unsigned k);
    int unsigned segments;
    segments = s_of(recs[id].hdr) / p_len(recs[id].hdr.cfg.p_sel);
    for (int pol = 0; pol < POLS; pol++) begin
      if (recs[id].cut[pol][k] < int'(segments)) return 1'b0;
      for (int unsigned seg = 0; seg < segments; seg++) begin
        if (recs[id].erase[pol][k][seg]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // segment after a change of turn without a clean next lane
  function automatic bit turn_before_unclean(input int id, input int pol, input int unsigned k,
                                             input int unsigned seg);
    if (k < LANES - 1 && clean(id, k + 1)) return 1'b0;
    for (int unsigned earlier = 0; earlier < seg; earlier++) begin
      if (recs[id].turn[pol][k][earlier] != recs[id].turn[pol][k][earlier+1]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // end check bounds, from 7/64 turn in 64-QAM
  function automatic bit end_fails(input int sum, input fmt_e fmt);
    if (fmt == FMT_QAM64) return sum >= 56 && sum < 456;
    return sum >= 64 && sum < 448;
  endfunction

  // lane erased whole after foreign pilots in one of the next two lanes, or in the last lane itself or after
  // the phase part of its end check
  function automatic bit shifted(input int id, input int unsigned k);
    for (int pol = 0; pol < POLS; pol++) begin
      int sum;
      if (k + 1 < LANES && recs[id].foreign[pol][k+1]) return 1'b1;
      if (k + 2 < LANES && recs[id].foreign[pol][k+2]) return 1'b1;
      sum = (recs[id].end_phase[pol] + recs[id].next_head[pol]) % 512;
      if (k == LANES - 1 && (recs[id].foreign[pol][k] || (!recs[id].tail_miss && end_fails(
              sum, recs[id].hdr.cfg.fmt
          ))))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit head_erased(input int id, input int unsigned k);
    return recs[id].sb_miss[k] && !confirmed(id, k);
  endfunction

  // enough unconfirmed misses erase the whole superframe
  function automatic bit superframe_erased(input int id);
    int unsigned misses;
    misses = 0;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (head_erased(id, k)) misses++;
    end
    return misses >= ((LANES / 8 > 2) ? LANES / 8 : 2);
  endfunction

  function automatic logic signed [PQ_W-1:0] sext(input logic signed [IQ_W-1:0] value);
    return PQ_W'(value);
  endfunction

  function automatic logic signed [PQ_W-1:0] neg_sat(input logic signed [PQ_W-1:0] value);
    int v;
    v = -int'(value);
    if (v > 2047) v = 2047;
    return PQ_W'(v);
  endfunction

  // lane model: p'' is the symbol, q'' is four times the symbol
  function automatic pq_t lane_pq(input iq_t symbol);
    pq_t pair;
    pair.p.i = sext(symbol.i);
    pair.p.q = sext(symbol.q);
    pair.q.i = PQ_W'(symbol.i) <<< 2;
    pair.q.q = PQ_W'(symbol.q) <<< 2;
    return pair;
  endfunction

  function automatic cplx_t turned(input pq_t pair, input logic [1:0] turn);
    cplx_t value;
    case (turn)
      2'd0: value = pair.p;
      2'd1: value = pair.q;
      2'd2: begin
        value.i = neg_sat(pair.p.i);
        value.q = neg_sat(pair.p.q);
      end
      default: begin
        value.i = neg_sat(pair.q.i);
        value.q = neg_sat(pair.q.q);
      end
    endcase
    return value;
  endfunction

  // input reference model
  bit m_fill = 1'b0;
  bit m_fill_buf = 1'b0;
  bit m_next_buf = 1'b0;
  int m_id = -1;
  bit m_prev_seen = 1'b0;
  bit m_prev_s_half = 1'b0;
  logic [5:0] m_prev_m = '0;
  bit m_prev_halved = 1'b0;
  bit m_done_seen = 1'b0;
  bit m_done_s_half = 1'b0;
  longint m_done_cycle = 0;
  int m_tail_id = -1;
  int m_tail_heads = 0;
  bit m_tail_miss = 1'b0;
  bit m_lock_carry = 1'b0;
  bit m_iq_load_carry = 1'b0;
  bit m_skew_load_carry = 1'b0;

  // xin-side and lane state
  int x_id = -1;
  int x_j = 0;
  bit x_active = 1'b0;
  lane_ctl_t lane_ctl_d[LANE_LAT];
  beat_t lane_data_d[LANE_LAT];
  sf_tag_t lane_tag_d[LANE_LAT];
  side_wr_t lane_side_d[LANE_LAT];
  end_wr_t lane_end_d[LANE_LAT];

  always @(posedge clk) begin
    if (rst_n) begin
      bit sof;
      bit rel;
      bit exp_accept;
      bit exp_written;
      bit exp_next_buf;
      side_wr_t side;
      end_wr_t end_w;
      sof_head_t new_head;
      logic [POLS-1:0] expect_count;

      // tail status of the last written superframe, from the next head or its absence
      sof = nat.valid && nat.sof;
      // every sof head gets a phase, which reaches lds_xpose_out two cycles after the tail status
      new_head.valid = sof;
      for (int pol = 0; pol < POLS; pol++) begin
        new_head.phase[pol] = sof ? END_W'($urandom) : head_d[0].phase[pol];
      end
      // the first valid beat must be a sof, and the first TAIL_HEADS heads must follow in its framing
      if (m_tail_id >= 0) begin
        longint limit;
        bit late;
        limit = 2 * s_of(recs[m_tail_id].hdr) - s_of(recs[m_tail_id].hdr) / LANES;
        late = cycle - recs[m_tail_id].eof_cycle > limit;
        if (m_tail_heads == 0) begin
          if (sof && !late) begin
            m_tail_miss = nat.sb_miss;
            m_tail_heads = 1;
            for (int pol = 0; pol < POLS; pol++) begin
              int target;
              target = END_TARGETS[$urandom_range(11)];
              new_head.phase[pol] = END_W'(target - recs[m_tail_id].end_phase[pol]);
              recs[m_tail_id].next_head[pol] = int'(new_head.phase[pol]);
            end
          end else if (nat.valid || late) begin
            m_tail_miss = 1'b1;
            m_tail_heads = -1;
          end
        end else if (late || abandon || sof) begin
          m_tail_miss = 1'b1;
          m_tail_heads = -1;
        end else if (nat.valid && nat.sb_first) begin
          m_tail_miss = m_tail_miss || nat.sb_miss;
          m_tail_heads++;
        end
        if (m_tail_heads < 0 || m_tail_heads == TAIL_HEADS) begin
          recs[m_tail_id].tail_miss = m_tail_miss;
          m_tail_id = -1;
          m_tail_heads = 0;
        end
      end

      // input side
      rel = m_fill && (abandon || sof);
      exp_accept = 1'b0;
      exp_written = 1'b0;
      exp_next_buf = rel ? m_fill_buf : m_next_buf;
      if (rel) begin
        m_fill = 1'b0;
        m_next_buf = m_fill_buf;
        sf_abandoned++;

        // load requests of an abandoned superframe go on to the next accepted one
        if (recs[m_id].hdr.cfg.iq_load || recs[m_id].hdr.cfg.skew_load) begin
          if (sof) loads_left_by_sof++;
          else loads_left_by_abandon++;
        end
        m_iq_load_carry   = m_iq_load_carry || recs[m_id].hdr.cfg.iq_load;
        m_skew_load_carry = m_skew_load_carry || recs[m_id].hdr.cfg.skew_load;
      end
      if (sof) begin
        bit changed;
        bit halved;
        bit nobuf;
        bit exempt;
        changed = m_prev_seen && (hdr.cfg.s_half != m_prev_s_half || hdr.cfg.bps_m != m_prev_m);
        exempt = hdr.first_after_lock && !(m_done_seen && (cycle - m_done_cycle - 1 < S_MAX));
        halved = changed && hdr.cfg.s_half && !m_prev_s_half && !exempt;
        nobuf = m_done_seen && hdr.cfg.s_half && !m_done_s_half && (cycle - m_done_cycle - 1 < S_MAX);
        exp_accept = ((!changed && !m_prev_halved) || exempt) && !nobuf;
        if (exempt && (changed || m_prev_halved)) commits_exempted++;
        m_prev_seen = 1'b1;
        m_prev_s_half = hdr.cfg.s_half;
        m_prev_m = hdr.cfg.bps_m;
        m_prev_halved = halved;
        if (xin_next_buf != exp_next_buf) fail("xin_pll_next_buf");
        if (expect_accept_known && exp_accept != expect_accept_flag)
          fail("reference accept differs from scenario");
        if (exp_accept) begin
          sf_rec_t rec;
          rec.hdr = hdr;
          // a dropped first superframe after a lock hands its flag to the next accepted one
          if (m_lock_carry && !hdr.first_after_lock) flags_carried++;
          rec.hdr.first_after_lock = hdr.first_after_lock || m_lock_carry;
          m_lock_carry = 1'b0;
          rec.hdr.cfg.iq_load = hdr.cfg.iq_load || m_iq_load_carry;
          rec.hdr.cfg.skew_load = hdr.cfg.skew_load || m_skew_load_carry;
          if (rec.hdr != hdr && rec.hdr.first_after_lock == hdr.first_after_lock) loads_merged++;
          m_iq_load_carry   = 1'b0;
          m_skew_load_carry = 1'b0;
          for (int pol = 0; pol < POLS; pol++) begin
            for (int lane = 0; lane < LANES; lane++) begin
              int unsigned segments;
              segments = s_of(hdr) / p_len(hdr.cfg.p_sel);
              // sparse turn changes, so that the guard segments leave unerased segments between them
              for (int seg = 0; seg < SEG_MAX; seg++) begin
                if (seg == 0 || $urandom_range(99) < 15) rec.turn[pol][lane][seg] = 2'($urandom_range(3));
                else rec.turn[pol][lane][seg] = rec.turn[pol][lane][seg-1];
                rec.erase[pol][lane][seg] = ($urandom_range(99) < erase_pct);
              end
              rec.cut[pol][lane] = ($urandom_range(99) < 70) ? segments : $urandom_range(segments);
              // the fail bit of the last lane carries only its lock flag
              rec.end_fail[pol][lane] = $urandom_range(99) < ((lane < LANES - 1) ? 20 : 10);
              // drift bits from a counter, so that the random draws of the other fields stay as they were
              rec.end_drift[pol][lane] = (drift_draws % 11) == 3;
              drift_draws++;
              rec.foreign[pol][lane] = $urandom_range(99) < 4;
            end
            rec.end_phase[pol] = $urandom_range(511);
            rec.next_head[pol] = 0;
          end
          rec.tail_miss = 1'b0;
          recs.push_back(rec);
          m_id = recs.size() - 1;
          m_fill = 1'b1;
          m_fill_buf = exp_next_buf;
          m_next_buf = !exp_next_buf;
          sf_accepted++;
        end else begin
          sf_dropped++;
          if (hdr.first_after_lock) m_lock_carry = 1'b1;
          m_iq_load_carry   = m_iq_load_carry || hdr.cfg.iq_load;
          m_skew_load_carry = m_skew_load_carry || hdr.cfg.skew_load;
        end
      end
      if (m_fill && nat.valid) begin
        int unsigned k;
        k = nat.beat / (s_of(recs[m_id].hdr) / LANES);
        recs[m_id].beats[nat.beat] = nat.data;
        if (nat.sb_first) begin
          recs[m_id].sb_miss[k] = nat.sb_miss;
          recs[m_id].sb_lfsr[k] = nat.sb_lfsr;
        end
        if (nat.eof) begin
          recs[m_id].eof_cycle = cycle;
          m_tail_id = m_id;
          xin_queue.push_back(m_id);
          out_queue.push_back(m_id);
          m_done_seen = 1'b1;
          m_done_s_half = recs[m_id].hdr.cfg.s_half;
          m_done_cycle = cycle;
          m_fill = 1'b0;
          exp_written = 1'b1;
          sf_written++;
        end
      end
      if (xin_accept != exp_accept)
        fail($sformatf("xin_pll_accept %0b, expected %0b", xin_accept, exp_accept));
      if (xin_stat.sf_dropped != (sof && !exp_accept)) fail("sf_dropped pulse");
      if (xin_stat.sf_abandoned != rel) fail("sf_abandoned pulse");
      if (xin_stat.sf_written != exp_written) fail("sf_written pulse");

      // lane order at the xin output
      side  = '0;
      end_w = '0;
      if (xin_ctl.valid) begin
        if (xin_ctl.first) begin
          if (x_active) fail("ctl.first before the previous superframe ended");
          if (xin_queue.size() == 0) begin
            fail("ctl.first without a written superframe");
          end else begin
            x_id = xin_queue.pop_front();
            x_j = 0;
            x_active = 1'b1;
            if (cycle != recs[x_id].eof_cycle + XIN_LAT)
              fail($sformatf("ctl.first at %0d, eof at %0d", cycle, recs[x_id].eof_cycle));
            if (xin_tag.hdr != recs[x_id].hdr) fail("tag hdr");
            if (xin_tag.sb_miss != recs[x_id].sb_miss) fail("tag sb_miss");
            if (xin_tag.sb_lfsr != recs[x_id].sb_lfsr) fail("tag sb_lfsr");
          end
        end
        if (!x_active) begin
          fail("ctl.valid outside a superframe");
        end else begin
          int unsigned s;
          int unsigned per_sb;
          int unsigned p;
          s = s_of(recs[x_id].hdr);
          per_sb = s / LANES;
          p = p_len(recs[x_id].hdr.cfg.p_sel);
          if (xin_ctl.j != SYM_W'(x_j)) fail("ctl.j");
          if (xin_ctl.last != (x_j == s - 1)) fail("ctl.last");
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            int unsigned b;
            int unsigned slot;
            b = lane * per_sb + x_j / LANES;
            slot = x_j % LANES;
            if (xin_data.x[lane] != recs[x_id].beats[b].x[slot] || xin_data.y[lane] != recs[x_id].beats[b].y[slot])
              fail($sformatf("lane %0d data at j %0d", lane, x_j));
          end
          lane_beats_checked++;
          // side writes: segment 0 with ctl.first, the others at their last symbol
          if (x_j == 0 || ((x_j + 1) % p == 0 && x_j + 1 != p)) begin
            int unsigned seg;
            seg = (x_j == 0) ? 0 : (x_j + 1) / p - 1;
            side.valid = 1'b1;
            side.last = (x_j == s - 1);
            side.seg = SEG_W'(seg);
            for (int pol = 0; pol < POLS; pol++) begin
              for (int lane = 0; lane < LANES; lane++) begin
                side.turn[pol][lane] = recs[x_id].turn[pol][lane][seg];
                side.erase[pol][lane] = recs[x_id].erase[pol][lane][seg];
                side.cut[pol][lane] = side.last ? (SEG_W + 1)'(recs[x_id].cut[pol][lane]) :
                    (SEG_W + 1)'($urandom);
                side.foreign[pol][lane] = side.last ? recs[x_id].foreign[pol][lane] : 1'($urandom);
              end
            end
          end
          // end write with the last symbol
          if (x_j == s - 1) begin
            end_w.valid = 1'b1;
            for (int pol = 0; pol < POLS; pol++) begin
              for (int lane = 0; lane < LANES; lane++) begin
                end_w.fail[pol][lane]  = recs[x_id].end_fail[pol][lane];
                end_w.drift[pol][lane] = recs[x_id].end_drift[pol][lane];
              end
              end_w.phase[pol] = END_W'(recs[x_id].end_phase[pol]);
            end
          end
          x_j++;
          if (x_j == s) x_active = 1'b0;
        end
      end else if (x_active) begin
        fail("bubble in the lane read");
      end

      // natural order at the xout output, and the count of the last lane's end check, which shows
      // three cycles before the first beat of sub-block LANES - 1 leaves
      expect_count = '0;
      if (out_queue.size() != 0 &&
          cycle >= recs[out_queue[0]].eof_cycle + XIN_LAT + LANE_LAT + s_of(
              recs[out_queue[0]].hdr
          ) - 1 + XOUT_LAT) begin
        int id;
        int unsigned s;
        int unsigned per_sb;
        int unsigned p;
        int unsigned b;
        int unsigned k;
        id = out_queue[0];
        s = s_of(recs[id].hdr);
        per_sb = s / LANES;
        p = p_len(recs[id].hdr.cfg.p_sel);
        b = cycle - (recs[id].eof_cycle + XIN_LAT + LANE_LAT + s - 1 + XOUT_LAT);
        k = b / per_sb;
        if (b == (LANES - 1) * per_sb - 3 && !recs[id].tail_miss) begin
          for (int pol = 0; pol < POLS; pol++) begin
            int sum;
            sum = (recs[id].end_phase[pol] + recs[id].next_head[pol]) % 512;
            expect_count[pol] = end_fails(sum, recs[id].hdr.cfg.fmt) || recs[id].end_fail[pol][LANES-1];
          end
        end
        if (!out.valid) begin
          fail($sformatf("missing output beat %0d", b));
        end else begin
          if (out.beat != BEAT_W'(b)) fail($sformatf("output beat %0d, expected %0d", out.beat, b));
          if (out.sof != (b == 0)) fail("sof");
          if (out.eof != (b == s - 1)) fail("eof");
          if (b == 0 && out_hdr != recs[id].hdr) fail("xout_skew_hdr");
          for (int unsigned slot = 0; slot < LANES; slot++) begin
            int unsigned n;
            int unsigned seg;
            bit pilot;
            n = (b % per_sb) * LANES + slot;
            seg = n / p;
            pilot = (n < HEAD_PILOTS) || (n % p == 0);
            if (out.pilot[slot] != pilot) fail($sformatf("pilot flag beat %0d slot %0d", b, slot));
            for (int pol = 0; pol < POLS; pol++) begin
              bit erase;
              bit last_end_fail;
              iq_t symbol;
              cplx_t value;
              erase = superframe_erased(id) || head_erased(id, k) ||
                  (k < LANES - 1 && head_erased(id, k + 1)) ||
                  (k == LANES - 1 && recs[id].tail_miss) || shifted(id, k) || recs[id].erase[pol][k][seg] ||
                  int'(seg) >= recs[id].cut[pol][k];
              // end check: the last two segments, the two slots before them and the next head pilots
              if (k == LANES - 1) begin
                int sum;
                sum = (recs[id].end_phase[pol] + recs[id].next_head[pol]) % 512;
                last_end_fail = (!recs[id].tail_miss && end_fails(sum, recs[id].hdr.cfg.fmt)) ||
                    recs[id].end_fail[pol][k];
              end else begin
                last_end_fail = recs[id].end_fail[pol][k];
              end
              if (last_end_fail && (seg + 2 >= s / p || (seg + 3 == s / p && n % p >= p - 2)))
                erase = 1'b1;
              if (k > 0 && recs[id].end_fail[pol][k-1] && n < 3) erase = 1'b1;
              if (k == 0 && last_lane_end[pol] && n < 3) erase = 1'b1;
              if (k == 0 && last_lane_end[pol] && n == 0) next_heads_erased++;
              // a drifting last segment alone
              if (recs[id].end_drift[pol][k] && seg + 1 == s / p) erase = 1'b1;
              // guard segment before a turn change and the slots the skew fir reaches
              if (seg + 2 < s / p && recs[id].turn[pol][k][seg+1] != recs[id].turn[pol][k][seg+2])
                erase = 1'b1;
              if (seg >= 1 && n % p <= 2 &&
                  recs[id].turn[pol][k][seg-1] != recs[id].turn[pol][k][seg])
                erase = 1'b1;
              if (seg >= 2 && n % p <= 2 &&
                  recs[id].turn[pol][k][seg-2] != recs[id].turn[pol][k][seg-1] &&
                  (recs[id].erase[pol][k][seg-1] || int'(seg) - 1 >= recs[id].cut[pol][k]))
                erase = 1'b1;
              if (seg + 3 < s / p && n % p >= p - 2 &&
                  recs[id].turn[pol][k][seg+2] != recs[id].turn[pol][k][seg+3])
                erase = 1'b1;
              if (turn_before_unclean(id, pol, k, seg)) erase = 1'b1;
              symbol = (pol == 0) ? recs[id].beats[b].x[slot] : recs[id].beats[b].y[slot];
              value  = turned(lane_pq(symbol), recs[id].turn[pol][k][seg]);
              if (out.erase[pol][slot] != erase)
                fail($sformatf("erase flag beat %0d slot %0d pol %0d", b, slot, pol));
              if ((pol == 0 ? out.data.x[slot] : out.data.y[slot]) != value)
                fail($sformatf("data beat %0d slot %0d pol %0d", b, slot, pol));
            end
          end
        end
        beats_checked++;
        if (b == s - 1) begin
          int unsigned misses;
          int unsigned limit;
          if (recs[id].tail_miss) tail_misses++;
          // miss count at, one short of and pushed below the limit by confirmed misses
          misses = 0;
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            if (head_erased(id, lane)) misses++;
          end
          limit = (LANES / 8 > 2) ? LANES / 8 : 2;
          if (misses >= limit) sf_whole++;
          if (misses + 1 == limit) sf_one_short++;
          if (misses < limit && $countones(recs[id].sb_miss) >= limit) sf_kept_by_confirm++;
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            if (recs[id].sb_miss[lane] && confirmed(id, lane)) heads_forgiven++;
            // lanes with a change of turn, by the state of the next lane
            for (int pol = 0; pol < POLS; pol++) begin
              if (turn_before_unclean(id, pol, lane, s / p - 1)) turns_erased++;
              else if (lane < LANES - 1) begin
                for (int unsigned seg = 0; seg + 1 < s / p; seg++) begin
                  if (recs[id].turn[pol][lane][seg] != recs[id].turn[pol][lane][seg+1]) begin
                    turns_kept++;
                    break;
                  end
                end
              end
            end
          end
          for (int pol = 0; pol < POLS; pol++) begin
            int sum;
            sum = (recs[id].end_phase[pol] + recs[id].next_head[pol]) % 512;
            last_lane_end[pol] = 1'b0;
            if (!recs[id].tail_miss) begin
              last_end_checks++;
              last_lane_end[pol] = end_fails(sum, recs[id].hdr.cfg.fmt) || recs[id].end_fail[pol][LANES-1];
              if (last_lane_end[pol]) last_end_fails++;
            end
          end
          void'(out_queue.pop_front());
          sf_out++;
        end
      end else if (out.valid) begin
        fail("unexpected output beat");
      end
      if (out_stat.end_fail != expect_count)
        fail($sformatf("end check count %b, expected %b", out_stat.end_fail, expect_count));
      last_end_counted += int'(out_stat.end_fail[0]) + int'(out_stat.end_fail[1]);

      lane_side_d[0] <= side;
      lane_end_d[0] <= end_w;
      head_d[0] <= new_head;
      head_d[1] <= head_d[0];
      head_d[2] <= head_d[1];
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $fatal(1);
      end
    end
  end

  // identity lanes of fixed latency
  always @(posedge clk) begin
    lane_ctl_d[0] <= rst_n ? xin_ctl : '0;
    if (!rst_n) begin
      lane_side_d[0] <= '0;
      lane_end_d[0] <= '0;
      head_d[0] <= '0;
      head_d[1] <= '0;
      head_d[2] <= '0;
    end
    lane_data_d[0] <= xin_data;
    lane_tag_d[0]  <= xin_tag;
    for (int stage = 1; stage < LANE_LAT; stage++) begin
      lane_ctl_d[stage]  <= lane_ctl_d[stage-1];
      lane_data_d[stage] <= lane_data_d[stage-1];
      lane_tag_d[stage]  <= lane_tag_d[stage-1];
      lane_side_d[stage] <= lane_side_d[stage-1];
      lane_end_d[stage]  <= lane_end_d[stage-1];
    end
  end

  always_comb begin
    slip_ctl  = lane_ctl_d[LANE_LAT-1];
    slip_tag  = lane_tag_d[LANE_LAT-1];
    slip_side = lane_side_d[LANE_LAT-1];
    slip_end  = lane_end_d[LANE_LAT-1];
    head      = head_d[2];
    for (int lane = 0; lane < LANES; lane++) begin
      slip_pq.x[lane] = lane_pq(lane_data_d[LANE_LAT-1].x[lane]);
      slip_pq.y[lane] = lane_pq(lane_data_d[LANE_LAT-1].y[lane]);
    end
  end

  // stimulus
  function automatic iq_t random_symbol();
    iq_t symbol;
    symbol.i = ($urandom_range(15) == 0) ? IQ_W'(-512) : IQ_W'($urandom);
    symbol.q = ($urandom_range(15) == 0) ? IQ_W'(-512) : IQ_W'($urandom);
    return symbol;
  endfunction

  function automatic beat_t random_beat();
    beat_t beat;
    for (int lane = 0; lane < LANES; lane++) begin
      beat.x[lane] = random_symbol();
      beat.y[lane] = random_symbol();
    end
    return beat;
  endfunction

  function automatic sf_hdr_t random_hdr(input bit s_half, input logic [5:0] m,
                                         input p_sel_e p_sel);
    sf_hdr_t value;
    logic [$bits(sf_hdr_t)-1:0] bits;
    for (int word = 0; word < ($bits(sf_hdr_t) + 31) / 32; word++) begin
      bits[word*32+:32] = $urandom;
    end
    value = bits;
    value.cfg.s_half = s_half;
    value.cfg.bps_m = m;
    value.cfg.p_sel = p_sel;
    return value;
  endfunction

  task automatic idle(input int cycles, input int junk_pct);
    for (int count = 0; count < cycles; count++) begin
      nat_t beat;
      beat = '0;
      beat.valid = ($urandom_range(99) < junk_pct);
      beat.beat = BEAT_W'($urandom);
      beat.sb_first = $urandom_range(1);
      beat.sb_miss = $urandom_range(1);
      beat.data = random_beat();
      @(posedge clk);
      nat <= beat;
      abandon <= 1'b0;
    end
  endtask

  // one superframe; stop_at >= 0 ends it early, with an abandon pulse when with_abandon is set
  task automatic send_sf(input bit s_half, input logic [5:0] m, input p_sel_e p_sel,
                         input int gap_pct, input int miss_pct, input int stop_at,
                         input bit with_abandon, input bit abandon_at_sof);
    int unsigned s;
    int unsigned per_sb;
    sf_hdr_t new_hdr;
    s = s_len(s_half);
    per_sb = s / LANES;
    new_hdr = random_hdr(s_half, m, p_sel);
    if (force_lock_flag >= 0) new_hdr.first_after_lock = force_lock_flag[0];
    if (force_loads >= 0) begin
      new_hdr.cfg.iq_load   = force_loads[0];
      new_hdr.cfg.skew_load = force_loads[1];
    end
    for (int unsigned b = 0; b < s; b++) begin
      nat_t beat;
      while (b != 0 && $urandom_range(
          99
      ) < gap_pct) begin
        @(posedge clk);
        nat.valid <= 1'b0;
        abandon   <= 1'b0;
      end
      beat = '0;
      beat.valid = 1'b1;
      beat.sof = (b == 0);
      beat.eof = (b == s - 1);
      beat.beat = BEAT_W'(b);
      beat.sb_first = (b % per_sb == 0);
      beat.sb_miss = beat.sb_first && ($urandom_range(99) < miss_pct);
      beat.sb_lfsr = LFSR_W'($urandom);
      beat.data = random_beat();
      if (int'(b) == stop_at) begin
        if (with_abandon) begin
          @(posedge clk);
          beat.sof = 1'b0;
          nat <= beat;
          abandon <= 1'b1;
        end
        return;
      end
      @(posedge clk);
      nat <= beat;
      abandon <= (b == 0) && abandon_at_sof;
      if (b == 0) begin
        hdr <= new_hdr;
      end
    end
  endtask

  task automatic directed(input bit s_half, input logic [5:0] m, input bit accepted);
    expect_accept_known = 1'b1;
    expect_accept_flag  = accepted;
    send_sf(s_half, m, p_sel_e'($urandom_range(2)), 0, 5, -1, 1'b0, 1'b0);
  endtask

  task automatic flagged(input bit s_half, input logic [5:0] m, input bit accepted, input bit lock_flag);
    force_lock_flag = int'(lock_flag);
    directed(s_half, m, accepted);
  endtask

  initial begin
    int drops_before;
    int merged_before;
    nat = '0;
    hdr = '0;
    abandon = 1'b0;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    idle(3, 0);

    case (mode)
      0: begin
        for (int count = 0; count < 8; count++)
        send_sf(1'b0, 6'd32, p_sel_e'(count % 3), 0, 5, -1, 1'b0, 1'b0);
      end
      1: begin
        for (int count = 0; count < 12; count++)
        send_sf(1'b1, 6'd32, p_sel_e'(count % 3), 0, 5, -1, 1'b0, 1'b0);
      end
      2: begin
        for (int count = 0; count < 6; count++) begin
          send_sf(1'b0, 6'd32, p_sel_e'(count % 3), 25, 10, -1, 1'b0, 1'b0);
          idle($urandom_range(40), 50);
        end
        for (int count = 0; count < 6; count++) begin
          send_sf(1'b1, 6'd32, p_sel_e'(count % 3), 25, 10, -1, 1'b0, 1'b0);
          idle($urandom_range(40), 50);
        end
      end
      3: begin
        force_lock_flag = 0;
        directed(1'b0, 6'd32, 1'b1);
        directed(1'b0, 6'd32, 1'b1);
        directed(1'b1, 6'd32, 1'b0);
        directed(1'b1, 6'd32, 1'b0);
        directed(1'b1, 6'd32, 1'b1);
        directed(1'b1, 6'd32, 1'b1);
        directed(1'b0, 6'd32, 1'b0);
        directed(1'b0, 6'd32, 1'b1);
        directed(1'b0, 6'd40, 1'b0);
        directed(1'b0, 6'd40, 1'b1);
        directed(1'b1, 6'd40, 1'b0);
        directed(1'b1, 6'd40, 1'b0);
        directed(1'b1, 6'd40, 1'b1);
        directed(1'b1, 6'd16, 1'b0);
        directed(1'b1, 6'd16, 1'b1);
        directed(1'b0, 6'd16, 1'b0);
        directed(1'b0, 6'd16, 1'b1);
        directed(1'b0, 6'd16, 1'b1);
        // long pauses, so that only the commit rules drop
        idle(2 * S_MAX, 20);
        directed(1'b1, 6'd16, 1'b0);
        idle(2 * S_MAX, 20);
        directed(1'b1, 6'd16, 1'b0);
        idle(2 * S_MAX, 20);
        directed(1'b1, 6'd16, 1'b1);
        expect_accept_known = 1'b0;
      end
      4: begin
        force_lock_flag = 0;
        send_sf(1'b0, 6'd32, PSEL_64, 0, 5, -1, 1'b0, 1'b0);
        send_sf(1'b0, 6'd32, PSEL_64, 0, 5, 100, 1'b1, 1'b0);
        send_sf(1'b0, 6'd32, PSEL_32, 0, 5, -1, 1'b0, 1'b0);
        send_sf(1'b0, 6'd32, PSEL_32, 0, 5, 7, 1'b0, 1'b0);
        send_sf(1'b0, 6'd32, PSEL_128, 10, 5, -1, 1'b0, 1'b0);
        send_sf(1'b0, 6'd32, PSEL_128, 0, 5, 200, 1'b0, 1'b0);
        send_sf(1'b0, 6'd32, PSEL_64, 0, 5, -1, 1'b0, 1'b1);
        // halving with early abandons, so that the free-buffer rule acts
        send_sf(1'b1, 6'd32, PSEL_64, 0, 5, 10, 1'b1, 1'b0);
        send_sf(1'b1, 6'd32, PSEL_64, 0, 5, 10, 1'b1, 1'b0);
        drops_before = sf_dropped;
        send_sf(1'b1, 6'd32, PSEL_64, 0, 5, -1, 1'b0, 1'b0);
        if (sf_dropped != drops_before + 1) fail("free-buffer rule did not drop");
        for (int count = 0; count < 4; count++) send_sf(1'b1, 6'd32, PSEL_32, 0, 5, -1, 1'b0, 1'b0);
        send_sf(1'b1, 6'd32, PSEL_32, 0, 5, 30, 1'b1, 1'b0);
        idle(2, 0);
        send_sf(1'b1, 6'd32, PSEL_32, 0, 5, -1, 1'b0, 1'b0);
        send_sf(1'b1, 6'd32, PSEL_32, 0, 5, -1, 1'b0, 1'b0);

        // a load abandoned by the next sof beat, which is accepted once and dropped once
        merged_before = loads_merged;
        force_loads   = 1;
        send_sf(1'b0, 6'd32, PSEL_64, 0, 5, 50, 1'b0, 1'b0);
        force_loads = 0;
        send_sf(1'b0, 6'd32, PSEL_64, 0, 5, -1, 1'b0, 1'b0);
        force_loads = 2;
        send_sf(1'b0, 6'd32, PSEL_64, 0, 5, 50, 1'b0, 1'b0);
        force_loads = 0;
        send_sf(1'b0, 6'd40, PSEL_64, 0, 5, -1, 1'b0, 1'b0);
        send_sf(1'b0, 6'd40, PSEL_64, 0, 5, -1, 1'b0, 1'b0);
        send_sf(1'b0, 6'd40, PSEL_64, 0, 5, -1, 1'b0, 1'b0);
        if (loads_merged != merged_before + 2)
          fail("an abandoned load must reach exactly one later superframe");
        force_loads = -1;
      end
      6: begin
        // dropped first superframes after a lock, then missed heads on clean lanes
        flagged(1'b0, 6'd32, 1'b1, 1'b0);
        flagged(1'b0, 6'd32, 1'b1, 1'b0);
        flagged(1'b0, 6'd40, 1'b0, 1'b1);
        flagged(1'b0, 6'd40, 1'b1, 1'b0);
        flagged(1'b0, 6'd40, 1'b1, 1'b0);
        flagged(1'b1, 6'd40, 1'b0, 1'b1);
        flagged(1'b1, 6'd40, 1'b0, 1'b0);
        flagged(1'b1, 6'd40, 1'b1, 1'b0);
        flagged(1'b1, 6'd40, 1'b1, 1'b1);
        flagged(1'b1, 6'd40, 1'b1, 1'b0);
        // a lock long after the last written superframe takes a new M, and then a halved S, at once
        idle(S_MAX + 8, 0);
        flagged(1'b1, 6'd48, 1'b1, 1'b1);
        flagged(1'b1, 6'd48, 1'b1, 1'b0);
        flagged(1'b0, 6'd48, 1'b0, 1'b0);
        idle(S_MAX + 8, 0);
        flagged(1'b1, 6'd48, 1'b1, 1'b1);
        flagged(1'b1, 6'd48, 1'b1, 1'b0);
        expect_accept_known = 1'b0;
        force_lock_flag = 0;
        erase_pct = 1;
        for (int count = 0; count < 12; count++)
        send_sf(count >= 6, 6'd40, p_sel_e'(count % 3), 0, 40, -1, 1'b0, 1'b0);
        // clean lanes at N = 16, so that confirmed misses keep some superframes below the miss limit
        erase_pct = 0;
        for (int count = 0; count < 8; count++) send_sf(1'b0, 6'd40, PSEL_32, 0, 40, -1, 1'b0, 1'b0);
      end
      default: begin
        bit s_half;
        logic [5:0] m;
        s_half = 1'b0;
        m = 6'd32;
        for (int count = 0; count < 64; count++) begin
          int stop_at;
          if ($urandom_range(99) < 15) s_half = !s_half;
          if ($urandom_range(99) < 10) m = 6'(16 + 2 * $urandom_range(16));
          stop_at = ($urandom_range(99) < 20) ? $urandom_range(s_len(s_half) - 1) : -1;
          send_sf(s_half, m, p_sel_e'($urandom_range(2)), $urandom_range(3) == 0 ? 20 : 0, 10,
                  stop_at, $urandom_range(1), $urandom_range(3) == 0);
          if ($urandom_range(3) == 0) idle($urandom_range(30), 30);
        end
      end
    endcase

    idle(XIN_LAT + 2, 0);
    while (out_queue.size() != 0) idle(1, 0);
    idle(20, 0);
    if (xin_queue.size() != 0 || x_active) fail("superframes left in the lanes");
    if (sf_out != sf_written) fail("not every written superframe left");
    if (mode <= 1 && sf_dropped != 0) fail("drops at a fixed S and M");
    if (mode == 2 && sf_dropped != 2) fail("a halving with gaps must drop exactly two");
    if (beats_checked == 0) fail("no output checked");
    if (mode == 6 && flags_carried != 2) fail("a dropped first superframe after a lock must hand its flag on twice");
    if (mode == 6 && heads_forgiven == 0) fail("no missed head on a confirmed lane");
    if (mode == 5 && (sf_whole == 0 || sf_one_short == 0))
      fail("miss count never at or one short of the limit");
    if (mode == 6 && sf_kept_by_confirm == 0) fail("no superframe kept below the miss limit by a confirmed miss");
    if (mode == 6 && commits_exempted != 2) fail("a late first superframe after a lock must skip the commit rows twice");
    if (tail_misses == 0 || (mode != 2 && tail_misses == sf_out))
      fail("tail status never or always a miss");
    // with gaps nearly every tail status is a miss, so the last lane is seldom checked there
    if (mode != 2 && (last_end_fails == 0 || last_end_fails == last_end_checks))
      fail("end check of the last lane never or always fails");
    if (last_end_counted != last_end_fails) fail("failed end checks of the last lane not all counted");
    if (mode != 2 && next_heads_erased == 0) fail("no sof head erased by the end check of the last lane before it");
    if (turns_erased == 0 || turns_kept == 0) fail("no change of turn both erased on and kept");
    if ((mode == 3 || mode == 5) && loads_merged == 0) fail("no load request carried past a drop");
    if ((mode == 4 || mode == 5) && (loads_left_by_abandon == 0 || loads_left_by_sof == 0))
      fail("no load request left by both kinds of abandon");
    $display(
        "mode %0d: %0d accepted, %0d written, %0d dropped, %0d abandoned, %0d superframes out, %0d with a tail miss, %0d of %0d end checks of the last lane failed, %0d sof heads erased by them, %0d beats checked, %0d flags carried, %0d commits exempted, %0d heads forgiven, %0d loads merged, %0d loads left by abandon, %0d loads left by sof, %0d lanes with a change of turn erased on and %0d kept by a clean next lane, %0d superframes at the miss limit, %0d one short, %0d kept below it by confirmed misses",
        mode, sf_accepted, sf_written, sf_dropped, sf_abandoned, sf_out, tail_misses,
        last_end_fails, last_end_checks, next_heads_erased, beats_checked, flags_carried, commits_exempted, heads_forgiven,
        loads_merged, loads_left_by_abandon, loads_left_by_sof, turns_erased, turns_kept, sf_whole,
        sf_one_short, sf_kept_by_confirm);
    if (errors != 0) begin
      $display("FAIL %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
