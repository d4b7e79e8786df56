module lds_top
  import lds_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      s_axis_tvalid,
    input logic [2*LANES*2*IQ_W-1:0] s_axis_tdata,

    output logic                           m_axis_tvalid,
    output logic [2*LANES*LLR_N*LLR_W-1:0] m_axis_tdata,
    output logic [          2*LANES*2-1:0] m_axis_tuser,
    output logic                           m_axis_tlast,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  // configuration
  cfg_t                                    regs_fsync_cfg_active;
  cfg_t                                    regs_fsync_cfg_stamp;
  logic                                    fsync_regs_sf_start;
  logic                                    fsync_regs_locked;

  // natural order, front end
  nat_t                                    fsync_foe_nat;
  sf_hdr_t                                 fsync_foe_hdr;
  logic                                    fsync_foe_abandon;
  logic                                    fsync_foe_hit;
  logic                                    fsync_foe_locked;
  nat_t                                    foe_xin_nat;
  sf_hdr_t                                 foe_xin_hdr;
  logic                                    foe_xin_abandon;
  head_tap_t                               foe_pll_tap;
  logic signed [               FREQ_W-1:0] foe_pll_correction;
  logic signed [               FREQ_W-1:0] foe_pll_window;

  // lane order
  logic                                    xin_pll_next_buf;
  logic                                    xin_pll_accept;
  lane_ctl_t                               xin_pll_ctl;
  beat_t                                   xin_pll_data;
  sf_tag_t                                 xin_pll_tag;
  tail_t                                   xin_xout_tail;
  angles_t                                 pll_slip_end;
  lock_flags_t                             pll_slip_lock;
  sof_head_t                               pll_xout_head;
  angles_t                                 bps_slip_angle;
  fits_t                                   bps_slip_fit;
  end_wr_t                                 slip_xout_end;
  lane_ctl_t                               pll_bps_ctl;
  lanes_pq_t                               pll_bps_pq;
  sf_tag_t                                 pll_bps_tag;
  lane_ctl_t                               pll_bps_next_ctl;
  cfg_t                                    pll_bps_next_cfg;
  lane_ctl_t                               bps_slip_ctl;
  lanes_pq_t                               bps_slip_pq;
  sf_tag_t                                 bps_slip_tag;
  lane_ctl_t                               bps_slip_next_ctl;
  cfg_t                                    bps_slip_next_cfg;
  lane_ctl_t                               slip_xout_ctl;
  lanes_pq_t                               slip_xout_pq;
  sf_tag_t                                 slip_xout_tag;
  side_wr_t                                slip_xout_side;

  // natural order, back end
  out_t                                    xout_skew_out;
  sf_hdr_t                                 xout_skew_hdr;
  out_t                                    skew_demap_out;
  sf_hdr_t                                 skew_demap_hdr;

  // monitor
  fsync_stat_t                             fsync_mon_stat;
  foe_stat_t                               foe_mon_stat;
  xin_stat_t                               xin_mon_stat;
  pll_stat_t                               pll_mon_stat;
  iq_stat_t                                iq_mon_stat;
  slip_stat_t                              slip_mon_stat;
  xout_stat_t                              xout_mon_stat;
  skew_stat_t                              skew_mon_stat;
  demap_stat_t                             demap_mon_stat;
  logic                                    demap_mon_sf_out;
  logic                                    regs_mon_snapshot;
  logic        [lds_regs_pkg::INDEX_W-1:0] regs_mon_word;
  logic        [lds_regs_pkg::EVENT_W-1:0] mon_regs_event;
  logic        [                     31:0] mon_regs_rdata;

  beat_t                                   s_axis_beat;

  assign s_axis_beat = beat_t'(s_axis_tdata);

  // registers and monitor
  lds_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .regs_fsync_cfg_active(regs_fsync_cfg_active),
      .regs_fsync_cfg_stamp (regs_fsync_cfg_stamp),
      .fsync_regs_sf_start  (fsync_regs_sf_start),
      .fsync_regs_locked    (fsync_regs_locked),
      .fsync_regs_stat      (fsync_mon_stat),
      .foe_regs_stat        (foe_mon_stat),
      .mon_regs_event       (mon_regs_event),
      .mon_regs_rdata       (mon_regs_rdata),
      .regs_mon_snapshot    (regs_mon_snapshot),
      .regs_mon_word        (regs_mon_word),
      .irq                  (irq)
  );

  lds_mon u_mon (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsync_mon_stat   (fsync_mon_stat),
      .foe_mon_stat     (foe_mon_stat),
      .xin_mon_stat     (xin_mon_stat),
      .pll_mon_stat     (pll_mon_stat),
      .iq_mon_stat      (iq_mon_stat),
      .slip_mon_stat    (slip_mon_stat),
      .xout_mon_stat    (xout_mon_stat),
      .skew_mon_stat    (skew_mon_stat),
      .demap_mon_stat   (demap_mon_stat),
      .demap_mon_sf_out (demap_mon_sf_out),
      .regs_mon_snapshot(regs_mon_snapshot),
      .regs_mon_word    (regs_mon_word),
      .mon_regs_event   (mon_regs_event),
      .mon_regs_rdata   (mon_regs_rdata)
  );

  // front end
  lds_fsync u_fsync (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tdata         (s_axis_beat),
      .regs_fsync_cfg_active(regs_fsync_cfg_active),
      .regs_fsync_cfg_stamp (regs_fsync_cfg_stamp),
      .fsync_regs_sf_start  (fsync_regs_sf_start),
      .fsync_regs_locked    (fsync_regs_locked),
      .fsync_foe_nat        (fsync_foe_nat),
      .fsync_foe_hdr        (fsync_foe_hdr),
      .fsync_foe_abandon    (fsync_foe_abandon),
      .fsync_foe_hit        (fsync_foe_hit),
      .fsync_foe_locked     (fsync_foe_locked),
      .fsync_mon_stat       (fsync_mon_stat)
  );

  lds_foe u_foe (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsync_foe_nat     (fsync_foe_nat),
      .fsync_foe_hdr     (fsync_foe_hdr),
      .fsync_foe_abandon (fsync_foe_abandon),
      .fsync_foe_hit     (fsync_foe_hit),
      .fsync_foe_locked  (fsync_foe_locked),
      .foe_xin_nat       (foe_xin_nat),
      .foe_xin_hdr       (foe_xin_hdr),
      .foe_xin_abandon   (foe_xin_abandon),
      .foe_pll_tap       (foe_pll_tap),
      .foe_pll_correction(foe_pll_correction),
      .foe_pll_window    (foe_pll_window),
      .foe_mon_stat      (foe_mon_stat)
  );

  lds_xpose_in u_xpose_in (
      .clk             (clk),
      .rst_n           (rst_n),
      .foe_xin_nat     (foe_xin_nat),
      .foe_xin_hdr     (foe_xin_hdr),
      .foe_xin_abandon (foe_xin_abandon),
      .xin_pll_next_buf(xin_pll_next_buf),
      .xin_pll_accept  (xin_pll_accept),
      .xin_pll_ctl     (xin_pll_ctl),
      .xin_pll_data    (xin_pll_data),
      .xin_pll_tag     (xin_pll_tag),
      .xin_xout_tail   (xin_xout_tail),
      .xin_mon_stat    (xin_mon_stat)
  );

  // lanes
  lds_pll u_pll (
      .clk               (clk),
      .rst_n             (rst_n),
      .foe_pll_tap       (foe_pll_tap),
      .foe_pll_correction(foe_pll_correction),
      .foe_pll_window    (foe_pll_window),
      .xin_pll_next_buf  (xin_pll_next_buf),
      .xin_pll_accept    (xin_pll_accept),
      .xin_pll_ctl       (xin_pll_ctl),
      .xin_pll_data      (xin_pll_data),
      .xin_pll_tag       (xin_pll_tag),
      .pll_bps_ctl       (pll_bps_ctl),
      .pll_bps_pq        (pll_bps_pq),
      .pll_bps_tag       (pll_bps_tag),
      .pll_bps_next_ctl  (pll_bps_next_ctl),
      .pll_bps_next_cfg  (pll_bps_next_cfg),
      .pll_slip_end      (pll_slip_end),
      .pll_slip_lock     (pll_slip_lock),
      .pll_xout_head     (pll_xout_head),
      .pll_mon_stat      (pll_mon_stat),
      .iq_mon_stat       (iq_mon_stat)
  );

  lds_bps u_bps (
      .clk              (clk),
      .rst_n            (rst_n),
      .pll_bps_ctl      (pll_bps_ctl),
      .pll_bps_pq       (pll_bps_pq),
      .pll_bps_tag      (pll_bps_tag),
      .pll_bps_next_ctl (pll_bps_next_ctl),
      .pll_bps_next_cfg (pll_bps_next_cfg),
      .bps_slip_ctl     (bps_slip_ctl),
      .bps_slip_pq      (bps_slip_pq),
      .bps_slip_tag     (bps_slip_tag),
      .bps_slip_angle   (bps_slip_angle),
      .bps_slip_fit     (bps_slip_fit),
      .bps_slip_next_ctl(bps_slip_next_ctl),
      .bps_slip_next_cfg(bps_slip_next_cfg)
  );

  lds_slip u_slip (
      .clk              (clk),
      .rst_n            (rst_n),
      .bps_slip_ctl     (bps_slip_ctl),
      .bps_slip_pq      (bps_slip_pq),
      .bps_slip_tag     (bps_slip_tag),
      .bps_slip_angle   (bps_slip_angle),
      .bps_slip_fit     (bps_slip_fit),
      .pll_slip_end     (pll_slip_end),
      .bps_slip_next_ctl(bps_slip_next_ctl),
      .bps_slip_next_cfg(bps_slip_next_cfg),
      .pll_slip_lock    (pll_slip_lock),
      .slip_xout_ctl    (slip_xout_ctl),
      .slip_xout_pq     (slip_xout_pq),
      .slip_xout_tag    (slip_xout_tag),
      .slip_xout_side   (slip_xout_side),
      .slip_xout_end    (slip_xout_end),
      .slip_mon_stat    (slip_mon_stat)
  );

  // back end
  lds_xpose_out u_xpose_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .slip_xout_ctl (slip_xout_ctl),
      .slip_xout_pq  (slip_xout_pq),
      .slip_xout_tag (slip_xout_tag),
      .slip_xout_side(slip_xout_side),
      .slip_xout_end (slip_xout_end),
      .xin_xout_tail (xin_xout_tail),
      .pll_xout_head (pll_xout_head),
      .xout_skew_out (xout_skew_out),
      .xout_skew_hdr (xout_skew_hdr),
      .xout_mon_stat (xout_mon_stat)
  );

  lds_skew u_skew (
      .clk           (clk),
      .rst_n         (rst_n),
      .xout_skew_out (xout_skew_out),
      .xout_skew_hdr (xout_skew_hdr),
      .skew_demap_out(skew_demap_out),
      .skew_demap_hdr(skew_demap_hdr),
      .skew_mon_stat (skew_mon_stat)
  );

  lds_demap u_demap (
      .clk             (clk),
      .rst_n           (rst_n),
      .skew_demap_out  (skew_demap_out),
      .skew_demap_hdr  (skew_demap_hdr),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .demap_mon_stat  (demap_mon_stat),
      .demap_mon_sf_out(demap_mon_sf_out)
  );

endmodule
