module lds_demap
  import lds_pkg::*;
  import lds_back_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  out_t                                  skew_demap_out,
    /* verilator lint_off UNUSEDSIGNAL */
    // foe_delta has no use behind the lanes
    input  sf_hdr_t                               skew_demap_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  m_axis_tvalid,
    output logic        [2*LANES*LLR_N*LLR_W-1:0] m_axis_tdata,
    output logic        [          2*LANES*2-1:0] m_axis_tuser,
    output logic                                  m_axis_tlast,
    output demap_stat_t                           demap_mon_stat,
    output logic                                  demap_mon_sf_out
);

  localparam int unsigned DIMS = 2;
  localparam int unsigned OUT_STAGE = DEMAP_DATA_DELAY + DEMAP_LLR_STAGES;
  localparam int unsigned STAT_LAG = 4;
  localparam int unsigned STAT_STAGE = OUT_STAGE + STAT_LAG;
  localparam int unsigned MEAS_STAGE = 3;

  // pilot candidates: the head slots and multiples of the shortest P
  localparam int unsigned CAND = (LANES > P_MIN) ? HEAD_PILOTS + LANES / P_MIN - 1 : HEAD_PILOTS;
  localparam int unsigned NOISE_SUM_W = SQ_W + 1 + $clog2(CAND + 1);
  localparam int unsigned EVM_IN_W = SQ_W + 1;
  localparam int unsigned EVM_SUM_W = EVM_IN_W + $clog2(LANES + 1);
  localparam int unsigned CAND_STAGES = (CAND <= 4) ? 1 : ($clog2(CAND) + 1) / 2;
  localparam int unsigned LANE_STAGES = (LANES <= 4) ? 1 : ($clog2(LANES) + 1) / 2;
  localparam int unsigned NOISE_STAGE = MEAS_STAGE + CAND_STAGES;
  localparam int unsigned EVM_STAGE = MEAS_STAGE + LANE_STAGES;
  localparam int unsigned SLICES = LANES / DEMAP_SLOTS;

  if (LANES % DEMAP_SLOTS != 0) begin : g_lanes
    $error("lds_demap needs LANES to be a multiple of DEMAP_SLOTS");
  end

  function automatic int unsigned candidate_slot(input int unsigned index);
    return (index < HEAD_PILOTS) ? index : P_MIN * (index - HEAD_PILOTS + 1);
  endfunction

  typedef struct packed {
    logic sof;
    logic eof;
    logic [BEAT_W-1:0] beat;
    fmt_e fmt;
    logic s_half;
  } flags_t;

  // superframe settings at the input
  fmt_e fmt_q;
  logic s_half_q;
  fmt_e in_fmt;
  logic in_s_half;

  assign in_fmt = skew_demap_out.sof ? skew_demap_hdr.cfg.fmt : fmt_q;
  assign in_s_half = skew_demap_out.sof ? skew_demap_hdr.cfg.s_half : s_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_q <= FMT_QPSK;
      s_half_q <= 1'b0;
    end else if (skew_demap_out.valid && skew_demap_out.sof) begin
      fmt_q <= skew_demap_hdr.cfg.fmt;
      s_half_q <= skew_demap_hdr.cfg.s_half;
    end
  end

  // beat flags to the monitor, data and slot flags in the slices
  logic [STAT_STAGE:1] valid_q;
  flags_t flags_q[1:STAT_STAGE];
  cplx_t [POLS-1:0][CAND-1:0] cand_data_q;
  logic [CAND-1:0] cand_pilot_q;
  logic [POLS-1:0][CAND-1:0] cand_erase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAT_STAGE-1:1], skew_demap_out.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (skew_demap_out.valid) begin
      flags_q[1] <= '{
          sof: skew_demap_out.sof,
          eof: skew_demap_out.eof,
          beat: skew_demap_out.beat,
          fmt: in_fmt,
          s_half: in_s_half
      };
      for (int unsigned index = 0; index < CAND; index++) begin
        cand_data_q[0][index] <= skew_demap_out.data.x[candidate_slot(index)];
        cand_data_q[1][index] <= skew_demap_out.data.y[candidate_slot(index)];
        cand_pilot_q[index]   <= skew_demap_out.pilot[candidate_slot(index)];
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          cand_erase_q[pol][index] <= skew_demap_out.erase[pol][candidate_slot(index)];
        end
      end
    end
    for (int unsigned stage = 2; stage <= STAT_STAGE; stage++) begin
      if (valid_q[stage-1]) begin
        flags_q[stage] <= flags_q[stage-1];
      end
    end
  end

  // pilot reference
  /* verilator lint_off UNUSEDSIGNAL */
  // compared with the stream by the bound checker
  logic pilot_valid;
  logic pilot_sof;
  logic [LANES-1:0] pilot_flag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POLS-1:0][LANES-1:0][1:0] pilot_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  // sub-block outputs serve fsync only
  logic pilot_sb_first;
  logic [LFSR_W-1:0] pilot_sb_lfsr;
  /* verilator lint_on UNUSEDSIGNAL */

  lds_pilot_gen u_pilot_gen (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (skew_demap_out.valid),
      .in_sof      (skew_demap_out.sof),
      .in_cfg      (skew_demap_hdr.cfg),
      .in_beat     (skew_demap_out.beat),
      .out_valid   (pilot_valid),
      .out_sof     (pilot_sof),
      .out_pilot   (pilot_flag),
      .out_bits    (pilot_bits),
      .out_sb_first(pilot_sb_first),
      .out_sb_lfsr (pilot_sb_lfsr)
  );

  // noise variance in use and llr scale, both chosen at the sof beat
  logic sof_in;
  logic [POLS-1:0] est_valid;
  logic [POLS-1:0][NOISE_W-1:0] est;
  logic [POLS-1:0][NOISE_W-1:0] noise_used;
  logic [POLS-1:0][SCALE_W-1:0] scale_k_next;
  logic [POLS-1:0][SIGMA_MAX:1][MULT_W-1:0] scale_m_next;
  logic [POLS-1:0][SHIFT_W-1:0] scale_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic [POLS-1:0] scale_busy;
  logic [POLS-1:0] scale_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sof_in = skew_demap_out.valid && skew_demap_out.sof;

  lds_demap_scale u_scale (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .start                 (sof_in),
      .start_fmt             (skew_demap_hdr.cfg.fmt),
      .start_llr_scale       (skew_demap_hdr.cfg.llr_scale),
      .start_noise_default   (skew_demap_hdr.cfg.noise_default),
      .start_first_after_lock(skew_demap_hdr.first_after_lock),
      .est_valid             (est_valid),
      .est                   (est),
      .noise_used            (noise_used),
      .scale_k_next          (scale_k_next),
      .scale_m_next          (scale_m_next),
      .scale_shift           (scale_shift),
      .scale_busy            (scale_busy),
      .scale_done            (scale_done)
  );

  // first superframe after a lock
  // Blanked here, behind the noise estimate, the skew update and the monitor counts, which take it as a normal
  // superframe. The flag taken at the input sof is still this superframe's at the output sof 13 cycles later,
  // because the next sof comes at least S cycles after it. The slices apply it from their own copies of the
  // blank of the next cycle.
  logic blank_in_q;
  logic blank_q;
  logic out_sof;
  logic out_sof_next;
  logic blank_in_next;
  logic blank_q_next;
  logic blank_next;

  assign out_sof = valid_q[OUT_STAGE] && flags_q[OUT_STAGE].sof;
  assign out_sof_next = valid_q[OUT_STAGE-1] && flags_q[OUT_STAGE-1].sof;
  assign blank_in_next = sof_in ? skew_demap_hdr.first_after_lock : blank_in_q;
  assign blank_q_next = out_sof ? blank_in_q : blank_q;
  assign blank_next = out_sof_next ? blank_in_next : blank_q_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_in_q <= 1'b0;
      blank_q <= 1'b0;
    end else begin
      blank_in_q <= blank_in_next;
      blank_q <= blank_q_next;
    end
  end

  // llr slices
  logic [POLS-1:0][LANES-1:0][LLR_N-1:0][LLR_W-1:0] llr_out;
  logic [LANES-1:0] out_pilot;
  logic [POLS-1:0][LANES-1:0] out_erase;
  logic [POLS-1:0][LANES-1:0] llr_clip;
  logic [POLS-1:0][LANES-1:0][EVM_IN_W-1:0] evm_err_q;
  logic [POLS-1:0][LANES-1:0][EVM_IN_W-1:0] evm_ref_q;

  for (genvar slice_index = 0; slice_index < SLICES; slice_index++) begin : g_slice
    localparam int unsigned BASE = DEMAP_SLOTS * slice_index;

    logic [POLS-1:0][DEMAP_SLOTS-1:0] slice_erase;
    cplx_t [POLS-1:0][DEMAP_SLOTS-1:0] slice_data;
    logic [POLS-1:0][DEMAP_SLOTS-1:0][LLR_N-1:0][LLR_W-1:0] slice_llr;
    logic [POLS-1:0][DEMAP_SLOTS-1:0] slice_out_erase;
    logic [POLS-1:0][DEMAP_SLOTS-1:0] slice_clip;
    logic [POLS-1:0][DEMAP_SLOTS-1:0][EVM_IN_W-1:0] slice_evm_err;
    logic [POLS-1:0][DEMAP_SLOTS-1:0][EVM_IN_W-1:0] slice_evm_ref;

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign slice_erase[pol] = skew_demap_out.erase[pol][BASE+:DEMAP_SLOTS];
      for (genvar slot = 0; slot < DEMAP_SLOTS; slot++) begin : g_slot
        assign slice_data[pol][slot] = (pol == 0) ? skew_demap_out.data.x[BASE+slot] :
            skew_demap_out.data.y[BASE+slot];
      end
      assign llr_out[pol][BASE+:DEMAP_SLOTS]   = slice_llr[pol];
      assign out_erase[pol][BASE+:DEMAP_SLOTS] = slice_out_erase[pol];
      assign llr_clip[pol][BASE+:DEMAP_SLOTS]  = slice_clip[pol];
      assign evm_err_q[pol][BASE+:DEMAP_SLOTS] = slice_evm_err[pol];
      assign evm_ref_q[pol][BASE+:DEMAP_SLOTS] = slice_evm_ref[pol];
    end

    lds_demap_slice u_slice (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (skew_demap_out.valid),
        .in_fmt      (in_fmt),
        .in_pilot    (skew_demap_out.pilot[BASE+:DEMAP_SLOTS]),
        .in_erase    (slice_erase),
        .in_data     (slice_data),
        .scale_k_next(scale_k_next),
        .scale_m_next(scale_m_next),
        .scale_shift (scale_shift),
        .blank_next  (blank_next),
        .out_llr     (slice_llr),
        .out_pilot   (out_pilot[BASE+:DEMAP_SLOTS]),
        .out_erase   (slice_out_erase),
        .out_clip    (slice_clip),
        .evm_err     (slice_evm_err),
        .evm_ref     (slice_evm_ref)
    );
  end

  // output beat
  always_comb begin
    m_axis_tvalid = valid_q[OUT_STAGE];
    m_axis_tlast  = valid_q[OUT_STAGE] && flags_q[OUT_STAGE].eof;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned slot = 0; slot < LANES; slot++) begin
        m_axis_tuser[2*(pol*LANES+slot)]   = out_pilot[slot];
        m_axis_tuser[2*(pol*LANES+slot)+1] = out_erase[pol][slot];
      end
    end
    m_axis_tdata = llr_out;
  end

  assign demap_mon_sf_out = m_axis_tlast;

  // pilot measurements
  logic meas_valid_q;
  logic [POLS-1:0][CAND-1:0][SQ_W:0] noise_sq_q;
  logic [POLS-1:0][CAND-1:0][1:0] noise_count_q;
  logic [POLS-1:0][CAND-1:0][1:0] bit_err_q;
  logic signed [ERR_W-1:0] cand_err_q[POLS][CAND][DIMS];
  logic [POLS-1:0][CAND-1:0] cand_noise_q;
  logic [POLS-1:0][CAND-1:0][1:0] cand_bit_err_q;
  logic meas1_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas1_valid_q <= 1'b0;
      meas_valid_q  <= 1'b0;
    end else begin
      meas1_valid_q <= valid_q[1];
      meas_valid_q  <= meas1_valid_q;
    end
  end

  // pilot errors
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      int unsigned grid;
      logic signed [PQ_W-1:0] ring;
      logic window;
      grid = grid_shift(flags_q[1].fmt);
      ring = PQ_W'(outer_level(flags_q[1].fmt) << grid);
      if (flags_q[1].s_half) begin
        window = flags_q[1].beat < BEAT_W'(S_MAX / 4);
      end else begin
        window = flags_q[1].beat < BEAT_W'(S_MAX / 2);
      end
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned index = 0; index < CAND; index++) begin
          logic used;
          logic [1:0] wrong;
          used  = cand_pilot_q[index] && !cand_erase_q[pol][index];
          wrong = '0;
          for (int unsigned dim = 0; dim < DIMS; dim++) begin
            logic signed [PQ_W-1:0] z;
            logic known;
            z = component(cand_data_q[pol][index], dim);
            known = pilot_bits[pol][candidate_slot(index)][dim];
            cand_err_q[pol][index][dim] <= ERR_W'(z) - (known ? ERR_W'(ring) : -ERR_W'(ring));
            wrong = wrong + 2'((z >= 0) != known);
          end
          // A pilot decided in another quadrant was turned by a step or slip rather than by noise, so it is left
          // out of the estimate, where one such pilot would outweigh the rest of the window.
          cand_noise_q[pol][index]   <= used && window && (wrong == '0);
          cand_bit_err_q[pol][index] <= used ? wrong : 2'd0;
        end
      end
    end
  end

  // squares
  always_ff @(posedge clk) begin
    if (meas1_valid_q) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned index = 0; index < CAND; index++) begin
          if (cand_noise_q[pol][index]) begin
            noise_sq_q[pol][index] <= square(
                cand_err_q[pol][index][0]
            ) + square(
                cand_err_q[pol][index][1]
            );
            noise_count_q[pol][index] <= 2'd2;
          end else begin
            noise_sq_q[pol][index] <= '0;
            noise_count_q[pol][index] <= '0;
          end
          bit_err_q[pol][index] <= cand_bit_err_q[pol][index];
        end
      end
    end
  end

  // sums over the beat
  logic [POLS-1:0][EVM_SUM_W-1:0] evm_err_sum;
  logic [POLS-1:0][EVM_SUM_W-1:0] evm_ref_sum;
  logic [POLS-1:0][NOISE_SUM_W-1:0] noise_sum;
  logic [POLS-1:0][CNT_W-1:0] noise_count_sum;
  logic [POLS-1:0][CNT_W-1:0] bit_err_sum;
  logic [POLS-1:0][CNT_W-1:0] clip_sum;
  logic [POLS-1:0] evm_sum_valid;
  logic [POLS-1:0] noise_sum_valid;
  logic [POLS-1:0] clip_sum_valid;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_sum
    /* verilator lint_off UNUSEDSIGNAL */
    // trees fed together finish together
    logic [2:0] unused_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    lds_sum_tree #(
        .N    (LANES),
        .IN_W (EVM_IN_W),
        .OUT_W(EVM_SUM_W)
    ) u_evm_err (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (meas_valid_q),
        .in_value (evm_err_q[pol]),
        .out_valid(evm_sum_valid[pol]),
        .out_sum  (evm_err_sum[pol])
    );

    lds_sum_tree #(
        .N    (LANES),
        .IN_W (EVM_IN_W),
        .OUT_W(EVM_SUM_W)
    ) u_evm_ref (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (meas_valid_q),
        .in_value (evm_ref_q[pol]),
        .out_valid(unused_valid[0]),
        .out_sum  (evm_ref_sum[pol])
    );

    lds_sum_tree #(
        .N    (CAND),
        .IN_W (SQ_W + 1),
        .OUT_W(NOISE_SUM_W)
    ) u_noise (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (meas_valid_q),
        .in_value (noise_sq_q[pol]),
        .out_valid(noise_sum_valid[pol]),
        .out_sum  (noise_sum[pol])
    );

    lds_sum_tree #(
        .N    (CAND),
        .IN_W (2),
        .OUT_W(CNT_W)
    ) u_noise_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (meas_valid_q),
        .in_value (noise_count_q[pol]),
        .out_valid(unused_valid[1]),
        .out_sum  (noise_count_sum[pol])
    );

    lds_sum_tree #(
        .N    (CAND),
        .IN_W (2),
        .OUT_W(CNT_W)
    ) u_bit_err (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (meas_valid_q),
        .in_value (bit_err_q[pol]),
        .out_valid(unused_valid[2]),
        .out_sum  (bit_err_sum[pol])
    );

    lds_sum_tree #(
        .N    (LANES),
        .IN_W (1),
        .OUT_W(CNT_W)
    ) u_clip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q[OUT_STAGE]),
        .in_value (llr_clip[pol]),
        .out_valid(clip_sum_valid[pol]),
        .out_sum  (clip_sum[pol])
    );
  end

  // noise estimate over the first half of the superframe
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic [POLS-1:0] est_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  lds_demap_noise #(
      .CAND (CAND),
      .SUM_W(NOISE_SUM_W)
  ) u_noise (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[NOISE_STAGE]),
      .in_sof   (flags_q[NOISE_STAGE].sof),
      .in_s_half(flags_q[NOISE_STAGE].s_half),
      .in_beat  (flags_q[NOISE_STAGE].beat),
      .in_sum   (noise_sum),
      .in_count (noise_count_sum),
      .restart  (sof_in && skew_demap_hdr.first_after_lock),
      .est_valid(est_valid),
      .est      (est),
      .est_busy (est_busy)
  );

  // monitor, every field four cycles after its beat leaves
  logic [POLS-1:0][2*EVM_SUM_W-1:0] evm_late;
  logic [POLS-1:0][CNT_W-1:0] bit_err_late;
  logic [POLS-1:0][CNT_W-1:0] clip_late;
  logic [POLS-1:0] evm_late_valid;
  logic [POLS-1:0] noise_late_valid;
  logic [POLS-1:0] clip_late_valid;
  logic stat_valid;
  logic stat_sof;
  logic stat_eof;

  assign stat_valid = valid_q[STAT_STAGE];
  assign stat_sof   = flags_q[STAT_STAGE].sof;
  assign stat_eof   = flags_q[STAT_STAGE].eof;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_align
    lds_delay #(
        .W    (2 * EVM_SUM_W),
        .DEPTH(STAT_STAGE - EVM_STAGE)
    ) u_evm (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (evm_sum_valid[pol]),
        .in_data  ({evm_ref_sum[pol], evm_err_sum[pol]}),
        .out_valid(evm_late_valid[pol]),
        .out_data (evm_late[pol])
    );

    lds_delay #(
        .W    (CNT_W),
        .DEPTH(STAT_STAGE - NOISE_STAGE)
    ) u_bit_err (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (noise_sum_valid[pol]),
        .in_data  (bit_err_sum[pol]),
        .out_valid(noise_late_valid[pol]),
        .out_data (bit_err_late[pol])
    );

    lds_delay #(
        .W    (CNT_W),
        .DEPTH(STAT_STAGE - OUT_STAGE - LANE_STAGES)
    ) u_clip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (clip_sum_valid[pol]),
        .in_data  (clip_sum[pol]),
        .out_valid(clip_late_valid[pol]),
        .out_data (clip_late[pol])
    );
  end

  logic [POLS-1:0][NOISE_W-1:0] stat_noise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_noise_q <= '0;
    end else if (stat_valid && stat_sof) begin
      stat_noise_q <= noise_used;
    end
  end

  always_comb begin
    demap_mon_stat = '0;
    demap_mon_stat.sf_done = stat_valid && stat_eof;
    demap_mon_stat.noise_var = stat_noise_q;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      if (evm_late_valid[pol]) begin
        demap_mon_stat.evm_err[pol] = ACC_W'(evm_late[pol][EVM_SUM_W-1:0]);
        demap_mon_stat.evm_ref[pol] = ACC_W'(evm_late[pol][2*EVM_SUM_W-1:EVM_SUM_W]);
      end
      if (noise_late_valid[pol]) begin
        demap_mon_stat.pilot_bit_err[pol] = bit_err_late[pol];
      end
      if (clip_late_valid[pol]) begin
        demap_mon_stat.llr_clip[pol] = clip_late[pol];
      end
    end
  end

endmodule
