module lds_regs_formal
  import lds_pkg::*;
  import lds_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic        [       11:0] paddr,
    input logic        [ DATA_W-1:0] pwdata,
    input logic        [ STRB_W-1:0] pstrb,
    input logic        [        2:0] pprot,
    input logic                      fsync_regs_sf_start,
    input logic                      fsync_regs_locked,
    input fsync_stat_t               fsync_regs_stat,
    input foe_stat_t                 foe_regs_stat,
    input logic        [EVENT_W-1:0] mon_regs_event,
    input logic        [ DATA_W-1:0] mon_regs_rdata
);

  logic [DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t regs_fsync_cfg_active;
  cfg_t regs_fsync_cfg_stamp;
  logic regs_mon_snapshot;
  logic [INDEX_W-1:0] regs_mon_word;
  logic irq;

  lds_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .regs_fsync_cfg_active(regs_fsync_cfg_active),
      .regs_fsync_cfg_stamp(regs_fsync_cfg_stamp),
      .fsync_regs_sf_start(fsync_regs_sf_start),
      .fsync_regs_locked(fsync_regs_locked),
      .fsync_regs_stat(fsync_regs_stat),
      .foe_regs_stat(foe_regs_stat),
      .mon_regs_event(mon_regs_event),
      .mon_regs_rdata(mon_regs_rdata),
      .regs_mon_snapshot(regs_mon_snapshot),
      .regs_mon_word(regs_mon_word),
      .irq(irq)
  );

  // start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // apb master rules: every access phase follows a setup phase with the same request
  logic setup_past_q = 1'b0;
  logic [11:0] paddr_past_q;
  logic pwrite_past_q;
  logic [DATA_W-1:0] pwdata_past_q;
  logic [STRB_W-1:0] pstrb_past_q;

  always_ff @(posedge clk) begin
    setup_past_q  <= psel && !penable;
    paddr_past_q  <= paddr;
    pwrite_past_q <= pwrite;
    pwdata_past_q <= pwdata;
    pstrb_past_q  <= pstrb;
  end

  always_comb begin
    if (psel && penable) begin
      assume (setup_past_q);
      assume (paddr == paddr_past_q && pwrite == pwrite_past_q);
      assume (pwdata == pwdata_past_q && pstrb == pstrb_past_q);
    end
  end

  // commit as the interface chapter states it, seen from the ports
  logic commit_write;
  logic rule_apply;

  assign commit_write = psel && penable && pready && pwrite && !pslverr
      && paddr[11:2] == 10'h040 && pstrb[0] && pwdata[0];
  assign rule_apply = u_regs.pending_q && (fsync_regs_sf_start || !fsync_regs_locked);

  // shadow bank captured at the commit, and last-cycle copies
  cfg_t captured_q;
  cfg_t active_past_q;
  logic pending_past_q;
  logic apply_past_q;
  logic commit_past_q;
  logic rst_past_q = 1'b0;

  always_ff @(posedge clk) begin
    if (commit_write) begin
      captured_q <= u_regs.shadow_q;
    end
    active_past_q <= u_regs.active_q;
    pending_past_q <= u_regs.pending_q;
    apply_past_q <= rule_apply;
    commit_past_q <= commit_write;
    rst_past_q <= rst_n;
  end

  logic steady;
  cfg_t stamp_bank;

  always_comb begin
    stamp_bank = regs_fsync_cfg_stamp;
    stamp_bank.iq_load = 1'b0;
    stamp_bank.skew_load = 1'b0;
  end

  assign steady = rst_n && rst_past_q && !first_q;

  // the commit takes the whole captured bank in one cycle and nowhere else
  always_comb begin
    if (steady) begin
      assert (u_regs.apply == rule_apply);
      assert (u_regs.pending_q == (commit_past_q || (pending_past_q && !apply_past_q)));
      if (u_regs.active_q != active_past_q) assert (pending_past_q && !u_regs.pending_q);
      if (!apply_past_q) assert (u_regs.active_q == active_past_q);
      if (apply_past_q) assert (u_regs.active_q == captured_q);
      if (u_regs.pending_q) assert (u_regs.shadow_q == captured_q);
      assert (!u_regs.shadow_q.iq_load && !u_regs.shadow_q.skew_load);
      assert (!u_regs.active_q.iq_load && !u_regs.active_q.skew_load);
      assert (regs_fsync_cfg_active == u_regs.active_q);
      if (u_regs.pending_q)
        assert (stamp_bank == captured_q);
        else assert (stamp_bank == u_regs.active_q);
    end
  end

endmodule
