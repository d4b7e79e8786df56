module lds_regs
  import lds_pkg::*;
  import lds_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // byte address, bits 1:0 are ignored
    input  logic [      11:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [DATA_W-1:0] pwdata,
    input  logic [STRB_W-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection type is accepted and ignored
    input  logic [       2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DATA_W-1:0] prdata,
    output logic              pready,
    output logic              pslverr,

    output cfg_t regs_fsync_cfg_active,
    output cfg_t regs_fsync_cfg_stamp,
    input  logic fsync_regs_sf_start,
    input  logic fsync_regs_locked,

    /* verilator lint_off UNUSEDSIGNAL */
    // only the sync state, the word and the range flag are read back here
    input  fsync_stat_t               fsync_regs_stat,
    input  foe_stat_t                 foe_regs_stat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [EVENT_W-1:0] mon_regs_event,
    input  logic        [ DATA_W-1:0] mon_regs_rdata,
    output logic                      regs_mon_snapshot,
    output logic        [INDEX_W-1:0] regs_mon_word,
    output logic                      irq
);

  typedef logic [POLS*2*SKEW_TAPS-1:0][TAP_W-1:0] tap_flat_t;

  // bank reset values
  function automatic cfg_t bank_reset();
    cfg_t cfg;
    cfg = '0;
    cfg.fmt = FMT_QAM16;
    cfg.p_sel = PSEL_64;
    cfg.seed = 15'h7FFF;
    cfg.sync_k = 4'd4;
    cfg.sync_l = 4'd8;
    cfg.hunt_thr = 8'd104;
    cfg.check_thr = 8'd96;
    cfg.foe_track = 1'b1;
    cfg.foe_shift = 4'd4;
    cfg.pll_kp = 4'd4;
    cfg.pll_ki = 4'd10;
    cfg.bps_m = 6'd32;
    cfg.iq_mu = 4'd8;
    for (int pol = 0; pol < POLS; pol++) begin
      cfg.iq_c[pol][0] = 16'h4000;
      cfg.iq_c[pol][3] = 16'h4000;
      for (int dim = 0; dim < 2; dim++) begin
        cfg.skew_taps[pol][dim][SKEW_TAPS/2] = 12'd1024;
      end
    end
    cfg.skew_mu = 4'd10;
    cfg.llr_scale = 8'd64;
    cfg.noise_default = 16'h0400;
    return cfg;
  endfunction

  function automatic logic bank_hit(input logic [INDEX_W-1:0] index);
    return (index >= WORD_FRAME && index <= WORD_IQ)
        || (index >= WORD_C_X0 && index <= WORD_DEMAP)
        || (index >= WORD_TAP && index < WORD_TAP + INDEX_W'(TAP_WORDS));
  endfunction

  // bank word read
  /* verilator lint_off UNUSEDSIGNAL */
  // the load bits have no register
  function automatic logic [DATA_W-1:0] bank_word(input cfg_t cfg, input logic [INDEX_W-1:0] index);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [DATA_W-1:0] word;
    tap_flat_t taps;
    word = '0;
    taps = cfg.skew_taps;
    case (index)
      WORD_FRAME: begin
        word[1:0] = cfg.fmt;
        word[4]   = cfg.s_half;
        word[9:8] = cfg.p_sel;
      end
      WORD_SEED:  word[LFSR_W-1:0] = cfg.seed;
      WORD_SYNC:  word[23:0] = {cfg.check_thr, cfg.hunt_thr, cfg.sync_l, cfg.sync_k};
      WORD_FOE: begin
        word[0]   = cfg.foe_track;
        word[7:4] = cfg.foe_shift;
      end
      WORD_PLL: begin
        word[3:0]  = cfg.pll_kp;
        word[11:8] = cfg.pll_ki;
        word[16]   = cfg.pll_joint;
      end
      WORD_BPS: begin
        word[5:0] = cfg.bps_m;
        word[8]   = cfg.bps_b16;
        word[9]   = cfg.bps_narrow;
      end
      WORD_IQ: begin
        word[3:0] = cfg.iq_mu;
        word[9:8] = cfg.iq_freeze;
      end
      WORD_C_X0:  word = {cfg.iq_c[0][1], cfg.iq_c[0][0]};
      WORD_C_X1:  word = {cfg.iq_c[0][3], cfg.iq_c[0][2]};
      WORD_C_Y0:  word = {cfg.iq_c[1][1], cfg.iq_c[1][0]};
      WORD_C_Y1:  word = {cfg.iq_c[1][3], cfg.iq_c[1][2]};
      WORD_SKEW: begin
        word[3:0] = cfg.skew_mu;
        word[8]   = cfg.skew_freeze;
      end
      WORD_DEMAP: word = {cfg.noise_default, 8'd0, cfg.llr_scale};
      default: begin
        for (int pair = 0; pair < TAP_WORDS; pair++) begin
          if (index == WORD_TAP + INDEX_W'(pair)) begin
            word[TAP_W-1:0] = taps[2*pair];
            word[16+:TAP_W] = taps[2*pair+1];
          end
        end
      end
    endcase
    return word;
  endfunction

  // bank word write
  function automatic cfg_t bank_write(input cfg_t cfg_old, input logic [INDEX_W-1:0] index,
                                      input logic [DATA_W-1:0] word);
    cfg_t cfg;
    tap_flat_t taps;
    cfg  = cfg_old;
    taps = cfg_old.skew_taps;
    case (index)
      WORD_FRAME: begin
        cfg.fmt = fmt_e'(word[1:0]);
        cfg.s_half = word[4];
        cfg.p_sel = p_sel_e'(word[9:8]);
      end
      WORD_SEED: cfg.seed = word[LFSR_W-1:0];
      WORD_SYNC: {cfg.check_thr, cfg.hunt_thr, cfg.sync_l, cfg.sync_k} = word[23:0];
      WORD_FOE: begin
        cfg.foe_track = word[0];
        cfg.foe_shift = word[7:4];
      end
      WORD_PLL: begin
        cfg.pll_kp = word[3:0];
        cfg.pll_ki = word[11:8];
        cfg.pll_joint = word[16];
      end
      WORD_BPS: begin
        cfg.bps_m = word[5:0];
        cfg.bps_b16 = word[8];
        cfg.bps_narrow = word[9];
      end
      WORD_IQ: begin
        cfg.iq_mu = word[3:0];
        cfg.iq_freeze = word[9:8];
      end
      WORD_C_X0: {cfg.iq_c[0][1], cfg.iq_c[0][0]} = word;
      WORD_C_X1: {cfg.iq_c[0][3], cfg.iq_c[0][2]} = word;
      WORD_C_Y0: {cfg.iq_c[1][1], cfg.iq_c[1][0]} = word;
      WORD_C_Y1: {cfg.iq_c[1][3], cfg.iq_c[1][2]} = word;
      WORD_SKEW: begin
        cfg.skew_mu = word[3:0];
        cfg.skew_freeze = word[8];
      end
      WORD_DEMAP: begin
        cfg.llr_scale = word[7:0];
        cfg.noise_default = word[31:16];
      end
      default: begin
        for (int pair = 0; pair < TAP_WORDS; pair++) begin
          if (index == WORD_TAP + INDEX_W'(pair)) begin
            taps[2*pair]   = word[TAP_W-1:0];
            taps[2*pair+1] = word[16+:TAP_W];
          end
        end
        cfg.skew_taps = taps;
      end
    endcase
    return cfg;
  endfunction

  // refused field values
  /* verilator lint_off UNUSEDSIGNAL */
  // only fields with refused values are looked at
  function automatic logic bank_refused(input logic [INDEX_W-1:0] index,
                                        input logic [DATA_W-1:0] word);
    /* verilator lint_on UNUSEDSIGNAL */
    logic refused;
    refused = 1'b0;
    case (index)
      WORD_FRAME: refused = (word[1:0] == 2'd3) || (word[9:8] == 2'd3);
      WORD_SEED: refused = (word[LFSR_W-1:0] == '0);
      WORD_SYNC: refused = (word[3:0] == 4'd0) || (word[7:4] == 4'd0);
      WORD_BPS: refused = word[0] || (word[5:0] < 6'd16) || (word[5:0] > 6'd48);
      default: refused = 1'b0;
    endcase
    return refused;
  endfunction

  function automatic logic [DATA_W-1:0] strobe_mask(input logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] mask;
    for (int lane = 0; lane < STRB_W; lane++) begin
      mask[8*lane+:8] = {8{strobe[lane]}};
    end
    return mask;
  endfunction

  // ready and request capture
  logic                   ready_q;
  logic                   req_write_q;
  logic [WORD_ADDR_W-1:0] req_addr_q;
  logic [     DATA_W-1:0] req_data_q;
  logic [     STRB_W-1:0] req_strb_q;
  logic                   setup;

  assign setup = psel && !penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (!ready_q) begin
      ready_q <= 1'b1;
    end
  end

  // the request is taken in the setup phase, so no path runs from an apb input to prdata or pslverr
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_write_q <= 1'b0;
      req_addr_q  <= '0;
      req_data_q  <= '0;
      req_strb_q  <= '0;
    end else if (setup) begin
      req_write_q <= pwrite;
      req_addr_q  <= paddr[11:2];
      req_data_q  <= pwdata;
      req_strb_q  <= pstrb;
    end
  end

  // address decode
  logic [        3:0] req_page;
  logic [INDEX_W-1:0] req_index;
  logic               access;
  logic               acc_write;
  logic               in_shadow;
  logic               in_active;
  logic               in_ident;
  logic               in_control;
  logic               in_mon;
  logic               is_commit;
  logic               is_irq_status;
  logic               is_irq_enable;
  logic               is_snapshot;
  logic               read_only;
  logic               mapped;

  assign req_page = req_addr_q[WORD_ADDR_W-1:INDEX_W];
  assign req_index = req_addr_q[INDEX_W-1:0];
  assign access = psel && penable && ready_q;
  assign acc_write = access && req_write_q;

  assign in_shadow = (req_page == PAGE_SHADOW) && bank_hit(req_index);
  assign in_active = (req_page == PAGE_ACTIVE) && bank_hit(req_index);
  assign in_ident = (req_page == PAGE_SHADOW) && (req_index == WORD_ID || req_index == WORD_BUILD);
  assign in_control = (req_page == PAGE_CONTROL) && (req_index <= WORD_FOE_WORD);
  assign in_mon = (req_page == PAGE_CONTROL)
      && ((req_index >= WORD_C_READ && req_index < WORD_C_READ + INDEX_W'(C_WORDS))
       || (req_index >= WORD_TAP_READ && req_index < WORD_TAP_READ + INDEX_W'(TAP_WORDS))
       || (req_index >= WORD_COUNTER));
  assign is_commit = (req_page == PAGE_CONTROL) && (req_index == WORD_COMMIT);
  assign is_irq_status = (req_page == PAGE_CONTROL) && (req_index == WORD_IRQ_STATUS);
  assign is_irq_enable = (req_page == PAGE_CONTROL) && (req_index == WORD_IRQ_ENABLE);
  assign is_snapshot = (req_page == PAGE_CONTROL) && (req_index == WORD_SNAPSHOT);
  assign mapped = in_shadow || in_active || in_ident || in_control || in_mon;
  assign read_only = in_active || in_ident || in_mon
      || (in_control && !is_commit && !is_irq_status && !is_irq_enable && !is_snapshot);

  // banks and commit state
  cfg_t shadow_q;
  cfg_t active_q;
  logic pending_q;
  logic [1:0] pending_load_q;
  logic [1:0] armed_load_q;
  logic commit_applied_q;
  logic apply;

  // shadow write
  logic [DATA_W-1:0] shadow_old;
  logic [DATA_W-1:0] shadow_merged;
  logic [DATA_W-1:0] req_mask;
  logic shadow_refused;
  logic shadow_write;

  assign req_mask = strobe_mask(req_strb_q);
  assign shadow_old = bank_word(shadow_q, req_index);
  assign shadow_merged = (shadow_old & ~req_mask) | (req_data_q & req_mask);
  assign shadow_refused = pending_q || bank_refused(req_index, shadow_merged);
  assign shadow_write = acc_write && in_shadow && !shadow_refused;

  // commit request
  logic commit_request;
  logic commit_refused;
  logic commit_accept;

  assign commit_request = acc_write && is_commit && req_strb_q[0] && req_data_q[0];
  assign commit_refused = commit_request && pending_q;
  assign commit_accept = commit_request && !pending_q;
  assign apply = pending_q && (fsync_regs_sf_start || !fsync_regs_locked);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= bank_reset();
    end else if (shadow_write) begin
      shadow_q <= bank_write(shadow_q, req_index, shadow_merged);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= bank_reset();
    end else if (apply) begin
      active_q <= shadow_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_load_q <= '0;
    end else if (commit_accept || apply) begin
      pending_q <= commit_accept;
      pending_load_q <= commit_accept ? req_data_q[2:1] : 2'b00;
    end
  end

  // a load waits for the first superframe start at or after the apply, which may be the
  // apply cycle itself
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_load_q <= '0;
    end else if (fsync_regs_sf_start) begin
      armed_load_q <= '0;
    end else if (apply) begin
      armed_load_q <= armed_load_q | pending_load_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_applied_q <= 1'b0;
    end else if (apply || commit_applied_q) begin
      commit_applied_q <= apply;
    end
  end

  // configuration out
  logic [1:0] stamp_load;

  assign stamp_load = armed_load_q | (pending_q ? pending_load_q : 2'b00);

  always_comb begin
    regs_fsync_cfg_active = active_q;
    regs_fsync_cfg_stamp = pending_q ? shadow_q : active_q;
    regs_fsync_cfg_stamp.iq_load = stamp_load[0];
    regs_fsync_cfg_stamp.skew_load = stamp_load[1];
  end

  // sticky status and interrupt
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_clear_q;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic             irq_enable_write;

  always_comb begin
    irq_set = IRQ_W'(mon_regs_event);
    irq_set[IRQ_COMMIT] = commit_applied_q;
  end
  assign irq_clear = (acc_write && is_irq_status) ? req_data_q[IRQ_W-1:0] & req_mask[IRQ_W-1:0] : '0;
  assign irq_enable_write = acc_write && is_irq_enable;

  // the clear is held back one cycle to meet events of the write cycle, which arrive one
  // cycle late through the lds_mon input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_clear_q <= '0;
    end else if (|irq_clear || |irq_clear_q) begin
      irq_clear_q <= irq_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (|irq_set || |irq_clear_q) begin
      irq_status_q <= (irq_status_q & ~irq_clear_q) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= (irq_enable_q & ~req_mask[IRQ_W-1:0]) | (req_data_q[IRQ_W-1:0] & req_mask[IRQ_W-1:0]);
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // status inputs
  sync_state_e              sync_state_q;
  logic                     foe_range_q;
  logic        [FREQ_W-1:0] foe_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_state_q <= SYNC_HUNT;
      foe_range_q  <= 1'b0;
      foe_word_q   <= '0;
    end else begin
      sync_state_q <= fsync_regs_stat.state;
      foe_range_q  <= foe_regs_stat.out_of_range;
      foe_word_q   <= foe_regs_stat.word;
    end
  end

  // snapshot request to lds_mon
  assign regs_mon_snapshot = acc_write && is_snapshot && req_strb_q[0] && req_data_q[0];
  assign regs_mon_word = req_index;

  // read data
  logic [DATA_W-1:0] read_word;

  always_comb begin
    read_word = '0;
    if (in_shadow) begin
      read_word = shadow_old;
    end else if (in_active) begin
      read_word = bank_word(active_q, req_index);
    end else if (in_mon) begin
      read_word = mon_regs_rdata;
    end else if (in_ident) begin
      read_word = (req_index == WORD_ID) ? ID_VALUE : {16'(S_MAX), 16'(LANES)};
    end else if (in_control) begin
      case (req_index)
        WORD_COMMIT: read_word[0] = pending_q;
        WORD_STATUS: read_word[3:0] = {foe_range_q, pending_q, sync_state_q};
        WORD_IRQ_STATUS: read_word[IRQ_W-1:0] = irq_status_q;
        WORD_IRQ_ENABLE: read_word[IRQ_W-1:0] = irq_enable_q;
        WORD_FOE_WORD: read_word[FREQ_W-1:0] = foe_word_q;
        default: read_word = '0;
      endcase
    end
  end

  // response
  logic error;

  assign error = !mapped
      || (req_write_q && read_only)
      || (req_write_q && in_shadow && shadow_refused)
      || commit_refused;

  assign pready = ready_q;
  assign pslverr = access && error;
  assign prdata = (access && !req_write_q) ? read_word : '0;

endmodule
