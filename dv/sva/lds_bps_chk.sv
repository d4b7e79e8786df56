module lds_bps_chk
  import lds_pkg::*;
  import lds_bps_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input lane_ctl_t       pll_bps_ctl,
    input sf_tag_t         pll_bps_tag,
    input lane_ctl_t       bps_slip_ctl,
    input sf_tag_t         bps_slip_tag,
    input lane_cmd_t       lane_cmd,
    input logic      [1:0] produce,
    input logic      [1:0] drop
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

  window_ram_port_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(lane_cmd.win_we && lane_cmd.win_re && lane_cmd.win_waddr == lane_cmd.win_raddr));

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
