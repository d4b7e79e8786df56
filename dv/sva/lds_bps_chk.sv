module lds_bps_chk
  import lds_pkg::*;
  import lds_bps_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input lane_ctl_t                  pll_bps_ctl,
    input sf_tag_t                    pll_bps_tag,
    input lane_ctl_t                  pll_bps_next_ctl,
    input cfg_t                       pll_bps_next_cfg,
    input lane_ctl_t                  bps_slip_ctl,
    input sf_tag_t                    bps_slip_tag,
    input lane_ctl_t                  bps_slip_next_ctl,
    input cfg_t                       bps_slip_next_cfg,
    input lane_cmd_t [CMD_GROUPS-1:0] lane_cmd,
    input logic      [           1:0] produce,
    input logic      [           1:0] drop
);

  localparam int unsigned IDLE_MIN = S_MAX / 2;
  localparam int unsigned IDLE_W = $clog2(IDLE_MIN + 1);

  // input history for the latency check
  lane_ctl_t [LATENCY:1] history_q;
  logic [LATENCY:0] filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      filled_q  <= '0;
    end else begin
      history_q <= {history_q[LATENCY-1:1], pll_bps_ctl};
      filled_q  <= {filled_q[LATENCY-1:0], 1'b1};
    end
  end

  // idle gap and window length of the previous superframe
  logic [IDLE_W-1:0] idle_q;
  logic seen_q;
  logic [5:0] last_m_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q   <= '0;
      seen_q   <= 1'b0;
      last_m_q <= '0;
    end else begin
      if (pll_bps_ctl.valid) begin
        idle_q <= '0;
      end else if (idle_q != IDLE_W'(IDLE_MIN)) begin
        idle_q <= idle_q + 1'b1;
      end
      if (pll_bps_ctl.valid && pll_bps_ctl.first) begin
        seen_q   <= 1'b1;
        last_m_q <= pll_bps_tag.hdr.cfg.bps_m;
      end
    end
  end

  fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    filled_q[LATENCY-1] |-> (bps_slip_ctl.valid == history_q[LATENCY].valid) &&
      (!bps_slip_ctl.valid || bps_slip_ctl == history_q[LATENCY]));

  for (genvar group = 0; group < CMD_GROUPS; group++) begin : g_group
    window_ram_port_clash :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(lane_cmd[group].win_we && lane_cmd[group].win_re &&
        lane_cmd[group].win_waddr == lane_cmd[group].win_raddr));
  end

  // the next-cycle ports hold what the control and configuration will be
  input_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) filled_q[0] |-> pll_bps_ctl == $past(
      pll_bps_next_ctl
  ) && (!pll_bps_ctl.first || pll_bps_tag.hdr.cfg == $past(
      pll_bps_next_cfg
  )));

  output_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) filled_q[0] |-> bps_slip_ctl == $past(
      bps_slip_next_ctl
  ) && (!bps_slip_ctl.first || bps_slip_tag.hdr.cfg == $past(
      bps_slip_next_cfg
  )));

  one_bank_out :
  assert property (@(posedge clk) disable iff (!rst_n) !(produce[0] && produce[1]));

  one_bank_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(drop[0] && drop[1]));

  window_change_after_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    pll_bps_ctl.valid && pll_bps_ctl.first && seen_q && pll_bps_tag.hdr.cfg.bps_m != last_m_q |->
      idle_q == IDLE_W'(IDLE_MIN));

  subblock_without_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    pll_bps_ctl.valid && !pll_bps_ctl.last |=> pll_bps_ctl.valid && !pll_bps_ctl.first);

  tag_at_first :
  assert property (@(posedge clk) disable iff (!rst_n) filled_q[LATENCY] && $changed(
      bps_slip_tag
  ) |-> bps_slip_ctl.valid && bps_slip_ctl.first);

endmodule

bind lds_bps lds_bps_chk u_lds_bps_chk (.*);
