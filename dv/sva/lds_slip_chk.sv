module lds_slip_chk
  import lds_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input lane_ctl_t bps_slip_ctl,
    input lanes_pq_t bps_slip_pq,
    input sf_tag_t   bps_slip_tag,
    input lane_ctl_t bps_slip_next_ctl,
    input cfg_t      bps_slip_next_cfg,
    input lane_ctl_t slip_xout_ctl,
    input lanes_pq_t slip_xout_pq,
    input sf_tag_t   slip_xout_tag,
    input side_wr_t  slip_xout_side,
    input end_wr_t   slip_xout_end,
    input lock_flags_t pll_slip_lock
);

  function automatic logic [SEG_W:0] segments(input cfg_t cfg);
    logic [SYM_W:0] length;
    length = cfg.s_half ? (SYM_W + 1)'(S_MAX / 2) : (SYM_W + 1)'(S_MAX);
    case (cfg.p_sel)
      PSEL_64:  return (SEG_W + 1)'(length >> 6);
      PSEL_128: return (SEG_W + 1)'(length >> 7);
      default:  return (SEG_W + 1)'(length >> 5);
    endcase
  endfunction

  function automatic logic cut_ok(input logic [POLS-1:0][LANES-1:0][SEG_W:0] cut,
                                  input logic [SEG_W:0] limit);
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (cut[pol][lane] > limit) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic started_q;
  logic open_q;
  logic [SEG_W:0] next_seg_q;
  logic out_open;
  logic [SEG_W:0] written;

  assign out_open = slip_xout_ctl.valid && (slip_xout_ctl.first || open_q);
  assign written = (slip_xout_ctl.valid && slip_xout_ctl.first ? '0 : next_seg_q) + (SEG_W + 1)'(slip_xout_side.valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      open_q <= 1'b0;
      next_seg_q <= '0;
    end else begin
      started_q <= 1'b1;
      if (slip_xout_ctl.valid) begin
        open_q <= !slip_xout_ctl.last;
      end
      if (slip_xout_ctl.valid && slip_xout_ctl.first || slip_xout_side.valid) begin
        next_seg_q <= written;
      end
    end
  end

  // The lane command is decoded from the next-cycle ports and leaves a register, which is
  // exact only while these ports lead bps_slip_ctl by one cycle and bps_slip_ctl is zero in
  // the first cycle after reset.
  input_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    started_q |-> bps_slip_ctl == $past(bps_slip_next_ctl) &&
      (!bps_slip_ctl.first || bps_slip_tag.hdr.cfg == $past(bps_slip_next_cfg)));

  idle_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !started_q |-> bps_slip_ctl == '0);

  fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> slip_xout_ctl.valid == $past(
      bps_slip_ctl.valid
  ) && (!slip_xout_ctl.valid || slip_xout_ctl == $past(
      bps_slip_ctl
  ) && slip_xout_pq == $past(
      bps_slip_pq
  )));

  write_inside_superframe :
  assert property (@(posedge clk) disable iff (!rst_n) slip_xout_side.valid |-> out_open);

  write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    slip_xout_side.valid |-> (SEG_W + 1)'(slip_xout_side.seg) == written - 1'b1);

  last_write_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    slip_xout_side.valid |-> slip_xout_side.last == (written == segments(
      slip_xout_tag.hdr.cfg
  )));

  cut_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    slip_xout_side.valid && slip_xout_side.last |-> cut_ok(slip_xout_side.cut, segments(
      slip_xout_tag.hdr.cfg
  )));

  writes_done_by_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    slip_xout_ctl.valid && slip_xout_ctl.last |-> written == segments(
      slip_xout_tag.hdr.cfg
  ));

  end_write_with_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    slip_xout_end.valid == (slip_xout_ctl.valid && slip_xout_ctl.last));

  // the last lane carries only its lock flag, and lds_xpose_out completes its end check
  end_last_lane_lock_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    slip_xout_end.valid |-> slip_xout_end.fail[0][LANES-1] == pll_slip_lock[0][LANES-1][1] &&
        slip_xout_end.fail[1][LANES-1] == pll_slip_lock[1][LANES-1][1]);

  end_check_failed: cover property (@(posedge clk) disable iff (!rst_n)
    slip_xout_end.valid && |slip_xout_end.fail);

  last_segment_drifted: cover property (@(posedge clk) disable iff (!rst_n)
    slip_xout_end.valid && |slip_xout_end.drift);

endmodule

bind lds_slip lds_slip_chk u_lds_slip_chk (.*);
