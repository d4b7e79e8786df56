module lds_xpose_in
  import lds_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  nat_t      foe_xin_nat,
    input  sf_hdr_t   foe_xin_hdr,
    input  logic      foe_xin_abandon,
    output logic      xin_pll_next_buf,
    output logic      xin_pll_accept,
    output lane_ctl_t xin_pll_ctl,
    output beat_t     xin_pll_data,
    output sf_tag_t   xin_pll_tag,
    output tail_t     xin_xout_tail,
    output xin_stat_t xin_mon_stat
);

  localparam int unsigned FULL_SHIFT = $clog2(S_MAX / LANES);
  localparam int unsigned HALF_SHIFT = FULL_SHIFT - 1;
  localparam int unsigned ADDR_W = $clog2(S_MAX);
  localparam int unsigned SINCE_W = $clog2(S_MAX + 1);
  localparam int unsigned AGE_W = $clog2(2 * S_MAX + 2);
  localparam int unsigned BUFS = 2;

  typedef struct packed {
    iq_t y;
    iq_t x;
  } word_t;

  localparam int unsigned WORD_W = $bits(word_t);

  typedef word_t [LANES-1:0] row_t;

  function automatic logic [SYM_W-1:0] last_index(input logic s_half);
    return s_half ? SYM_W'(S_MAX / 2 - 1) : SYM_W'(S_MAX - 1);
  endfunction

  function automatic logic [LANE_W-1:0] sub_block(input logic [BEAT_W-1:0] beat,
                                                  input logic s_half);
    return s_half ? LANE_W'(beat >> HALF_SHIFT) : LANE_W'(beat >> FULL_SHIFT);
  endfunction

  // input decisions
  logic sof_in;
  logic release_buf;
  logic changed;
  logic halved;
  logic no_buffer;
  logic exempt;
  logic accept;
  logic next_buf;
  logic write_beat;
  logic write_buf;
  logic write_s_half;
  logic complete;
  logic [LANE_W-1:0] write_sub_block;

  // state
  logic fill_q;
  logic fill_buf_q;
  logic fill_s_half_q;
  logic next_buf_q;
  logic ref_seen_q;
  logic ref_s_half_q;
  logic [5:0] ref_m_q;
  logic ref_halved_q;
  logic done_seen_q;
  logic done_s_half_q;
  logic [SINCE_W-1:0] since_done_q;
  logic [BUFS-1:0] full_q;
  logic lock_carry_q;
  logic iq_load_carry_q;
  logic skew_load_carry_q;
  logic iq_load_held;
  logic skew_load_held;
  sf_hdr_t accept_hdr;
  sf_tag_t tag_q[BUFS];

  // write pipeline
  logic wr_valid_s1;
  logic wr_buf_s1;
  logic [ADDR_W-1:0] wr_addr_s1;
  logic [LANE_W-1:0] wr_amount_s1;
  row_t wr_row_s1;
  row_t wr_rotated;

  // lane read sequencer
  logic rd_act_q;
  logic rd_buf_q;
  logic rd_s_half_q;
  logic rd_next_q;
  logic [SYM_W-1:0] rd_j_q;
  logic rd_last;
  logic rd_start;
  logic [LANES-1:0][ADDR_W-1:0] rd_addr;

  // banks
  logic [LANES-1:0][ADDR_W-1:0] wr_addr;
  row_t [BUFS-1:0] port_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic [BUFS-1:0] bank_we;
  logic [BUFS-1:0] bank_re;
  /* verilator lint_on UNUSEDSIGNAL */

  // read pipeline
  lane_ctl_t ctl_r1;
  lane_ctl_t ctl_r2;
  lane_ctl_t ctl_r3;
  lane_ctl_t ctl_r4;
  row_t rd_row_r3;
  row_t rd_lanes;
  row_t rd_lanes_r4;
  sf_tag_t tag_r4;

  // accept rules
  assign sof_in = foe_xin_nat.valid && foe_xin_nat.sof;
  assign release_buf = fill_q && (foe_xin_abandon || sof_in);

  assign changed = ref_seen_q &&
      (foe_xin_hdr.cfg.s_half != ref_s_half_q || foe_xin_hdr.cfg.bps_m != ref_m_q);
  assign halved = changed && foe_xin_hdr.cfg.s_half && !ref_s_half_q && !exempt;
  assign no_buffer = done_seen_q && foe_xin_hdr.cfg.s_half && !done_s_half_q &&
      (since_done_q < SINCE_W'(S_MAX));
  assign accept = sof_in && ((!changed && !ref_halved_q) || exempt) && !no_buffer;

  // the first superframe of a lock, long enough after the last written one, skips the commit rows
  assign exempt = foe_xin_hdr.first_after_lock && !(done_seen_q && (since_done_q < SINCE_W'(S_MAX)));

  assign next_buf = release_buf ? fill_buf_q : next_buf_q;

  // beats of the superframe being written
  assign write_beat = foe_xin_nat.valid && (accept || (fill_q && !release_buf));
  assign write_buf = accept ? next_buf : fill_buf_q;
  assign write_s_half = accept ? foe_xin_hdr.cfg.s_half : fill_s_half_q;
  assign write_sub_block = sub_block(foe_xin_nat.beat, write_s_half);
  assign complete = write_beat && foe_xin_nat.eof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
      fill_buf_q <= 1'b0;
      fill_s_half_q <= 1'b0;
      next_buf_q <= 1'b0;
    end else begin
      if (accept || complete || release_buf) begin
        fill_q <= accept && !complete;
      end
      if (accept) begin
        fill_buf_q <= next_buf;
        fill_s_half_q <= foe_xin_hdr.cfg.s_half;
      end
      if (accept || release_buf) begin
        next_buf_q <= accept ? !next_buf : next_buf;
      end
    end
  end

  // commit tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_seen_q <= 1'b0;
      ref_s_half_q <= 1'b0;
      ref_m_q <= '0;
      ref_halved_q <= 1'b0;
    end else if (sof_in) begin
      ref_seen_q <= 1'b1;
      ref_s_half_q <= foe_xin_hdr.cfg.s_half;
      ref_m_q <= foe_xin_hdr.cfg.bps_m;
      ref_halved_q <= halved;
    end
  end

  // first superframe after a lock, handed on past a drop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_carry_q <= 1'b0;
    end else if (sof_in && (accept || foe_xin_hdr.first_after_lock)) begin
      lock_carry_q <= !accept;
    end
  end

  // load requests, handed on past a drop or an abandon
  assign iq_load_held = iq_load_carry_q || (release_buf && tag_q[fill_buf_q].hdr.cfg.iq_load);
  assign skew_load_held = skew_load_carry_q || (release_buf && tag_q[fill_buf_q].hdr.cfg.skew_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_load_carry_q   <= 1'b0;
      skew_load_carry_q <= 1'b0;
    end else if (sof_in || release_buf) begin
      iq_load_carry_q   <= !accept && (iq_load_held || (sof_in && foe_xin_hdr.cfg.iq_load));
      skew_load_carry_q <= !accept && (skew_load_held || (sof_in && foe_xin_hdr.cfg.skew_load));
    end
  end

  always_comb begin
    accept_hdr = foe_xin_hdr;
    accept_hdr.first_after_lock = foe_xin_hdr.first_after_lock || lock_carry_q;
    accept_hdr.cfg.iq_load = foe_xin_hdr.cfg.iq_load || iq_load_held;
    accept_hdr.cfg.skew_load = foe_xin_hdr.cfg.skew_load || skew_load_held;
  end

  // distance from the last completed superframe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q   <= 1'b0;
      done_s_half_q <= 1'b0;
      since_done_q  <= '0;
    end else begin
      if (complete) begin
        done_seen_q   <= 1'b1;
        done_s_half_q <= write_s_half;
      end
      if (complete) begin
        since_done_q <= '0;
      end else if (since_done_q != SINCE_W'(S_MAX)) begin
        since_done_q <= since_done_q + 1'b1;
      end
    end
  end

  // tail status of the last written superframe, from the first heads of the next one or from their absence
  localparam int unsigned HEAD_COUNT_W = $clog2(TAIL_HEADS + 1);

  logic tail_pend_q;
  logic tail_collect_q;
  logic tail_miss_q;
  logic [HEAD_COUNT_W-1:0] tail_heads_q;
  logic tail_s_half_q;
  logic [AGE_W-1:0] tail_age_q;
  logic [AGE_W-1:0] tail_limit;
  logic tail_late;
  logic tail_head;
  logic tail_enough;
  logic tail_issue;
  tail_t tail_q;

  assign tail_limit = tail_s_half_q ? AGE_W'(S_MAX - S_MAX / 2 / LANES) :
                                      AGE_W'(2 * S_MAX - S_MAX / LANES);
  assign tail_late = tail_age_q > tail_limit;
  assign tail_head = foe_xin_nat.valid && foe_xin_nat.sb_first;
  assign tail_enough = tail_head && (tail_heads_q == HEAD_COUNT_W'(TAIL_HEADS - 1));

  // The first valid beat must be a sof, and the heads that follow must come in the same superframe.
  always_comb begin
    if (!tail_pend_q) begin
      tail_issue = 1'b0;
    end else if (!tail_collect_q) begin
      tail_issue = tail_late || (foe_xin_nat.valid && (!sof_in || TAIL_HEADS == 1));
    end else begin
      tail_issue = tail_late || foe_xin_abandon || sof_in || tail_enough;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_pend_q <= 1'b0;
      tail_collect_q <= 1'b0;
      tail_miss_q <= 1'b0;
      tail_heads_q <= '0;
      tail_s_half_q <= 1'b0;
      tail_age_q <= '0;
      tail_q <= '0;
    end else begin
      if (complete) begin
        tail_pend_q <= 1'b1;
        tail_collect_q <= 1'b0;
        tail_s_half_q <= write_s_half;
        tail_age_q <= AGE_W'(1);
      end else if (tail_issue) begin
        tail_pend_q <= 1'b0;
        tail_collect_q <= 1'b0;
      end else if (tail_pend_q) begin
        tail_age_q <= tail_age_q + 1'b1;
        if (!tail_collect_q && sof_in) begin
          tail_collect_q <= 1'b1;
          tail_miss_q <= foe_xin_nat.sb_miss;
          tail_heads_q <= HEAD_COUNT_W'(1);
        end else if (tail_collect_q && tail_head) begin
          tail_miss_q  <= tail_miss_q || foe_xin_nat.sb_miss;
          tail_heads_q <= tail_heads_q + 1'b1;
        end
      end
      tail_q.valid <= tail_issue;
      if (tail_issue) begin
        tail_q.miss <= tail_late || !tail_collect_q && (!sof_in || foe_xin_nat.sb_miss) ||
            tail_collect_q && (foe_xin_abandon || sof_in || tail_miss_q || foe_xin_nat.sb_miss);
      end
    end
  end

  // tag assembly
  for (genvar buf_index = 0; buf_index < BUFS; buf_index++) begin : g_tag
    logic hdr_en;
    logic sb_en;

    assign hdr_en = accept && (next_buf == 1'(buf_index));
    assign sb_en  = write_beat && foe_xin_nat.sb_first && (write_buf == 1'(buf_index));

    always_ff @(posedge clk) begin
      if (hdr_en) begin
        tag_q[buf_index].hdr <= accept_hdr;
      end
      if (sb_en) begin
        tag_q[buf_index].sb_miss[write_sub_block] <= foe_xin_nat.sb_miss;
        tag_q[buf_index].sb_lfsr[write_sub_block] <= foe_xin_nat.sb_lfsr;
      end
    end
  end

  // write stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1 <= 1'b0;
    end else begin
      wr_valid_s1 <= write_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (write_beat) begin
      wr_buf_s1 <= write_buf;
      wr_addr_s1 <= ADDR_W'(foe_xin_nat.beat);
      wr_amount_s1 <= LANE_W'(0) - write_sub_block;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        wr_row_s1[lane].x <= foe_xin_nat.data.x[lane];
        wr_row_s1[lane].y <= foe_xin_nat.data.y[lane];
      end
    end
  end

  // slot i to bank (i + k) mod LANES
  lds_barrel #(
      .COUNT(LANES),
      .WIDTH(WORD_W)
  ) u_write_barrel (
      .in_data  (wr_row_s1),
      .in_amount(wr_amount_s1),
      .out_data (wr_rotated)
  );

  // buffer completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
    end else begin
      for (int unsigned buf_index = 0; buf_index < BUFS; buf_index++) begin
        if (complete && write_buf == 1'(buf_index)) begin
          full_q[buf_index] <= 1'b1;
        end else if (rd_start && rd_next_q == 1'(buf_index)) begin
          full_q[buf_index] <= 1'b0;
        end
      end
    end
  end

  // lane read sequencer
  assign rd_last  = rd_act_q && (rd_j_q == last_index(rd_s_half_q));
  assign rd_start = full_q[rd_next_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_act_q <= 1'b0;
      rd_buf_q <= 1'b0;
      rd_s_half_q <= 1'b0;
      rd_next_q <= 1'b0;
      rd_j_q <= '0;
    end else begin
      if (rd_start) begin
        rd_act_q <= 1'b1;
        rd_buf_q <= rd_next_q;
        rd_s_half_q <= tag_q[rd_next_q].hdr.cfg.s_half;
        rd_next_q <= !rd_next_q;
        rd_j_q <= '0;
      end else if (rd_last) begin
        rd_act_q <= 1'b0;
      end else if (rd_act_q) begin
        rd_j_q <= rd_j_q + 1'b1;
      end
    end
  end

  // bank b serves lane (b - j) mod LANES
  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      logic [LANE_W-1:0] lane;
      lane = LANE_W'(bank) - LANE_W'(rd_j_q);
      if (rd_s_half_q) begin
        rd_addr[bank] = (ADDR_W'(lane) << HALF_SHIFT) | ADDR_W'(rd_j_q >> LANE_W);
      end else begin
        rd_addr[bank] = (ADDR_W'(lane) << FULL_SHIFT) | ADDR_W'(rd_j_q >> LANE_W);
      end
    end
  end

  // every bank writes the same row
  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      wr_addr[bank] = wr_addr_s1;
    end
  end

  lds_xpose_banks #(
      .WIDTH(WORD_W)
  ) u_banks (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(wr_valid_s1),
      .write_buf  (wr_buf_s1),
      .write_addr (wr_addr),
      .write_data (wr_rotated),
      .read_valid (rd_act_q),
      .read_buf   (rd_buf_q),
      .read_addr  (rd_addr),
      .read_data  (port_rdata),
      .port_we    (bank_we),
      .port_re    (bank_re)
  );

  // read control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_r1 <= '0;
      ctl_r2 <= '0;
      ctl_r3 <= '0;
      ctl_r4 <= '0;
    end else begin
      ctl_r1.valid <= rd_act_q;
      ctl_r1.first <= rd_act_q && (rd_j_q == '0);
      ctl_r1.last <= rd_last;
      ctl_r1.j <= rd_j_q;
      ctl_r1.buf_id <= rd_buf_q;
      ctl_r2 <= ctl_r1;
      ctl_r3 <= ctl_r2;
      ctl_r4 <= ctl_r3;
    end
  end

  // buffer select, then lane k takes bank (k + j) mod LANES
  always_ff @(posedge clk) begin
    if (ctl_r2.valid) begin
      rd_row_r3 <= port_rdata[ctl_r2.buf_id];
    end
  end

  lds_barrel #(
      .COUNT(LANES),
      .WIDTH(WORD_W)
  ) u_read_barrel (
      .in_data  (rd_row_r3),
      .in_amount(LANE_W'(ctl_r3.j)),
      .out_data (rd_lanes)
  );

  always_ff @(posedge clk) begin
    if (ctl_r3.valid) begin
      rd_lanes_r4 <= rd_lanes;
    end
    if (ctl_r3.valid && ctl_r3.first) begin
      tag_r4 <= tag_q[ctl_r3.buf_id];
    end
  end

  // outputs
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      xin_pll_data.x[lane] = rd_lanes_r4[lane].x;
      xin_pll_data.y[lane] = rd_lanes_r4[lane].y;
    end
  end

  assign xin_pll_ctl = ctl_r4;
  assign xin_pll_tag = tag_r4;
  assign xin_xout_tail = tail_q;
  assign xin_pll_next_buf = next_buf;
  assign xin_pll_accept = accept;

  assign xin_mon_stat.sf_written = complete;
  assign xin_mon_stat.sf_dropped = sof_in && !accept;
  assign xin_mon_stat.sf_abandoned = release_buf;

endmodule
