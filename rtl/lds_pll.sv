module lds_pll
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  head_tap_t                foe_pll_tap,
    input  logic signed [FREQ_W-1:0] foe_pll_correction,
    input  logic signed [FREQ_W-1:0] foe_pll_window,
    input  logic                     xin_pll_next_buf,
    input  logic                     xin_pll_accept,
    input  lane_ctl_t                xin_pll_ctl,
    input  beat_t                    xin_pll_data,
    input  sf_tag_t                  xin_pll_tag,
    output lane_ctl_t                pll_bps_ctl,
    output lanes_pq_t                pll_bps_pq,
    output sf_tag_t                  pll_bps_tag,
    output lane_ctl_t                pll_bps_next_ctl,
    output cfg_t                     pll_bps_next_cfg,
    output angles_t                  pll_slip_end,
    output lock_flags_t              pll_slip_lock,
    output sof_head_t                pll_xout_head,
    output pll_stat_t                pll_mon_stat,
    output iq_stat_t                 iq_mon_stat
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned OUT_STAGE = 4;
  localparam int unsigned FILTER_DELAY = 4;

  // control of the lanes, formed from the pipeline stages in which each step uses it
  typedef struct packed {
    logic load;
    logic product_valid;
    logic table_valid;
    logic filter_use;
    logic [3:0] filter_kp;
    logic [3:0] filter_ki;
    logic filter_joint;
    logic rotate_valid;
    logic slice_valid;
    fmt_e slice_fmt;
    logic detect_valid;
    fmt_e detect_fmt;
    logic lock_valid;
    logic lock_restart;
    logic lock_close;
    logic lock_parity;
    logic lock_enable;
    logic signed [ERR_W-1:0] lock_bound;
    logic [LOCK_W-1:0] lock_limit;
    logic lock_hold;
    logic [LOCK_W-1:0] lock_clear;
    logic lock_back;
    logic lock_arm;
    logic lock_last;
    logic end_write;
  } lane_control_t;

  typedef struct packed {
    logic write;
    logic first;
  } lost_write_t;

  function automatic lane_control_t lane_control(input lane_ctl_t [STAGES-1:0] ctl,
                                                 input stage_cfg_t [STAGES-1:0] cfg);
    lane_control_t result;
    logic [SYM_W-1:0] mask;
    mask = SYM_W'(p_len(cfg[STAGES-1].p_sel) - 1);
    result.load = ctl[0].valid && ctl[0].first;
    result.product_valid = ctl[0].valid;
    result.table_valid = ctl[1].valid;
    result.filter_use = ctl[1].j >= SYM_W'(FILTER_DELAY);
    result.filter_kp = cfg[1].kp;
    result.filter_ki = cfg[1].ki;
    result.filter_joint = cfg[1].joint;
    result.rotate_valid = ctl[2].valid;
    result.slice_valid = ctl[3].valid;
    result.slice_fmt = cfg[3].fmt;
    result.detect_valid = ctl[4].valid;
    result.detect_fmt = cfg[4].fmt;
    result.lock_valid = ctl[STAGES-1].valid;
    result.lock_restart = (ctl[STAGES-1].j & mask) == '0;
    result.lock_close = (ctl[STAGES-1].j & mask) == mask;
    result.lock_parity = (ctl[STAGES-1].j & SYM_W'(p_len(cfg[STAGES-1].p_sel))) != '0;
    result.lock_enable = lock_enabled(cfg[STAGES-1].fmt, cfg[STAGES-1].p_sel);
    result.lock_bound = lock_error_bound(cfg[STAGES-1].fmt);
    result.lock_limit = lock_count_limit(cfg[STAGES-1].fmt, cfg[STAGES-1].p_sel);
    result.lock_hold = lock_held(cfg[STAGES-1].fmt);
    result.lock_clear = lock_clear_limit(cfg[STAGES-1].p_sel);
    result.lock_back = cfg[STAGES-1].p_sel == PSEL_32 && (ctl[STAGES-1].j & ~mask) != '0;
    result.lock_arm = ctl[STAGES-1].first && cfg[STAGES-1].after_lock;
    result.lock_last = (ctl[STAGES-1].j | mask) == SYM_W'(s_len(cfg[STAGES-1].s_half) - 1);
    result.end_write = ctl[1].valid && ctl[1].last;
    return result;
  endfunction

  localparam lane_control_t CONTROL_RESET = lane_control('0, '0);

  lane_ctl_t   [     STAGES-1:0]                         ctl_q;
  stage_cfg_t  [     STAGES-1:0]                         cfg_q;
  lane_ctl_t   [     STAGES-1:0]                         ctl_next;
  stage_cfg_t  [     STAGES-1:0]                         cfg_next;
  stage_cfg_t  [     STAGES-1:0]                         cfg_in;
  logic        [     STAGES-1:0]                         cfg_load;
  lane_control_t                                         control_next;
  lane_control_t [CONTROL_COPIES-1:0]                    lane_control_q;
  lane_ctl_t                                             ctl_in;
  logic                                                  sf_start;
  logic        [       POLS-1:0][LANES-1:0][PHASE_W-1:0] head_phase;
  logic        [       POLS-1:0][LANES-1:0][INTEG_W-1:0] lane_integ;
  logic        [       POLS-1:0][LANES-1:0][INTEG_W-1:0] seed;
  logic signed [       POLS-1:0][LANES-1:0][  ERR_W-1:0] lane_err;
  pol_pq_t     [       POLS-1:0]                         lane_pq;
  cmat_t       [CONTROL_COPIES-1:0][POLS-1:0]            c_matrix;
  logic        [SF_NUMBER_W-1:0]                         start_number;
  angles_t                                               lane_phase;
  angles_t                                               start_phase_q;
  angles_t                                               end_phase_q;
  logic        [      SYM_W-1:0]                         seed_point;
  logic                                                  seed_sample;
  iq_sample_t  [       POLS-1:0]                         sample_q;
  iq_sample_t  [       POLS-1:0]                         sample;
  cplx_t       [       POLS-1:0]                         sample_z;
  logic                                                  sample_valid_q;
  logic        [      LANES-1:0]                         sample_pick;
  logic        [      LANES-1:0]                         error_pick;
  logic signed [       POLS-1:0][ERR_W-1:0]              error_tap;
  lane_ctl_t                                             stat_ctl_q     [     2];
  logic signed [       POLS-1:0][ERR_W-1:0]              err_tap_q;
  logic        [       POLS-1:0][ SQ_W-1:0]              err_sq_q;
  logic        [       POLS-1:0][ACC_W-1:0]              err_acc_q;
  logic        [       POLS-1:0][ACC_W-1:0]              err_acc_next;
  logic        [           15:0]                         count_q;
  logic        [           15:0]                         count_next;
  logic        [      SYM_W-1:0]                         lock_mask;
  logic                                                  lock_first;
  logic        [       POLS-1:0][LANES-1:0]              lane_lost_q;
  logic        [       POLS-1:0][LANES-1:0]              lane_hit;
  logic        [       POLS-1:0][LANES-1:0]              lane_departed;

  assign ctl_in   = xin_pll_ctl;
  assign sf_start = ctl_in.valid && ctl_in.first;

  // control and configuration pipeline, and the same pipeline in the next cycle for the lane group copies
  always_comb begin
    cfg_load[0] = sf_start;
    cfg_in[0]   = stage_cfg(xin_pll_tag.hdr.cfg);
    cfg_in[0].after_lock = xin_pll_tag.hdr.first_after_lock;
    ctl_next[0] = ctl_in;
    for (int unsigned n = 1; n < STAGES; n++) begin
      cfg_load[n] = ctl_q[n-1].valid && ctl_q[n-1].first;
      cfg_in[n]   = cfg_q[n-1];
      ctl_next[n] = ctl_q[n-1];
    end
    for (int unsigned n = 0; n < STAGES; n++) begin
      cfg_next[n] = cfg_load[n] ? cfg_in[n] : cfg_q[n];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else begin
      for (int unsigned n = 0; n < STAGES; n++) begin
        if (cfg_load[n]) begin
          cfg_q[n] <= cfg_in[n];
        end
      end
    end
  end

  assign control_next = lane_control(ctl_next, cfg_next);

  // head phases
  lds_headphase u_headphase (
      .clk             (clk),
      .rst_n           (rst_n),
      .foe_pll_tap     (foe_pll_tap),
      .xin_pll_next_buf(xin_pll_next_buf),
      .xin_pll_accept  (xin_pll_accept),
      .start_buf       (ctl_in.buf_id),
      .head_phase      (head_phase),
      .start_number    (start_number),
      .sof_head        (pll_xout_head)
  );

  // integrator seed
  assign seed_point  = (cfg_q[1].s_half ? SYM_W'(S_MAX / 2) : SYM_W'(S_MAX)) - SYM_W'(SEED_LEAD);
  assign seed_sample = ctl_q[1].valid && (ctl_q[1].j == seed_point);

  lds_pll_seed u_seed (
      .clk             (clk),
      .rst_n           (rst_n),
      .sample          (seed_sample),
      .lane_integ      (lane_integ),
      .start           (sf_start),
      .start_number    (start_number),
      .start_s_half    (xin_pll_tag.hdr.cfg.s_half),
      .first_after_lock(xin_pll_tag.hdr.first_after_lock),
      .foe_delta       (xin_pll_tag.hdr.foe_delta),
      .correction      (foe_pll_correction),
      .window          (foe_pll_window),
      .lane_lost       (lane_lost_q),
      .drift_enable    (drift_enabled(cfg_q[1].fmt, cfg_q[1].ki)),
      .lane_departed   (lane_departed),
      .seed            (seed)
  );

  // lock detector segments, at the stage in which the lane error is held
  assign lock_mask  = SYM_W'(p_len(cfg_q[STAGES-1].p_sel) - 1);
  assign lock_first = (ctl_q[STAGES-1].j & ~lock_mask) == '0;

  // Every group of CONTROL_LANES lanes has its own copy of the lane control, the sample picks
  // and the lost-lane write, in its own block marked keep, because one register or decode for
  // all lanes misses the clock at LANES = 128. The copies load the values of the next cycle.
  for (genvar group = 0; group < CONTROL_COPIES; group++) begin : g_group
    localparam int unsigned FIRST = group * CONTROL_LANES;

    lane_control_t                                control_q;
    logic          [CONTROL_LANES-1:0]            sample_pick_q;
    logic          [CONTROL_LANES-1:0]            error_pick_q;
    lost_write_t                                  lost_write_q;
    logic          [     POLS-1:0][CONTROL_LANES-1:0] lost_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        control_q     <= CONTROL_RESET;
        sample_pick_q <= CONTROL_LANES'(group == 0);
        error_pick_q  <= CONTROL_LANES'(group == 0);
        lost_write_q  <= '0;
      end else begin
        control_q <= control_next;
        for (int unsigned lane = 0; lane < CONTROL_LANES; lane++) begin
          sample_pick_q[lane] <= ctl_next[OUT_STAGE].j[LANE_W-1:0] == LANE_W'(FIRST + lane);
          error_pick_q[lane]  <= ctl_next[STAGES-1].j[LANE_W-1:0] == LANE_W'(FIRST + lane);
        end
        lost_write_q <= '{
            write: control_q.lock_valid && control_q.lock_close && !control_q.lock_last,
            first: lock_first
        };
      end
    end

    // lost lanes, from the counts of every segment but the last, which is written too late for
    // the next seed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lost_q <= '0;
      end else if (lost_write_q.write) begin
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          for (int unsigned lane = 0; lane < CONTROL_LANES; lane++) begin
            lost_q[pol][lane] <= lane_hit[pol][FIRST+lane] &&
                (lost_write_q.first || lost_q[pol][lane]);
          end
        end
      end
    end

    assign lane_control_q[group] = control_q;
    assign sample_pick[FIRST+:CONTROL_LANES] = sample_pick_q;
    assign error_pick[FIRST+:CONTROL_LANES] = error_pick_q;

    for (genvar pol = 0; pol < POLS; pol++) begin : g_lost
      assign lane_lost_q[pol][FIRST+:CONTROL_LANES] = lost_q[pol];
    end
  end

  // lanes
  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int unsigned GROUP = lane / CONTROL_LANES;

      lds_pll_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_r         (pol == 0 ? xin_pll_data.x[lane] : xin_pll_data.y[lane]),
          .in_c         (c_matrix[GROUP][pol]),
          .load         (lane_control_q[GROUP].load),
          .load_phase   (head_phase[pol][lane]),
          .load_integ   (seed[pol][lane]),
          .product_valid(lane_control_q[GROUP].product_valid),
          .table_valid  (lane_control_q[GROUP].table_valid),
          .filter_use   (lane_control_q[GROUP].filter_use),
          .filter_kp    (lane_control_q[GROUP].filter_kp),
          .filter_ki    (lane_control_q[GROUP].filter_ki),
          .filter_joint (lane_control_q[GROUP].filter_joint),
          .rotate_valid (lane_control_q[GROUP].rotate_valid),
          .slice_valid  (lane_control_q[GROUP].slice_valid),
          .slice_fmt    (lane_control_q[GROUP].slice_fmt),
          .detect_valid (lane_control_q[GROUP].detect_valid),
          .detect_fmt   (lane_control_q[GROUP].detect_fmt),
          .partner_err  (lane_err[POLS-1-pol][lane]),
          .lock_valid   (lane_control_q[GROUP].lock_valid),
          .lock_restart (lane_control_q[GROUP].lock_restart),
          .lock_close   (lane_control_q[GROUP].lock_close),
          .lock_parity  (lane_control_q[GROUP].lock_parity),
          .lock_enable  (lane_control_q[GROUP].lock_enable),
          .lock_bound   (lane_control_q[GROUP].lock_bound),
          .lock_limit   (lane_control_q[GROUP].lock_limit),
          .lock_hold    (lane_control_q[GROUP].lock_hold),
          .lock_clear   (lane_control_q[GROUP].lock_clear),
          .lock_back    (lane_control_q[GROUP].lock_back),
          .lock_arm     (lane_control_q[GROUP].lock_arm),
          .lock_force   (lane_control_q[GROUP].lock_last && lane_departed[pol][lane]),
          .lane_pq      (lane_pq[pol][lane]),
          .lane_err     (lane_err[pol][lane]),
          .lane_integ   (lane_integ[pol][lane]),
          .lane_phase   (lane_phase[pol][lane]),
          .lane_lock    (pll_slip_lock[pol][lane]),
          .lane_hit     (lane_hit[pol][lane])
      );
    end
  end

  // end phase difference to the head of the next sub-block, registered at the last symbol
  always_ff @(posedge clk) begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_control_q[lane/CONTROL_LANES].load) begin
          start_phase_q[pol][lane] <= head_phase[pol][lane][PHASE_W-1-:END_W];
        end
      end
      for (int unsigned lane = 0; lane + 1 < LANES; lane++) begin
        if (lane_control_q[lane/CONTROL_LANES].end_write) begin
          end_phase_q[pol][lane] <= start_phase_q[pol][lane+1] - lane_phase[pol][lane];
        end
      end
      if (lane_control_q[CONTROL_COPIES-1].end_write) begin
        end_phase_q[pol][LANES-1] <= END_W'(0) - lane_phase[pol][LANES-1];
      end
    end
  end

  assign pll_slip_end = end_phase_q;

  // decimated samples from lane j mod LANES, and-or selected by the picks of the groups
  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      sample_z[pol]  = '0;
      error_tap[pol] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        sample_z[pol] = sample_z[pol] | (lane_pq[pol][lane].p & {$bits(cplx_t){sample_pick[lane]}});
        error_tap[pol] = error_tap[pol] | (lane_err[pol][lane] & {ERR_W{error_pick[lane]}});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= ctl_q[OUT_STAGE].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_q[OUT_STAGE].valid) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        sample_q[pol].valid <= 1'b1;
        sample_q[pol].j <= ctl_q[OUT_STAGE].j;
        sample_q[pol].fmt <= cfg_q[OUT_STAGE].fmt;
        sample_q[pol].mu <= cfg_q[OUT_STAGE].mu;
        sample_q[pol].freeze <= cfg_q[OUT_STAGE].freeze[pol];
        sample_q[pol].z <= sample_z[pol];
        sample_q[pol].level_i <= slice_level(sample_z[pol].i, cfg_q[OUT_STAGE].fmt);
        sample_q[pol].level_q <= slice_level(sample_z[pol].q, cfg_q[OUT_STAGE].fmt);
      end
    end
  end

  always_comb begin
    sample = sample_q;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      sample[pol].valid = sample_valid_q;
    end
  end

  // iq estimator
  lds_iqest u_iqest (
      .clk          (clk),
      .rst_n        (rst_n),
      .pll_iq_start (ctl_in.valid && (ctl_in.j[$clog2(BLOCK)-1:0] == '0)),
      .pll_iq_j     (ctl_in.j),
      .pll_iq_cfg   (xin_pll_tag.hdr.cfg),
      .pll_iq_sample(sample),
      .iq_pll_c     (c_matrix),
      .iq_mon_stat  (iq_mon_stat)
  );

  // phase-error statistics
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_ctl_q[0] <= '0;
      stat_ctl_q[1] <= '0;
    end else begin
      stat_ctl_q[0] <= ctl_q[STAGES-1];
      stat_ctl_q[1] <= stat_ctl_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_q[STAGES-1].valid) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        err_tap_q[pol] <= error_tap[pol];
      end
    end
    if (stat_ctl_q[0].valid) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        err_sq_q[pol] <= SQ_W'($signed(err_tap_q[pol]) * $signed(err_tap_q[pol]));
      end
    end
  end

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      err_acc_next[pol] = (stat_ctl_q[1].first ? '0 : err_acc_q[pol]) + ACC_W'(err_sq_q[pol]);
    end
    count_next = (stat_ctl_q[1].first ? 16'd0 : count_q) + 16'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_acc_q <= '0;
      count_q <= '0;
      pll_mon_stat <= '0;
    end else begin
      if (stat_ctl_q[1].valid) begin
        err_acc_q <= err_acc_next;
        count_q   <= count_next;
      end
      pll_mon_stat.valid <= stat_ctl_q[1].valid && stat_ctl_q[1].last;
      if (stat_ctl_q[1].valid && stat_ctl_q[1].last) begin
        pll_mon_stat.err_sq <= err_acc_next;
        pll_mon_stat.count  <= {POLS{count_next}};
      end
    end
  end

  // outputs
  always_ff @(posedge clk) begin
    if (ctl_q[OUT_STAGE-1].valid && ctl_q[OUT_STAGE-1].first) begin
      pll_bps_tag <= xin_pll_tag;
    end
  end

  assign pll_bps_ctl = ctl_q[OUT_STAGE];
  assign pll_bps_pq.x = lane_pq[0];
  assign pll_bps_pq.y = lane_pq[1];

  // control and configuration of the next cycle, for the registered lane command of lds_bps
  assign pll_bps_next_ctl = ctl_q[OUT_STAGE-1];
  assign pll_bps_next_cfg = (ctl_q[OUT_STAGE-1].valid && ctl_q[OUT_STAGE-1].first) ?
      xin_pll_tag.hdr.cfg : pll_bps_tag.hdr.cfg;

endmodule
