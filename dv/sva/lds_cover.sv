module lds_cover
  import lds_pkg::*;
  import lds_regs_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input logic              s_axis_tvalid,
  input logic              fsync_foe_hit,
  input fsync_stat_t       fsync_mon_stat,
  input nat_t              fsync_foe_nat,
  input nat_t              foe_xin_nat,
  input sf_hdr_t           foe_xin_hdr,
  input xin_stat_t         xin_mon_stat,
  input foe_stat_t         foe_mon_stat,
  input slip_stat_t        slip_mon_stat,
  input lock_flags_t       pll_slip_lock,
  input side_wr_t          slip_xout_side,
  input logic [EVENT_W-1:0] mon_regs_event,
  input out_t              skew_demap_out,
  input sf_hdr_t           skew_demap_hdr
);

  // header of the previous sof beat at the input transposer
  logic       seen_sof_q;
  logic       last_s_half_q;
  logic [5:0] last_bps_m_q;
  logic       sof_in;

  assign sof_in = foe_xin_nat.valid && foe_xin_nat.sof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_sof_q    <= 1'b0;
      last_s_half_q <= 1'b0;
      last_bps_m_q  <= '0;
    end else if (sof_in) begin
      seen_sof_q    <= 1'b1;
      last_s_half_q <= foe_xin_hdr.cfg.s_half;
      last_bps_m_q  <= foe_xin_hdr.cfg.bps_m;
    end
  end

  // idle cycles between an eof beat and the next beat
  logic after_eof_q;
  logic boundary_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_eof_q    <= 1'b0;
      boundary_gap_q <= 1'b0;
    end else if (fsync_foe_nat.valid) begin
      after_eof_q    <= fsync_foe_nat.eof;
      boundary_gap_q <= 1'b0;
    end else if (after_eof_q) begin
      boundary_gap_q <= 1'b1;
    end
  end

  // failed FOE check waiting for the sof of its superframe at the input transposer
  logic foe_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_failed_q <= 1'b0;
    end else if (foe_mon_stat.failed) begin
      foe_failed_q <= 1'b1;
    end else if (sof_in) begin
      foe_failed_q <= 1'b0;
    end
  end

  // traffic just before reset
  // Sampled without reset on purpose, so that the cycle in which rst_n falls still sees the traffic.
  logic traffic_q;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    traffic_q <= s_axis_tvalid && fsync_mon_stat.state == SYNC_LOCK;
    rst_n_q   <= rst_n;
  end

  // lock flag of the segment in a side write
  logic lock_at_write;

  always_comb begin
    lock_at_write = 1'b0;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        lock_at_write |= pll_slip_lock[pol][lane][slip_xout_side.seg[0]];
      end
    end
  end

  // superframe reaching the demapper
  logic sf_out;

  assign sf_out = skew_demap_out.valid && skew_demap_out.sof;

  // framing
  hunt_hit: cover property (@(posedge clk) disable iff (!rst_n) fsync_foe_hit);
  lock_gained: cover property (@(posedge clk) disable iff (!rst_n) fsync_mon_stat.lock_gained);
  lock_lost: cover property (@(posedge clk) disable iff (!rst_n) fsync_mon_stat.lock_lost);
  sf_abandoned: cover property (@(posedge clk) disable iff (!rst_n) xin_mon_stat.sf_abandoned);
  drop_commit_s: cover property (@(posedge clk) disable iff (!rst_n)
    xin_mon_stat.sf_dropped && seen_sof_q && foe_xin_hdr.cfg.s_half != last_s_half_q);
  drop_commit_m: cover property (@(posedge clk) disable iff (!rst_n)
    xin_mon_stat.sf_dropped && seen_sof_q && foe_xin_hdr.cfg.bps_m != last_bps_m_q);
  gap_at_boundary: cover property (@(posedge clk) disable iff (!rst_n)
    fsync_foe_nat.valid && fsync_foe_nat.sof && boundary_gap_q);
  reset_in_traffic: cover property (@(posedge clk) rst_n_q && !rst_n && traffic_q);
  foe_out_of_range: cover property (@(posedge clk) disable iff (!rst_n) foe_mon_stat.out_of_range);

  // agreement check of a refined word
  foe_check_agreed: cover property (@(posedge clk) disable iff (!rst_n)
    foe_mon_stat.checked && !foe_mon_stat.disagree);
  foe_check_outvoted: cover property (@(posedge clk) disable iff (!rst_n)
    foe_mon_stat.disagree && !foe_mon_stat.failed);
  foe_check_failed: cover property (@(posedge clk) disable iff (!rst_n) foe_mon_stat.failed);
  foe_check_erased: cover property (@(posedge clk) disable iff (!rst_n)
    sof_in && foe_xin_hdr.first_after_lock && foe_failed_q);

  // monitor events
  slip_corrected: cover property (@(posedge clk) disable iff (!rst_n) mon_regs_event[IRQ_SLIP]);
  segment_erased: cover property (@(posedge clk) disable iff (!rst_n) |slip_mon_stat.seg_erased);
  lock_flag_erased: cover property (@(posedge clk) disable iff (!rst_n)
    slip_xout_side.valid && !slip_xout_side.last && lock_at_write);
  pilot_failed: cover property (@(posedge clk) disable iff (!rst_n) mon_regs_event[IRQ_PILOT_FAIL]);
  c_saturated: cover property (@(posedge clk) disable iff (!rst_n) mon_regs_event[IRQ_C_SAT]);
  skew_saturated: cover property (@(posedge clk) disable iff (!rst_n) mon_regs_event[IRQ_SKEW_SAT]);
  llr_clipped: cover property (@(posedge clk) disable iff (!rst_n) mon_regs_event[IRQ_LLR_CLIP]);

  // run-time modes carried to the demapper
  format_qpsk: cover property (@(posedge clk) disable iff (!rst_n)
    sf_out && skew_demap_hdr.cfg.fmt == FMT_QPSK);
  format_qam16: cover property (@(posedge clk) disable iff (!rst_n)
    sf_out && skew_demap_hdr.cfg.fmt == FMT_QAM16);
  format_qam64: cover property (@(posedge clk) disable iff (!rst_n)
    sf_out && skew_demap_hdr.cfg.fmt == FMT_QAM64);
  s_full: cover property (@(posedge clk) disable iff (!rst_n) sf_out && !skew_demap_hdr.cfg.s_half);
  s_half: cover property (@(posedge clk) disable iff (!rst_n) sf_out && skew_demap_hdr.cfg.s_half);
  p_32: cover property (@(posedge clk) disable iff (!rst_n) sf_out && skew_demap_hdr.cfg.p_sel == PSEL_32);
  p_64: cover property (@(posedge clk) disable iff (!rst_n) sf_out && skew_demap_hdr.cfg.p_sel == PSEL_64);
  p_128: cover property (@(posedge clk) disable iff (!rst_n)
    sf_out && skew_demap_hdr.cfg.p_sel == PSEL_128);
  bps_wide: cover property (@(posedge clk) disable iff (!rst_n) sf_out && !skew_demap_hdr.cfg.bps_narrow);
  bps_narrow: cover property (@(posedge clk) disable iff (!rst_n) sf_out && skew_demap_hdr.cfg.bps_narrow);
  bps_phases_32: cover property (@(posedge clk) disable iff (!rst_n) sf_out && !skew_demap_hdr.cfg.bps_b16);
  bps_phases_16: cover property (@(posedge clk) disable iff (!rst_n) sf_out && skew_demap_hdr.cfg.bps_b16);
  pll_joint: cover property (@(posedge clk) disable iff (!rst_n) sf_out && skew_demap_hdr.cfg.pll_joint);

endmodule

bind lds_top lds_cover u_cover (.*);
