module lds_regs_chk
  import lds_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic [10:0] irq_status_q,
    input logic [10:0] irq_enable_q,
    input logic        pending_q,
    input logic        apply,
    input logic        fsync_regs_sf_start,
    input logic        fsync_regs_locked,
    input cfg_t        shadow_q,
    input cfg_t        active_q,
    input cfg_t        regs_fsync_cfg_active,
    input cfg_t        regs_fsync_cfg_stamp
);

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq);

  // apb handshake
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(psel));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )));

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && $past(rst_n) |-> pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  // commit atomicity
  a_apply_pending :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> pending_q);

  a_apply_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply == (pending_q && (fsync_regs_sf_start || !fsync_regs_locked)));

  a_active_only_at_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      apply
  ) && $past(
      rst_n
  ) |-> $stable(
      active_q
  ));

  a_active_change_clears_pending :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      active_q
  ) |-> $past(
      pending_q
  ) && !pending_q);

  a_active_takes_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      apply
  ) && $past(
      rst_n
  ) |-> active_q == $past(
      shadow_q
  ));

  a_shadow_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pending_q
  ) && pending_q && $past(
      rst_n
  ) |-> $stable(
      shadow_q
  ));

  a_active_no_load :
  assert property (@(posedge clk) disable iff (!rst_n) !active_q.iq_load && !active_q.skew_load);

  a_active_out :
  assert property (@(posedge clk) disable iff (!rst_n) regs_fsync_cfg_active == active_q);

  a_stamp_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      {regs_fsync_cfg_stamp.iq_load, regs_fsync_cfg_stamp.skew_load} == 2'b00
      |-> regs_fsync_cfg_stamp == (pending_q ? shadow_q : active_q));

  // interrupt
  a_irq_level :
  assert property (@(posedge clk) irq == |(irq_status_q & irq_enable_q));

endmodule

bind lds_regs lds_regs_chk u_lds_regs_chk (.*);
