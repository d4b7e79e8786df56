module lds_bps
  import lds_pkg::*;
  import lds_bps_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  lane_ctl_t pll_bps_ctl,
    input  lanes_pq_t pll_bps_pq,
    input  sf_tag_t   pll_bps_tag,
    output lane_ctl_t bps_slip_ctl,
    output lanes_pq_t bps_slip_pq,
    output sf_tag_t   bps_slip_tag,
    output angles_t   bps_slip_angle
);

  localparam int unsigned INDEX_CNT_W = SYM_W + 1;
  localparam int unsigned UPDATE_AHEAD = STAGE_SUM - STAGE_TEST;

  typedef struct packed {
    lane_ctl_t ctl;
    logic b16;
    logic narrow;
    logic [HALF_W-1:0] half;
  } symbol_t;

  typedef struct packed {
    logic en;
    logic clear;
    logic add;
    logic drop;
  } update_t;

  function automatic logic [ROW_W-1:0] next_row(input logic [ROW_W-1:0] row);
    return (row == ROW_W'(M_MAX - 1)) ? '0 : row + 1'b1;
  endfunction

  // superframe configuration
  symbol_t symbol_in;
  symbol_t config_q;
  fmt_e fmt_in;
  fmt_e fmt_q;

  assign fmt_in = pll_bps_ctl.first ? pll_bps_tag.hdr.cfg.fmt : fmt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q <= '0;
      fmt_q <= FMT_QPSK;
    end else if (pll_bps_ctl.valid && pll_bps_ctl.first) begin
      config_q <= symbol_in;
      fmt_q <= fmt_in;
    end
  end

  always_comb begin
    symbol_in = config_q;
    symbol_in.ctl = pll_bps_ctl;
    if (pll_bps_ctl.first) begin
      symbol_in.b16 = pll_bps_tag.hdr.cfg.bps_b16;
      symbol_in.narrow = pll_bps_tag.hdr.cfg.bps_narrow;
      symbol_in.half = HALF_W'(pll_bps_tag.hdr.cfg.bps_m >> 1);
    end
  end

  // control pipeline, one stage per cycle of lane latency
  symbol_t [LATENCY:1] pipe_q;
  logic active_q;
  logic pipe_busy;

  always_comb begin
    pipe_busy = pll_bps_ctl.valid;
    for (int stage = 1; stage <= LATENCY; stage++) begin
      pipe_busy = pipe_busy || pipe_q[stage].ctl.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= pipe_busy;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_q <= '0;
    end else if (pll_bps_ctl.valid || active_q) begin
      pipe_q <= {pipe_q[LATENCY-1:1], symbol_in};
    end
  end

  // window banks, driven from the test stage for the update three cycles later
  logic test_valid;
  logic test_first;
  logic test_last;
  logic test_b16;
  logic [HALF_W-1:0] test_half;
  logic next_bank_q;
  logic [ROW_W-1:0] write_row_q;
  logic [1:0] busy_q;
  logic [1:0] fill_q;
  logic [1:0][INDEX_CNT_W-1:0] index_q;
  logic [1:0][INDEX_CNT_W-1:0] stop_q;
  logic [1:0][HALF_W-1:0] half_q;
  logic [1:0] b16_q;
  logic [1:0][ROW_W-1:0] drop_row_q;
  logic [HALF_W-1:0] delay_half_q;

  logic [1:0] start;
  logic [1:0] act;
  logic [1:0] add;
  logic [1:0] drop;
  logic [1:0] produce;
  logic [1:0] done;
  logic [1:0][INDEX_CNT_W-1:0] index;
  logic [1:0][HALF_W-1:0] half;
  logic [1:0] b16;

  assign test_valid = pipe_q[STAGE_TEST].ctl.valid;
  assign test_first = pipe_q[STAGE_TEST].ctl.first;
  assign test_last  = pipe_q[STAGE_TEST].ctl.last;
  assign test_b16   = pipe_q[STAGE_TEST].b16;
  assign test_half  = pipe_q[STAGE_TEST].half;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      start[bank] = test_valid && test_first && (next_bank_q == 1'(bank));
      act[bank] = start[bank] || busy_q[bank];
      index[bank] = start[bank] ? '0 : index_q[bank];
      half[bank] = start[bank] ? test_half : half_q[bank];
      b16[bank] = start[bank] ? test_b16 : b16_q[bank];
      add[bank] = test_valid && (start[bank] || fill_q[bank]);
      drop[bank] = act[bank] && (index[bank] >= INDEX_CNT_W'({half[bank], 1'b0}));
      produce[bank] = act[bank] && (index[bank] >= INDEX_CNT_W'(half[bank] - 1'b1));
      done[bank] = busy_q[bank] && !fill_q[bank] && (index[bank] == stop_q[bank]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_bank_q <= 1'b0;
      write_row_q <= '0;
      busy_q <= '0;
      fill_q <= '0;
      index_q <= '0;
      stop_q <= '0;
      half_q <= '0;
      b16_q <= '0;
      drop_row_q <= '0;
      delay_half_q <= HALF_W'(M_MAX / 2);
    end else begin
      if (test_valid) begin
        write_row_q <= next_row(write_row_q);
      end
      if (|start) begin
        next_bank_q  <= !next_bank_q;
        delay_half_q <= test_half;
      end
      for (int bank = 0; bank < 2; bank++) begin
        if (act[bank]) begin
          busy_q[bank]  <= !done[bank];
          index_q[bank] <= index[bank] + 1'b1;
          half_q[bank]  <= half[bank];
          b16_q[bank]   <= b16[bank];
          fill_q[bank]  <= add[bank] && !test_last;
          if (add[bank] && test_last) begin
            stop_q[bank] <= index[bank] + INDEX_CNT_W'(half[bank]) - 1'b1;
          end
          if (start[bank]) begin
            drop_row_q[bank] <= write_row_q;
          end else if (drop[bank]) begin
            drop_row_q[bank] <= next_row(drop_row_q[bank]);
          end
        end
      end
    end
  end

  // window ram addresses
  logic win_re_q;
  logic [ROW_W-1:0] win_raddr_q;
  logic drop_en_q;
  logic [STAGE_SUM-1:STAGE_TEST][ROW_W-1:0] win_waddr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_re_q <= 1'b0;
      win_raddr_q <= '0;
      drop_en_q <= 1'b0;
      win_waddr_q <= '0;
    end else begin
      win_re_q  <= |drop;
      drop_en_q <= win_re_q;
      if (|drop) begin
        win_raddr_q <= drop[1] ? drop_row_q[1] : drop_row_q[0];
      end
      if (test_valid) begin
        win_waddr_q[STAGE_TEST] <= write_row_q;
      end
      for (int stage = STAGE_TEST + 1; stage < STAGE_SUM; stage++) begin
        if (pipe_q[stage].ctl.valid) begin
          win_waddr_q[stage] <= win_waddr_q[stage-1];
        end
      end
    end
  end

  // bank updates and argmin selection
  update_t [UPDATE_AHEAD:1][1:0] update_q;
  logic [UPDATE_AHEAD+3:1] pick_q;
  logic [UPDATE_AHEAD+1:1] pick_bank_q;
  logic [UPDATE_AHEAD+1:1] pick_b16_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= '0;
      pick_q <= '0;
      pick_bank_q <= '0;
      pick_b16_q <= '0;
    end else if (pll_bps_ctl.valid || active_q) begin
      for (int bank = 0; bank < 2; bank++) begin
        update_q[1][bank] <= '{
            en: act[bank],
            clear: start[bank],
            add: add[bank],
            drop: drop[bank]
        };
      end
      for (int stage = 2; stage <= UPDATE_AHEAD; stage++) begin
        update_q[stage] <= update_q[stage-1];
      end
      pick_q <= {pick_q[UPDATE_AHEAD+2:1], |produce};
      pick_bank_q <= {pick_bank_q[UPDATE_AHEAD:1], produce[1]};
      pick_b16_q <= {pick_b16_q[UPDATE_AHEAD:1], produce[1] ? b16[1] : b16[0]};
    end
  end

  // p' and q' hold ram pointer
  logic [HOLD_W-1:0] hold_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_ptr_q <= '0;
    end else if (pll_bps_ctl.valid || active_q) begin
      hold_ptr_q <= hold_ptr_q + 1'b1;
    end
  end

  // lane commands
  lane_cmd_t lane_cmd;

  always_comb begin
    lane_cmd = '0;
    lane_cmd.load_en = pll_bps_ctl.valid;
    lane_cmd.load_shift = phase_shift(symbol_in.b16, symbol_in.narrow);
    lane_cmd.load_fmt = fmt_in;
    lane_cmd.load_narrow = symbol_in.narrow;
    lane_cmd.test_en = pipe_q[STAGE_TEST].ctl.valid;
    lane_cmd.err_en = pipe_q[STAGE_ERR].ctl.valid;
    lane_cmd.dist_en = pipe_q[STAGE_DIST].ctl.valid;
    lane_cmd.win_we = pipe_q[STAGE_SUM].ctl.valid;
    lane_cmd.win_waddr = win_waddr_q[STAGE_SUM-1];
    lane_cmd.win_re = win_re_q;
    lane_cmd.win_raddr = win_raddr_q;
    lane_cmd.drop_en = drop_en_q;
    for (int bank = 0; bank < 2; bank++) begin
      lane_cmd.bank_en[bank] = update_q[UPDATE_AHEAD][bank].en;
      lane_cmd.bank_clear[bank] = update_q[UPDATE_AHEAD][bank].clear;
      lane_cmd.bank_add[bank] = update_q[UPDATE_AHEAD][bank].add;
      lane_cmd.bank_drop[bank] = update_q[UPDATE_AHEAD][bank].drop;
    end
    lane_cmd.pick_en = pick_q[UPDATE_AHEAD+1];
    lane_cmd.pick_bank = pick_bank_q[UPDATE_AHEAD+1];
    lane_cmd.pick_b16 = pick_b16_q[UPDATE_AHEAD+1];
    lane_cmd.merge_en = pick_q[UPDATE_AHEAD+2];
    lane_cmd.win_en = pick_q[UPDATE_AHEAD+3];
    lane_cmd.delay_en = active_q;
    lane_cmd.delay_tap = DELAY_TAP_W'(M_MAX / 2 - delay_half_q);
    lane_cmd.unwrap_en = pipe_q[STAGE_UNWRAP].ctl.valid;
    lane_cmd.unwrap_first = pipe_q[STAGE_UNWRAP].ctl.first;
    lane_cmd.unwrap_narrow = pipe_q[STAGE_UNWRAP].narrow;
    lane_cmd.unwrap_b16 = pipe_q[STAGE_UNWRAP].b16;
    lane_cmd.coef_en = pipe_q[STAGE_COEF].ctl.valid;
    lane_cmd.coef_shift = phase_shift(pipe_q[STAGE_COEF].b16, pipe_q[STAGE_COEF].narrow);
    lane_cmd.rotate_en = pipe_q[STAGE_ROTATE].ctl.valid;
    lane_cmd.turn_en = pipe_q[STAGE_TURN].ctl.valid;
    lane_cmd.hold_we = pipe_q[STAGE_TEST].ctl.valid;
    lane_cmd.hold_waddr = hold_ptr_q;
    lane_cmd.hold_re = pipe_q[STAGE_UNWRAP].ctl.valid;
    lane_cmd.hold_raddr = hold_ptr_q + HOLD_W'(HOLD_AHEAD);
  end

  // lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lds_bps_lane u_lane_x (
        .clk            (clk),
        .ctl_lane_cmd   (lane_cmd),
        .pll_lane_pq    (pll_bps_pq.x[lane]),
        .lane_slip_pq   (bps_slip_pq.x[lane]),
        .lane_slip_angle(bps_slip_angle[0][lane])
    );

    lds_bps_lane u_lane_y (
        .clk            (clk),
        .ctl_lane_cmd   (lane_cmd),
        .pll_lane_pq    (pll_bps_pq.y[lane]),
        .lane_slip_pq   (bps_slip_pq.y[lane]),
        .lane_slip_angle(bps_slip_angle[1][lane])
    );
  end

  // output control and tag
  assign bps_slip_ctl = pipe_q[LATENCY].ctl;

  always_ff @(posedge clk) begin
    if (pipe_q[LATENCY-1].ctl.valid && pipe_q[LATENCY-1].ctl.first) begin
      bps_slip_tag <= pll_bps_tag;
    end
  end

endmodule
