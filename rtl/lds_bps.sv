module lds_bps
  import lds_pkg::*;
  import lds_bps_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  lane_ctl_t pll_bps_ctl,
    input  lanes_pq_t pll_bps_pq,
    input  sf_tag_t   pll_bps_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // only valid, first, the format and the test phase fields are used here
    input  lane_ctl_t pll_bps_next_ctl,
    input  cfg_t      pll_bps_next_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_ctl_t bps_slip_ctl,
    output lanes_pq_t bps_slip_pq,
    output sf_tag_t   bps_slip_tag,
    output angles_t   bps_slip_angle,
    output fits_t     bps_slip_fit,
    output lane_ctl_t bps_slip_next_ctl,
    output cfg_t      bps_slip_next_cfg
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
  logic [STAGE_SUM-1:STAGE_TEST][ROW_W-1:0] win_waddr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_re_q <= 1'b0;
      win_raddr_q <= '0;
      win_waddr_q <= '0;
    end else begin
      win_re_q <= |drop;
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

  // lane commands, formed a cycle ahead from the next state of the control
  logic advance;
  symbol_t [LATENCY:1] pipe_next;
  logic b16_next;
  logic narrow_next;
  fmt_e fmt_next;
  logic [HALF_W-1:0] delay_half_next;
  logic [HOLD_W-1:0] hold_ptr_next;
  update_t [1:0] update_next;
  logic [UPDATE_AHEAD+3:UPDATE_AHEAD+1] pick_next;
  logic pick_bank_next;
  logic pick_b16_next;
  lane_cmd_t lane_cmd_next;

  assign advance = pll_bps_ctl.valid || active_q;
  assign pipe_next = advance ? {pipe_q[LATENCY-1:1], symbol_in} : pipe_q;
  assign hold_ptr_next = advance ? hold_ptr_q + 1'b1 : hold_ptr_q;
  assign update_next = advance ? update_q[UPDATE_AHEAD-1] : update_q[UPDATE_AHEAD];
  assign pick_next = advance ? pick_q[UPDATE_AHEAD+2:UPDATE_AHEAD] :
      pick_q[UPDATE_AHEAD+3:UPDATE_AHEAD+1];
  assign pick_bank_next = advance ? pick_bank_q[UPDATE_AHEAD] : pick_bank_q[UPDATE_AHEAD+1];
  assign pick_b16_next = advance ? pick_b16_q[UPDATE_AHEAD] : pick_b16_q[UPDATE_AHEAD+1];

  assign delay_half_next = (|start) ? test_half : delay_half_q;

  always_comb begin
    if (pll_bps_next_ctl.first) begin
      b16_next = pll_bps_next_cfg.bps_b16;
      narrow_next = pll_bps_next_cfg.bps_narrow;
      fmt_next = pll_bps_next_cfg.fmt;
    end else if (pll_bps_ctl.valid && pll_bps_ctl.first) begin
      b16_next = symbol_in.b16;
      narrow_next = symbol_in.narrow;
      fmt_next = fmt_in;
    end else begin
      b16_next = config_q.b16;
      narrow_next = config_q.narrow;
      fmt_next = fmt_q;
    end
  end

  always_comb begin
    lane_cmd_next = '0;
    lane_cmd_next.load_en = pll_bps_next_ctl.valid;
    lane_cmd_next.load_shift = phase_shift(b16_next, narrow_next);
    lane_cmd_next.load_fmt = fmt_next;
    lane_cmd_next.load_narrow = narrow_next;
    lane_cmd_next.test_en = pipe_next[STAGE_TEST].ctl.valid;
    lane_cmd_next.err_en = pipe_next[STAGE_ERR].ctl.valid;
    lane_cmd_next.dist_en = pipe_next[STAGE_DIST].ctl.valid;
    lane_cmd_next.win_we = pipe_next[STAGE_SUM].ctl.valid;
    lane_cmd_next.win_waddr = pipe_q[STAGE_SUM-1].ctl.valid ? win_waddr_q[STAGE_SUM-2] :
        win_waddr_q[STAGE_SUM-1];
    lane_cmd_next.win_re = |drop;
    lane_cmd_next.win_raddr = !(|drop) ? win_raddr_q : drop[1] ? drop_row_q[1] : drop_row_q[0];
    lane_cmd_next.drop_en = win_re_q;
    for (int bank = 0; bank < 2; bank++) begin
      lane_cmd_next.bank_en[bank] = update_next[bank].en;
      lane_cmd_next.bank_clear[bank] = update_next[bank].clear;
      lane_cmd_next.bank_add[bank] = update_next[bank].add;
      lane_cmd_next.bank_drop[bank] = update_next[bank].drop;
    end
    lane_cmd_next.pick_en = pick_next[UPDATE_AHEAD+1];
    lane_cmd_next.pick_bank = pick_bank_next;
    lane_cmd_next.pick_b16 = pick_b16_next;
    lane_cmd_next.merge_en = pick_next[UPDATE_AHEAD+2];
    lane_cmd_next.win_en = pick_next[UPDATE_AHEAD+3];
    lane_cmd_next.delay_en = pipe_busy;
    lane_cmd_next.delay_tap = DELAY_TAP_W'(M_MAX / 2 - delay_half_next);
    lane_cmd_next.unwrap_en = pipe_next[STAGE_UNWRAP].ctl.valid;
    lane_cmd_next.unwrap_first = pipe_next[STAGE_UNWRAP].ctl.first;
    lane_cmd_next.unwrap_narrow = pipe_next[STAGE_UNWRAP].narrow;
    lane_cmd_next.unwrap_b16 = pipe_next[STAGE_UNWRAP].b16;
    lane_cmd_next.coef_en = pipe_next[STAGE_COEF].ctl.valid;
    lane_cmd_next.coef_shift = phase_shift(pipe_next[STAGE_COEF].b16, pipe_next[STAGE_COEF].narrow);
    lane_cmd_next.rotate_en = pipe_next[STAGE_ROTATE].ctl.valid;
    lane_cmd_next.turn_en = pipe_next[STAGE_TURN].ctl.valid;
    lane_cmd_next.hold_we = pipe_next[STAGE_TEST].ctl.valid;
    lane_cmd_next.hold_waddr = hold_ptr_next;
    lane_cmd_next.hold_re = pipe_next[STAGE_UNWRAP].ctl.valid;
    lane_cmd_next.hold_raddr = hold_ptr_next + HOLD_W'(HOLD_AHEAD);
  end

  // lane groups, each with its own copy of the command
  typedef struct packed {
    logic en;
    logic [1:0] shift;
    fmt_e fmt;
    logic narrow;
  } load_t;

  localparam int unsigned CONTROL_W = $bits(lane_cmd_t) - $bits(load_t);
  localparam lane_cmd_t CMD_RESET = '{
      load_fmt: FMT_QPSK,
      coef_shift: phase_shift(1'b0, 1'b0),
      hold_raddr: HOLD_W'(HOLD_AHEAD),
      default: '0
  };

  lane_cmd_t [CMD_GROUPS-1:0] lane_cmd;

  for (genvar group = 0; group < CMD_GROUPS; group++) begin : g_group
    load_t load_q;
    logic [CONTROL_W-1:0] control_q;

    // Each copy sits in its own blocks marked keep, because merged copies would drive every
    // lane from one flop. The load fields have no reset, so that a beat in the first cycle
    // after reset is loaded. The other fields reset to their value in the reset state.
    (* keep *)
    always_ff @(posedge clk) begin
      load_q.en <= lane_cmd_next.load_en;
      load_q.shift <= lane_cmd_next.load_shift;
      load_q.fmt <= lane_cmd_next.load_fmt;
      load_q.narrow <= lane_cmd_next.load_narrow;
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        control_q <= CMD_RESET[CONTROL_W-1:0];
      end else begin
        control_q <= lane_cmd_next[CONTROL_W-1:0];
      end
    end

    // the load fields lead lane_cmd_t
    assign lane_cmd[group] = {load_q, control_q};
  end

  // lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lds_bps_lane u_lane_x (
        .clk            (clk),
        .ctl_lane_cmd   (lane_cmd[lane/CMD_GROUP]),
        .pll_lane_pq    (pll_bps_pq.x[lane]),
        .lane_slip_pq   (bps_slip_pq.x[lane]),
        .lane_slip_angle(bps_slip_angle[0][lane]),
        .lane_slip_fit  (bps_slip_fit[0][lane])
    );

    lds_bps_lane u_lane_y (
        .clk            (clk),
        .ctl_lane_cmd   (lane_cmd[lane/CMD_GROUP]),
        .pll_lane_pq    (pll_bps_pq.y[lane]),
        .lane_slip_pq   (bps_slip_pq.y[lane]),
        .lane_slip_angle(bps_slip_angle[1][lane]),
        .lane_slip_fit  (bps_slip_fit[1][lane])
    );
  end

  // output control and tag
  assign bps_slip_ctl = pipe_q[LATENCY].ctl;

  always_ff @(posedge clk) begin
    if (pipe_q[LATENCY-1].ctl.valid && pipe_q[LATENCY-1].ctl.first) begin
      bps_slip_tag <= pll_bps_tag;
    end
  end

  // control and configuration of the next cycle, for the registered lane command of lds_slip
  assign bps_slip_next_ctl = pipe_next[LATENCY].ctl;
  assign bps_slip_next_cfg = (pipe_q[LATENCY-1].ctl.valid && pipe_q[LATENCY-1].ctl.first) ?
      pll_bps_tag.hdr.cfg : bps_slip_tag.hdr.cfg;

endmodule
