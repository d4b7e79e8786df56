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

  lane_ctl_t                                             ctl_q          [STAGES];
  stage_cfg_t                                            cfg_q          [STAGES];
  lane_ctl_t                                             ctl_in;
  logic                                                  sf_start;
  logic        [       POLS-1:0][LANES-1:0][PHASE_W-1:0] head_phase;
  logic        [       POLS-1:0][LANES-1:0][INTEG_W-1:0] lane_integ;
  logic        [       POLS-1:0][LANES-1:0][INTEG_W-1:0] seed;
  logic signed [       POLS-1:0][LANES-1:0][  ERR_W-1:0] lane_err;
  pol_pq_t     [       POLS-1:0]                         lane_pq;
  cmat_t       [       POLS-1:0]                         c_matrix;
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
  lane_ctl_t                                             stat_ctl_q     [     2];
  logic signed [       POLS-1:0][ERR_W-1:0]              err_tap_q;
  logic        [       POLS-1:0][ SQ_W-1:0]              err_sq_q;
  logic        [       POLS-1:0][ACC_W-1:0]              err_acc_q;
  logic        [       POLS-1:0][ACC_W-1:0]              err_acc_next;
  logic        [           15:0]                         count_q;
  logic        [           15:0]                         count_next;
  logic        [      SYM_W-1:0]                         lock_mask;
  logic                                                  lock_valid;
  logic                                                  lock_restart;
  logic                                                  lock_close;
  logic                                                  lock_parity;
  logic                                                  lock_first;
  logic        [      SYM_W-1:0]                         last_symbol;
  logic                                                  lock_last;
  logic                                                  lost_write_q;
  logic                                                  lost_first_q;
  logic                                                  lost_parity_q;
  logic        [       POLS-1:0][LANES-1:0]              lane_lost_q;
  logic        [       POLS-1:0][LANES-1:0]              lane_departed;

  assign ctl_in   = xin_pll_ctl;
  assign sf_start = ctl_in.valid && ctl_in.first;

  // control and configuration pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned n = 0; n < STAGES; n++) begin
        ctl_q[n] <= '0;
      end
    end else begin
      ctl_q[0] <= ctl_in;
      for (int unsigned n = 1; n < STAGES; n++) begin
        ctl_q[n] <= ctl_q[n-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned n = 0; n < STAGES; n++) begin
        cfg_q[n] <= '0;
      end
    end else begin
      if (sf_start) begin
        cfg_q[0] <= stage_cfg(xin_pll_tag.hdr.cfg);
      end
      for (int unsigned n = 1; n < STAGES; n++) begin
        if (ctl_q[n-1].valid && ctl_q[n-1].first) begin
          cfg_q[n] <= cfg_q[n-1];
        end
      end
    end
  end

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
      .drift_enable    (drift_enabled(cfg_q[1].fmt)),
      .lane_departed   (lane_departed),
      .seed            (seed)
  );

  // lock detector segments, at the stage in which the lane error is held
  assign lock_mask    = SYM_W'(p_len(cfg_q[STAGES-1].p_sel) - 1);
  assign lock_valid   = ctl_q[STAGES-1].valid;
  assign lock_restart = (ctl_q[STAGES-1].j & lock_mask) == '0;
  assign lock_close   = (ctl_q[STAGES-1].j & lock_mask) == lock_mask;
  assign lock_parity  = (ctl_q[STAGES-1].j & SYM_W'(p_len(cfg_q[STAGES-1].p_sel))) != '0;
  assign lock_first   = (ctl_q[STAGES-1].j & ~lock_mask) == '0;
  assign last_symbol  = SYM_W'(s_len(cfg_q[STAGES-1].s_half) - 1);
  assign lock_last    = (ctl_q[STAGES-1].j | lock_mask) == last_symbol;

  // lost lanes, from the flags of every segment but the last, which is written too late for the next seed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_write_q  <= 1'b0;
      lost_first_q  <= 1'b0;
      lost_parity_q <= 1'b0;
      lane_lost_q   <= '0;
    end else begin
      lost_write_q  <= lock_valid && lock_close && !lock_last;
      lost_first_q  <= lock_first;
      lost_parity_q <= lock_parity;
      if (lost_write_q) begin
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            lane_lost_q[pol][lane] <= pll_slip_lock[pol][lane][lost_parity_q] &&
                (lost_first_q || lane_lost_q[pol][lane]);
          end
        end
      end
    end
  end

  // lanes
  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      lds_pll_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_valid     (ctl_in.valid),
          .in_r         (pol == 0 ? xin_pll_data.x[lane] : xin_pll_data.y[lane]),
          .in_c         (c_matrix[pol]),
          .load         (ctl_q[0].valid && ctl_q[0].first),
          .load_phase   (head_phase[pol][lane]),
          .load_integ   (seed[pol][lane]),
          .product_valid(ctl_q[0].valid),
          .table_valid  (ctl_q[1].valid),
          .filter_use   (ctl_q[1].j >= SYM_W'(FILTER_DELAY)),
          .filter_kp    (cfg_q[1].kp),
          .filter_ki    (cfg_q[1].ki),
          .filter_joint (cfg_q[1].joint),
          .rotate_valid (ctl_q[2].valid),
          .slice_valid  (ctl_q[3].valid),
          .slice_fmt    (cfg_q[3].fmt),
          .detect_valid (ctl_q[4].valid),
          .detect_fmt   (cfg_q[4].fmt),
          .partner_err  (lane_err[POLS-1-pol][lane]),
          .lock_valid   (lock_valid),
          .lock_restart (lock_restart),
          .lock_close   (lock_close),
          .lock_parity  (lock_parity),
          .lock_enable  (lock_enabled(cfg_q[STAGES-1].fmt, cfg_q[STAGES-1].p_sel)),
          .lock_bound   (lock_error_bound(cfg_q[STAGES-1].fmt)),
          .lock_limit   (lock_count_limit(cfg_q[STAGES-1].fmt, cfg_q[STAGES-1].p_sel)),
          .lock_force   (lock_last && lane_departed[pol][lane]),
          .lane_pq      (lane_pq[pol][lane]),
          .lane_err     (lane_err[pol][lane]),
          .lane_integ   (lane_integ[pol][lane]),
          .lane_phase   (lane_phase[pol][lane]),
          .lane_lock    (pll_slip_lock[pol][lane])
      );
    end
  end

  // end phase difference to the head of the next sub-block, registered at the last symbol
  always_ff @(posedge clk) begin
    if (ctl_q[0].valid && ctl_q[0].first) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          start_phase_q[pol][lane] <= head_phase[pol][lane][PHASE_W-1-:END_W];
        end
      end
    end
    if (ctl_q[1].valid && ctl_q[1].last) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned lane = 0; lane + 1 < LANES; lane++) begin
          end_phase_q[pol][lane] <= start_phase_q[pol][lane+1] - lane_phase[pol][lane];
        end
        end_phase_q[pol][LANES-1] <= END_W'(0) - lane_phase[pol][LANES-1];
      end
    end
  end

  assign pll_slip_end = end_phase_q;

  // decimated samples from lane j mod LANES
  for (genvar pol = 0; pol < POLS; pol++) begin : g_sample
    assign sample_z[pol] = lane_pq[pol][ctl_q[OUT_STAGE].j[LANE_W-1:0]].p;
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
        err_tap_q[pol] <= lane_err[pol][ctl_q[STAGES-1].j[LANE_W-1:0]];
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
