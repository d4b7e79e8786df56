module lds_xpose_out
  import lds_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // buffers toggle on their own, and sb_lfsr is not needed after the lanes
    input  lane_ctl_t  slip_xout_ctl,
    input  lanes_pq_t  slip_xout_pq,
    input  sf_tag_t    slip_xout_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  side_wr_t   slip_xout_side,
    input  end_wr_t    slip_xout_end,
    input  tail_t      xin_xout_tail,
    /* verilator lint_off UNUSEDSIGNAL */
    // valid is read by the bound checker
    input  sof_head_t  pll_xout_head,
    /* verilator lint_on UNUSEDSIGNAL */
    output out_t       xout_skew_out,
    output sf_hdr_t    xout_skew_hdr,
    output xout_stat_t xout_mon_stat
);

  localparam int unsigned FULL_SHIFT = $clog2(S_MAX / LANES);
  localparam int unsigned HALF_SHIFT = FULL_SHIFT - 1;
  localparam int unsigned ADDR_W = $clog2(S_MAX);
  localparam int unsigned BUFS = 2;
  localparam int unsigned CUT_W = SEG_W + 1;
  // With fewer segments the pilots of a shifted QPSK sub-block pass with one turn too often to overrule a head.
  localparam int unsigned CONFIRM_SEGMENTS = 8;
  // Unconfirmed misses that erase the whole superframe, because its pilots may carry a foreign seed.
  localparam int unsigned MISS_LIMIT = (LANES / 8 > 2) ? LANES / 8 : 2;
  localparam int unsigned MISS_W = $clog2(LANES + 1);
  localparam int unsigned TAIL_PTR_W = $clog2(TAIL_DEPTH);
  localparam int unsigned TAIL_COUNT_W = $clog2(TAIL_DEPTH + 1);
  localparam int unsigned HEAD_DELAY = 2;

  typedef struct packed {
    pq_t y;
    pq_t x;
  } word_t;

  localparam int unsigned WORD_W = $bits(word_t);

  typedef word_t [LANES-1:0] row_t;

  typedef struct packed {
    logic [POLS-1:0][SEG_MAX-1:0][1:0] turn;
    logic [POLS-1:0][SEG_MAX-1:0] erase;
    logic [POLS-1:0][CUT_W-1:0] cut;
  } side_row_t;

  typedef struct packed {
    sf_hdr_t hdr;
    logic [LANES-1:0] sb_miss;
    logic [SEG_W:0] segments;
  } held_tag_t;

  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic [BEAT_W-1:0] beat;
    logic buf_id;
    logic s_half;
  } beat_ctl_t;

  function automatic logic [BEAT_W-1:0] last_beat(input logic s_half);
    return s_half ? BEAT_W'(S_MAX / 2 - 1) : BEAT_W'(S_MAX - 1);
  endfunction

  function automatic logic [SEG_W:0] segment_count(input logic s_half, input p_sel_e p_sel);
    logic [SYM_W:0] length;
    length = s_half ? (SYM_W + 1)'(S_MAX / 2) : (SYM_W + 1)'(S_MAX);
    case (p_sel)
      PSEL_64:  return (SEG_W + 1)'(length >> 6);
      PSEL_128: return (SEG_W + 1)'(length >> 7);
      default:  return (SEG_W + 1)'(length >> 5);
    endcase
  endfunction

  function automatic logic signed [PQ_W-1:0] negate(input logic signed [PQ_W-1:0] value);
    if (value == {1'b1, {(PQ_W - 1) {1'b0}}}) begin
      return {1'b0, {(PQ_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  function automatic cplx_t pick(input pq_t pair, input logic [1:0] turn);
    cplx_t value;
    case (turn)
      2'd0: value = pair.p;
      2'd1: value = pair.q;
      2'd2: begin
        value.i = negate(pair.p.i);
        value.q = negate(pair.p.q);
      end
      default: begin
        value.i = negate(pair.q.i);
        value.q = negate(pair.q.q);
      end
    endcase
    return value;
  endfunction

  // lane write side
  logic lane_in;
  logic write_buf;
  logic write_buf_q;
  logic write_s_half;
  logic write_s_half_q;
  logic [LANE_W-1:0] write_amount;
  logic [LANES-1:0][ADDR_W-1:0] write_addr;
  row_t lane_row;
  row_t write_rotated;
  held_tag_t held_q[BUFS];
  logic [LANES-1:0][BUFS-1:0][$bits(side_row_t)-1:0] lane_side;
  logic [LANES-1:0][BUFS-1:0] lane_clean;
  logic [BUFS-1:0][LANES-1:0] clean;
  logic [BUFS-1:0][LANES-1:0] unconfirmed;
  logic [POLS-1:0][LANES-1:0] end_fail_q[BUFS];
  logic [POLS-1:0][LANES-1:0] end_drift_q[BUFS];
  logic [LANES-1:0] foreign_q[BUFS];
  logic [BUFS-1:0][LANES-1:0] shifted_next;
  logic [POLS-1:0][END_W-1:0] end_phase_q[BUFS];

  // tail status fifo, written with the head phase of the sof that made the status
  tail_t tail_delay_q[HEAD_DELAY];
  logic tail_push;
  logic [POLS-1:0][END_W-1:0] tail_phase_q[TAIL_DEPTH];
  logic [POLS-1:0] tail_end;
  logic [POLS-1:0] tail_end_held_q;
  logic [TAIL_DEPTH-1:0] tail_miss_q;
  logic [TAIL_PTR_W-1:0] tail_wr_q;
  logic [TAIL_PTR_W-1:0] tail_rd_q;
  logic [TAIL_COUNT_W-1:0] tail_count_q;
  logic tail_pop;
  logic tail_held_q;
  logic tail_miss;
  logic [POLS-1:0] end_count_q;
  logic [POLS-1:0] head_end_q;
  logic [POLS-1:0] last_fail;
  logic last_shifted;

  // unconfirmed misses of a superframe, counted after its last side write
  logic count_start_q;
  logic count_buf_q;
  logic count_done;
  logic [MISS_W-1:0] count_sum;
  logic count_erase;
  logic [BUFS-1:0] sf_erase_q;
  logic sf_erase_o4;
  logic sf_erase_held_q;
  logic sf_erase_out;

  // readout sequencer
  logic ro_start;
  logic ro_act_q;
  logic ro_buf_q;
  logic ro_s_half_q;
  logic [BEAT_W-1:0] ro_beat_q;
  logic ro_last;

  // banks
  logic [LANES-1:0][ADDR_W-1:0] ro_addr;
  row_t [BUFS-1:0] port_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic [BUFS-1:0] bank_we;
  logic [BUFS-1:0] bank_re;
  /* verilator lint_on UNUSEDSIGNAL */

  // readout pipeline
  beat_ctl_t ctl_o1;
  beat_ctl_t ctl_o2;
  beat_ctl_t ctl_o3;
  /* verilator lint_off UNUSEDSIGNAL */
  // s_half is spent by the rotation stage
  beat_ctl_t ctl_o4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANE_W-1:0] sub_block_o1;
  logic tail_start_o1;
  side_row_t side_row_o2;
  logic [POLS-1:0][SEG_MAX-1:0] seg_erase_o2;
  logic [POLS-1:0][SEG_MAX-1:0] guard_o2;
  logic [POLS-1:0][SEG_MAX-1:0] lead_edge_o2;
  logic [POLS-1:0][SEG_MAX-1:0] trail_edge_o2;
  logic [SYM_W-1:0] period_last_o2;
  logic [LANES-1:0] head_erase_o1;
  logic sb_erase_o2;
  logic next_unclean_o2;
  logic [POLS-1:0][SEG_MAX-1:0] turned_o2;
  logic [POLS-1:0] end_erase_o2;
  logic [POLS-1:0] drift_erase_o2;
  logic [POLS-1:0] prev_end_o2;
  logic [SEG_W-1:0] last_seg_o2;
  p_sel_e p_sel_o2;
  logic [SEG_W:0] segments_o2;
  row_t rd_row_o3;
  logic [POLS-1:0][LANES-1:0][1:0] turn_o3;
  logic [POLS-1:0][LANES-1:0] erase_o3;
  logic [LANES-1:0] pilot_o3;
  row_t rd_slots;
  row_t slots_o4;
  logic [POLS-1:0][LANES-1:0][1:0] turn_o4;
  logic [POLS-1:0][LANES-1:0] erase_o4;
  logic [LANES-1:0] pilot_o4;
  logic out_valid_q;
  logic out_sof_q;
  logic out_eof_q;
  logic [BEAT_W-1:0] out_beat_q;
  logic [LANES-1:0] out_pilot_q;
  logic [POLS-1:0][LANES-1:0] out_erase_q;
  beat_cplx_t out_data_q;
  sf_hdr_t hdr_q;

  // buffer of the superframe in the lanes
  assign lane_in = slip_xout_ctl.valid;
  assign write_buf = (lane_in && slip_xout_ctl.first) ? !write_buf_q : write_buf_q;
  assign write_s_half = (lane_in && slip_xout_ctl.first) ? slip_xout_tag.hdr.cfg.s_half : write_s_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buf_q <= 1'b1;
      write_s_half_q <= 1'b0;
    end else if (lane_in && slip_xout_ctl.first) begin
      write_buf_q <= write_buf;
      write_s_half_q <= write_s_half;
    end
  end

  for (genvar buf_index = 0; buf_index < BUFS; buf_index++) begin : g_tables
    logic tag_en;
    logic end_en;
    logic foreign_en;

    assign tag_en = lane_in && slip_xout_ctl.first && (write_buf == 1'(buf_index));
    assign end_en = slip_xout_end.valid && (write_buf == 1'(buf_index));
    assign foreign_en = slip_xout_side.valid && slip_xout_side.last && (write_buf == 1'(buf_index));

    always_ff @(posedge clk) begin
      if (tag_en) begin
        held_q[buf_index].hdr <= slip_xout_tag.hdr;
        held_q[buf_index].sb_miss <= slip_xout_tag.sb_miss;
        held_q[buf_index].segments <= segment_count(
            slip_xout_tag.hdr.cfg.s_half, slip_xout_tag.hdr.cfg.p_sel
        );
      end
      if (end_en) begin
        end_fail_q[buf_index]  <= slip_xout_end.fail;
        end_drift_q[buf_index] <= slip_xout_end.drift;
        end_phase_q[buf_index] <= slip_xout_end.phase;
      end
      if (foreign_en) begin
        foreign_q[buf_index] <= slip_xout_side.foreign[0] | slip_xout_side.foreign[1];
      end
    end

    // Lane k is erased whole when lane k + 1 or k + 2 shows foreign pilots, because a symbol shift in lane k moves
    // every later sub-block.
    for (genvar lane = 0; lane + 1 < LANES; lane++) begin : g_shifted
      if (lane + 2 < LANES) begin : g_inner
        assign shifted_next[buf_index][lane] = foreign_q[buf_index][lane+1] || foreign_q[buf_index][lane+2];
      end else begin : g_before_last
        assign shifted_next[buf_index][lane] = foreign_q[buf_index][lane+1];
      end
    end
    assign shifted_next[buf_index][LANES-1] = 1'b0;
  end

  // side table, one slice per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_side
    logic [POLS-1:0][1:0] lane_turn;
    logic [POLS-1:0] lane_erase;
    logic [POLS-1:0][CUT_W-1:0] lane_cut;

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign lane_turn[pol]  = slip_xout_side.turn[pol][lane];
      assign lane_erase[pol] = slip_xout_side.erase[pol][lane];
      assign lane_cut[pol]   = slip_xout_side.cut[pol][lane];
    end

    lds_xpose_side u_side (
        .clk        (clk),
        .write_valid(slip_xout_side.valid),
        .write_buf  (write_buf),
        .write_last (slip_xout_side.last),
        .write_seg  (slip_xout_side.seg),
        .write_turn (lane_turn),
        .write_erase(lane_erase),
        .write_cut  (lane_cut),
        .segments   ({held_q[1].segments, held_q[0].segments}),
        .row        (lane_side[lane]),
        .clean      (lane_clean[lane])
    );

    for (genvar buf_index = 0; buf_index < BUFS; buf_index++) begin : g_buf
      assign clean[buf_index][lane] = lane_clean[lane][buf_index];
    end
  end

  // lane k to bank (j + k) mod LANES
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_row[lane].x = slip_xout_pq.x[lane];
      lane_row[lane].y = slip_xout_pq.y[lane];
    end
  end

  assign write_amount = LANE_W'(0) - LANE_W'(slip_xout_ctl.j);

  lds_barrel #(
      .COUNT(LANES),
      .WIDTH(WORD_W)
  ) u_write_barrel (
      .in_data  (lane_row),
      .in_amount(write_amount),
      .out_data (write_rotated)
  );

  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      logic [LANE_W-1:0] lane;
      lane = LANE_W'(bank) - LANE_W'(slip_xout_ctl.j);
      if (write_s_half) begin
        write_addr[bank] = (ADDR_W'(lane) << HALF_SHIFT) | ADDR_W'(slip_xout_ctl.j >> LANE_W);
      end else begin
        write_addr[bank] = (ADDR_W'(lane) << FULL_SHIFT) | ADDR_W'(slip_xout_ctl.j >> LANE_W);
      end
    end
  end

  // readout sequencer, started by the last lane beat
  assign ro_start = lane_in && slip_xout_ctl.last;
  assign ro_last  = ro_act_q && (ro_beat_q == last_beat(ro_s_half_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_act_q <= 1'b0;
      ro_buf_q <= 1'b0;
      ro_s_half_q <= 1'b0;
      ro_beat_q <= '0;
    end else begin
      if (ro_start) begin
        ro_act_q <= 1'b1;
        ro_buf_q <= write_buf;
        ro_s_half_q <= write_s_half;
        ro_beat_q <= '0;
      end else if (ro_last) begin
        ro_act_q <= 1'b0;
      end else if (ro_act_q) begin
        ro_beat_q <= ro_beat_q + 1'b1;
      end
    end
  end

  // every bank reads the same row
  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      ro_addr[bank] = ADDR_W'(ro_beat_q);
    end
  end

  lds_xpose_banks #(
      .WIDTH(WORD_W)
  ) u_banks (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(lane_in),
      .write_buf  (write_buf),
      .write_addr (write_addr),
      .write_data (write_rotated),
      .read_valid (ro_act_q),
      .read_buf   (ro_buf_q),
      .read_addr  (ro_addr),
      .read_data  (port_rdata),
      .port_we    (bank_we),
      .port_re    (bank_re)
  );

  // readout control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_o1 <= '0;
      ctl_o2 <= '0;
      ctl_o3 <= '0;
      ctl_o4 <= '0;
    end else begin
      ctl_o1.valid <= ro_act_q;
      ctl_o1.sof <= ro_act_q && (ro_beat_q == '0);
      ctl_o1.eof <= ro_last;
      ctl_o1.beat <= ro_beat_q;
      ctl_o1.buf_id <= ro_buf_q;
      ctl_o1.s_half <= ro_s_half_q;
      ctl_o2 <= ctl_o1;
      ctl_o3 <= ctl_o2;
      ctl_o4 <= ctl_o3;
    end
  end

  always_ff @(posedge clk) begin
    if (ro_act_q) begin
      sub_block_o1 <= ro_s_half_q ? LANE_W'(ro_beat_q >> HALF_SHIFT) : LANE_W'(ro_beat_q >> FULL_SHIFT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_start_o1 <= 1'b0;
    end else begin
      tail_start_o1 <= ro_act_q && (ro_s_half_q ?
          (ro_beat_q == BEAT_W'((LANES - 1) << HALF_SHIFT)) : (ro_beat_q == BEAT_W'((LANES - 1) << FULL_SHIFT)));
    end
  end

  // The pulse waits until lds_pll shows the head phase of the sof beat that made it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned n = 0; n < HEAD_DELAY; n++) begin
        tail_delay_q[n] <= '0;
      end
    end else begin
      tail_delay_q[0] <= xin_xout_tail;
      for (int unsigned n = 1; n < HEAD_DELAY; n++) begin
        tail_delay_q[n] <= tail_delay_q[n-1];
      end
    end
  end

  assign tail_push = tail_delay_q[HEAD_DELAY-1].valid;

  // tail status, one entry per written superframe, popped with the row of its last sub-block
  assign tail_pop  = ctl_o1.valid && tail_start_o1;
  assign tail_miss = tail_pop ? tail_miss_q[tail_rd_q] : tail_held_q;

  // end check of the last lane against the first head of the next superframe
  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      tail_end[pol] = tail_pop ? end_check_fails(
        end_phase_q[ctl_o1.buf_id][pol] + tail_phase_q[tail_rd_q][pol],
        held_q[ctl_o1.buf_id].hdr.cfg.fmt == FMT_QAM64
      ) : tail_end_held_q[pol];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_miss_q <= '0;
      tail_wr_q <= '0;
      tail_rd_q <= '0;
      tail_count_q <= '0;
      tail_held_q <= 1'b0;
      tail_end_held_q <= '0;
    end else begin
      if (tail_push) begin
        tail_miss_q[tail_wr_q] <= tail_delay_q[HEAD_DELAY-1].miss;
        tail_wr_q <= tail_wr_q + 1'b1;
      end
      if (tail_pop) begin
        tail_rd_q <= tail_rd_q + 1'b1;
        tail_held_q <= tail_miss_q[tail_rd_q];
        tail_end_held_q <= tail_end;
      end
      if (tail_push != tail_pop) begin
        tail_count_q <= tail_push ? tail_count_q + 1'b1 : tail_count_q - 1'b1;
      end
    end
  end

  // failed end checks of the last lane, none after a tail miss
  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      last_fail[pol] = tail_end[pol] || end_fail_q[ctl_o1.buf_id][pol][LANES-1];
    end
  end

  assign last_shifted = foreign_q[ctl_o1.buf_id][LANES-1] || (|tail_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_count_q <= '0;
    end else begin
      end_count_q <= (tail_pop && !tail_miss) ? last_fail : '0;
    end
  end

  assign xout_mon_stat.end_fail = end_count_q;

  // The failed end checks of the last lane are held for head pilots 0 to 2 of the next superframe read out, because a
  // step inside that head leaves them in the old phase, where they would reach the noise estimate unerased.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_end_q <= '0;
    end else if (tail_pop) begin
      head_end_q <= tail_miss ? '0 : last_fail;
    end
  end

  // head phase beside each tail status
  always_ff @(posedge clk) begin
    if (tail_push) begin
      tail_phase_q[tail_wr_q] <= pll_xout_head.phase;
    end
  end

  // a missed head is forgiven where the pilots of its lane confirm the sub-block
  always_comb begin
    for (int unsigned buf_index = 0; buf_index < BUFS; buf_index++) begin
      unconfirmed[buf_index] = held_q[buf_index].sb_miss;
      if (int'(held_q[buf_index].segments) >= int'(CONFIRM_SEGMENTS)) begin
        unconfirmed[buf_index] &= ~clean[buf_index];
      end
    end
  end

  assign head_erase_o1 = unconfirmed[ctl_o1.buf_id];

  // The count starts one cycle after the last side write, when the clean bits are final. That write may come
  // with ctl.last, so the result is applied at the output stage and taken from the tree in its last cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_start_q <= 1'b0;
      count_buf_q   <= 1'b0;
    end else begin
      count_start_q <= slip_xout_side.valid && slip_xout_side.last;
      if (slip_xout_side.valid && slip_xout_side.last) begin
        count_buf_q <= write_buf;
      end
    end
  end

  lds_sum_tree #(
      .N    (LANES),
      .IN_W (1),
      .OUT_W(MISS_W)
  ) u_miss_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (count_start_q),
      .in_value (unconfirmed[count_buf_q]),
      .out_valid(count_done),
      .out_sum  (count_sum)
  );

  assign count_erase = count_sum >= MISS_W'(MISS_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_erase_q <= '0;
    end else if (count_done) begin
      sf_erase_q[count_buf_q] <= count_erase;
    end
  end

  assign sf_erase_o4 = (count_done && count_buf_q == ctl_o4.buf_id) ?
      count_erase : sf_erase_q[ctl_o4.buf_id];

  // Held from the first beat, because the lanes can count the next superframe of the buffer before the last
  // beats of this one have left the pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_erase_held_q <= 1'b0;
    end else if (ctl_o4.valid && ctl_o4.sof) begin
      sf_erase_held_q <= sf_erase_o4;
    end
  end

  assign sf_erase_out = ctl_o4.sof ? sf_erase_o4 : sf_erase_held_q;

  // side table row and sub-block erasure
  always_ff @(posedge clk) begin
    if (ctl_o1.valid) begin
      side_row_o2 <= side_row_t'(lane_side[sub_block_o1][ctl_o1.buf_id]);
      // a change of turn is erased on from its new turn unless the next lane is clean, always in the last lane
      if (sub_block_o1 == LANE_W'(LANES - 1)) begin
        sb_erase_o2 <= head_erase_o1[sub_block_o1] || tail_miss || last_shifted;
        next_unclean_o2 <= 1'b1;
      end else begin
        sb_erase_o2 <= head_erase_o1[sub_block_o1] || head_erase_o1[sub_block_o1+1'b1] ||
            shifted_next[ctl_o1.buf_id][sub_block_o1];
        next_unclean_o2 <= !clean[ctl_o1.buf_id][sub_block_o1+1'b1];
      end
      p_sel_o2 <= held_q[ctl_o1.buf_id].hdr.cfg.p_sel;
      segments_o2 <= held_q[ctl_o1.buf_id].segments;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        if (sub_block_o1 == LANE_W'(LANES - 1)) begin
          end_erase_o2[pol] <= last_fail[pol];
        end else begin
          end_erase_o2[pol] <= end_fail_q[ctl_o1.buf_id][pol][sub_block_o1];
        end
        if (sub_block_o1 == '0) begin
          prev_end_o2[pol] <= head_end_q[pol];
        end else begin
          prev_end_o2[pol] <= end_fail_q[ctl_o1.buf_id][pol][sub_block_o1-1'b1];
        end
        drift_erase_o2[pol] <= end_drift_q[ctl_o1.buf_id][pol][sub_block_o1];
      end
    end
  end

  // segments from the cut on
  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned seg = 0; seg < SEG_MAX; seg++) begin
        seg_erase_o2[pol][seg] = side_row_o2.erase[pol][seg] || (CUT_W'(seg) >= side_row_o2.cut[pol]);
      end
    end
  end

  // turn changes, their guard segments and the edge slots the skew fir reaches
  always_comb begin
    logic [POLS-1:0][SEG_MAX:0] change;
    case (p_sel_o2)
      PSEL_64:  period_last_o2 = SYM_W'(63);
      PSEL_128: period_last_o2 = SYM_W'(127);
      default:  period_last_o2 = SYM_W'(31);
    endcase
    last_seg_o2 = SEG_W'(segments_o2 - 1'b1);
    change = '0;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned seg = 0; seg + 1 < SEG_MAX; seg++) begin
        change[pol][seg] = (side_row_o2.turn[pol][seg] != side_row_o2.turn[pol][seg+1]) &&
            ((SEG_W + 1)'(seg + 1) < segments_o2);
      end
      guard_o2[pol] = SEG_MAX'(change[pol] >> 1);
      lead_edge_o2[pol] = SEG_MAX'({change[pol], 1'b0}) |
          (SEG_MAX'({change[pol], 2'b0}) & SEG_MAX'({seg_erase_o2[pol], 1'b0}));
      trail_edge_o2[pol] = SEG_MAX'(change[pol] >> 2);
      turned_o2[pol] = '0;
      for (int unsigned seg = 1; seg < SEG_MAX; seg++) begin
        turned_o2[pol][seg] = turned_o2[pol][seg-1] || change[pol][seg-1];
      end
      turned_o2[pol] &= {SEG_MAX{next_unclean_o2}};
    end
  end

  // symbol index, segment and pilot of every slot
  always_ff @(posedge clk) begin
    if (ctl_o2.valid) begin
      rd_row_o3 <= port_rdata[ctl_o2.buf_id];
      for (int unsigned slot = 0; slot < LANES; slot++) begin
        logic [SYM_W-1:0] symbol;
        logic [SYM_W-1:0] in_segment;
        logic [SEG_W-1:0] segment;
        logic lead;
        logic trail;
        if (ctl_o2.s_half) begin
          symbol = (SYM_W'(ctl_o2.beat & BEAT_W'(S_MAX / 2 / LANES - 1)) << LANE_W) | SYM_W'(slot);
        end else begin
          symbol = (SYM_W'(ctl_o2.beat & BEAT_W'(S_MAX / LANES - 1)) << LANE_W) | SYM_W'(slot);
        end
        case (p_sel_o2)
          PSEL_64: begin
            segment = SEG_W'(symbol >> 6);
            in_segment = symbol & SYM_W'(63);
          end
          PSEL_128: begin
            segment = SEG_W'(symbol >> 7);
            in_segment = symbol & SYM_W'(127);
          end
          default: begin
            segment = SEG_W'(symbol >> 5);
            in_segment = symbol & SYM_W'(31);
          end
        endcase
        lead  = in_segment < SYM_W'(3);
        trail = (in_segment | SYM_W'(1)) == period_last_o2;
        pilot_o3[slot] <= (symbol < SYM_W'(HEAD_PILOTS)) || (in_segment == '0);
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          turn_o3[pol][slot] <= side_row_o2.turn[pol][segment];
          erase_o3[pol][slot] <= sb_erase_o2 || seg_erase_o2[pol][segment] || guard_o2[pol][segment] ||
              turned_o2[pol][segment] ||
              (lead && lead_edge_o2[pol][segment]) || (trail && trail_edge_o2[pol][segment]) ||
              (end_erase_o2[pol] && (segment == last_seg_o2 || segment + 1'b1 == last_seg_o2 ||
              (trail && segment + SEG_W'(2) == last_seg_o2))) ||
              (prev_end_o2[pol] && symbol < SYM_W'(3)) ||
              (drift_erase_o2[pol] && segment == last_seg_o2);
        end
      end
    end
  end

  // slot i takes bank (i + k) mod LANES
  lds_barrel #(
      .COUNT(LANES),
      .WIDTH(WORD_W)
  ) u_read_barrel (
      .in_data  (rd_row_o3),
      .in_amount(LANE_W'(ctl_o3.beat >> (ctl_o3.s_half ? HALF_SHIFT : FULL_SHIFT))),
      .out_data (rd_slots)
  );

  always_ff @(posedge clk) begin
    if (ctl_o3.valid) begin
      slots_o4 <= rd_slots;
      turn_o4  <= turn_o3;
      erase_o4 <= erase_o3;
      pilot_o4 <= pilot_o3;
    end
  end

  // turn and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_sof_q   <= 1'b0;
      out_eof_q   <= 1'b0;
    end else begin
      out_valid_q <= ctl_o4.valid;
      out_sof_q   <= ctl_o4.sof;
      out_eof_q   <= ctl_o4.eof;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_o4.valid) begin
      out_beat_q  <= ctl_o4.beat;
      out_pilot_q <= pilot_o4;
      out_erase_q <= sf_erase_out ? '1 : erase_o4;
      for (int unsigned slot = 0; slot < LANES; slot++) begin
        out_data_q.x[slot] <= pick(slots_o4[slot].x, turn_o4[0][slot]);
        out_data_q.y[slot] <= pick(slots_o4[slot].y, turn_o4[1][slot]);
      end
    end
    if (ctl_o4.valid && ctl_o4.sof) begin
      hdr_q <= held_q[ctl_o4.buf_id].hdr;
    end
  end

  assign xout_skew_out.valid = out_valid_q;
  assign xout_skew_out.sof = out_sof_q;
  assign xout_skew_out.eof = out_eof_q;
  assign xout_skew_out.beat = out_beat_q;
  assign xout_skew_out.pilot = out_pilot_q;
  assign xout_skew_out.erase = out_erase_q;
  assign xout_skew_out.data = out_data_q;
  assign xout_skew_hdr = hdr_q;

endmodule
