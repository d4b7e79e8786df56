module tb;

  import lds_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned NCOUNT = 26;
  localparam int unsigned NPLAIN = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // apb
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // framing and stats
  logic sf_start = 1'b0;
  logic locked = 1'b0;
  fsync_stat_t fsync_stat = '0;
  foe_stat_t foe_stat = '0;
  xin_stat_t xin_stat = '0;
  pll_stat_t pll_stat = '0;
  iq_stat_t iq_stat = '0;
  slip_stat_t slip_stat = '0;
  xout_stat_t xout_stat = '0;
  skew_stat_t skew_stat = '0;
  demap_stat_t demap_stat = '0;
  logic sf_out = 1'b0;

  cfg_t cfg_active;
  cfg_t cfg_stamp;
  logic irq;

  logic snapshot;
  logic [5:0] mon_word;
  logic [9:0] mon_event;
  logic [31:0] mon_rdata;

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
      .regs_fsync_cfg_active(cfg_active),
      .regs_fsync_cfg_stamp(cfg_stamp),
      .fsync_regs_sf_start(sf_start),
      .fsync_regs_locked(locked),
      .fsync_regs_stat(fsync_stat),
      .foe_regs_stat(foe_stat),
      .mon_regs_event(mon_event),
      .mon_regs_rdata(mon_rdata),
      .regs_mon_snapshot(snapshot),
      .regs_mon_word(mon_word),
      .irq(irq)
  );

  lds_mon u_mon (
      .clk(clk),
      .rst_n(rst_n),
      .fsync_mon_stat(fsync_stat),
      .foe_mon_stat(foe_stat),
      .xin_mon_stat(xin_stat),
      .pll_mon_stat(pll_stat),
      .iq_mon_stat(iq_stat),
      .slip_mon_stat(slip_stat),
      .xout_mon_stat(xout_stat),
      .skew_mon_stat(skew_stat),
      .demap_mon_stat(demap_stat),
      .demap_mon_sf_out(sf_out),
      .regs_mon_snapshot(snapshot),
      .regs_mon_word(mon_word),
      .mon_regs_event(mon_event),
      .mon_regs_rdata(mon_rdata)
  );

  // reference model state
  logic [31:0] m_shadow[64];
  logic [31:0] m_active[64];
  bit m_ready;
  bit m_pending;
  bit [1:0] m_pload;
  bit [1:0] m_armed;
  bit m_applied_q;
  bit [10:0] m_status;
  bit [10:0] m_enable;
  bit [10:0] m_clear_q;
  bit [9:0] m_event_q;
  bit m_snap_q;
  longint unsigned m_inc_q[NCOUNT];
  longint unsigned m_live[NCOUNT];
  longint unsigned m_snap[NCOUNT];
  bit [1:0] m_state_q;
  bit m_range_q;
  bit [17:0] m_foe_q;
  bit [15:0] m_c_q[8];
  bit [11:0] m_tap_q[28];

  logic seen_pslverr;
  logic [31:0] seen_prdata;
  int errors = 0;
  int cycles = 0;
  int seed = 1;
  bit traffic = 0;
  bit framing = 0;

  // scenarios seen
  int cov_commit_locked = 0;
  int cov_commit_unlocked = 0;
  int cov_load_stamp = 0;
  int cov_w1c_collide = 0;
  int cov_snap_event = 0;
  int cov_refused = 0;
  int cov_unmapped = 0;
  int cov_pending_write = 0;
  int cov_saturated = 0;
  int cov_reads = 0;

  function automatic void fail(input string text);
    $display("FAIL %0t %s", $time, text);
    errors++;
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endfunction

  // register map of the interface chapter
  function automatic bit shadow_word(input int index);
    return (index >= 4 && index <= 10) || (index >= 12 && index <= 17) || (index >= 32 && index <= 45);
  endfunction

  function automatic logic [31:0] field_mask(input int index);
    case (index)
      4: return 32'h0000_0313;
      5: return 32'h0000_7FFF;
      6: return 32'h00FF_FFFF;
      7: return 32'h0000_00F1;
      8: return 32'h0001_0F0F;
      9: return 32'h0000_033F;
      10: return 32'h0000_030F;
      12, 13, 14, 15: return 32'hFFFF_FFFF;
      16: return 32'h0000_010F;
      17: return 32'hFFFF_00FF;
      default: return 32'h0FFF_0FFF;
    endcase
  endfunction

  function automatic bit field_refused(input int index, input logic [31:0] word);
    int m;
    m = int'(word[5:0]);
    case (index)
      4: return word[1:0] == 2'd3 || word[9:8] == 2'd3;
      5: return word[14:0] == 0;
      6: return word[3:0] == 0 || word[7:4] == 0;
      9: return (m % 2) == 1 || m < 16 || m > 48;
      default: return 0;
    endcase
  endfunction

  function automatic void bank_init();
    foreach (m_shadow[i]) m_shadow[i] = '0;
    m_shadow[4]  = 32'h0000_0101;
    m_shadow[5]  = 32'h0000_7FFF;
    m_shadow[6]  = {8'd0, 8'd96, 8'd104, 4'd8, 4'd4};
    m_shadow[7]  = 32'h0000_0041;
    m_shadow[8]  = 32'h0000_0A04;
    m_shadow[9]  = 32'd32;
    m_shadow[10] = 32'd8;
    m_shadow[12] = 32'h0000_4000;
    m_shadow[13] = 32'h4000_0000;
    m_shadow[14] = 32'h0000_4000;
    m_shadow[15] = 32'h4000_0000;
    m_shadow[16] = 32'd10;
    m_shadow[17] = 32'h0400_0040;
    for (int t = 0; t < 28; t++) begin
      if (t % 7 == 3) begin
        if (t % 2 == 0) m_shadow[32+t/2][11:0] = 12'd1024;
        else m_shadow[32+t/2][27:16] = 12'd1024;
      end
    end
    foreach (m_active[i]) m_active[i] = m_shadow[i];
  endfunction

  // words to the configuration struct
  function automatic cfg_t to_cfg(input logic [31:0] bank[64], input bit load_c,
                                  input bit load_skew);
    cfg_t cfg;
    cfg = '0;
    cfg.fmt = fmt_e'(bank[4][1:0]);
    cfg.s_half = bank[4][4];
    cfg.p_sel = p_sel_e'(bank[4][9:8]);
    cfg.seed = bank[5][14:0];
    cfg.sync_k = bank[6][3:0];
    cfg.sync_l = bank[6][7:4];
    cfg.hunt_thr = bank[6][15:8];
    cfg.check_thr = bank[6][23:16];
    cfg.foe_track = bank[7][0];
    cfg.foe_shift = bank[7][7:4];
    cfg.pll_kp = bank[8][3:0];
    cfg.pll_ki = bank[8][11:8];
    cfg.pll_joint = bank[8][16];
    cfg.bps_m = bank[9][5:0];
    cfg.bps_b16 = bank[9][8];
    cfg.bps_narrow = bank[9][9];
    cfg.iq_mu = bank[10][3:0];
    cfg.iq_freeze[0] = bank[10][8];
    cfg.iq_freeze[1] = bank[10][9];
    cfg.iq_load = load_c;
    for (int pol = 0; pol < 2; pol++) begin
      cfg.iq_c[pol][0] = bank[12+2*pol][15:0];
      cfg.iq_c[pol][1] = bank[12+2*pol][31:16];
      cfg.iq_c[pol][2] = bank[13+2*pol][15:0];
      cfg.iq_c[pol][3] = bank[13+2*pol][31:16];
    end
    cfg.skew_mu = bank[16][3:0];
    cfg.skew_freeze = bank[16][8];
    cfg.skew_load = load_skew;
    for (int t = 0; t < 28; t++) begin
      cfg.skew_taps[t/14][(t/7)%2][t%7] = (t % 2 == 0) ? bank[32+t/2][11:0] : bank[32+t/2][27:16];
    end
    cfg.llr_scale = bank[17][7:0];
    cfg.noise_default = bank[17][31:16];
    return cfg;
  endfunction

  function automatic logic [31:0] strobe_bits(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic longint unsigned count_max(input int index);
    return (index < NPLAIN) ? 64'hFFFF_FFFF : 64'hFFFF_FFFF_FFFF;
  endfunction

  // decode of one access: error and read data
  function automatic void model_access(input logic [11:0] addr, input bit write,
                                       input logic [31:0] data, input logic [3:0] strb,
                                       output bit err, output logic [31:0] rdata);
    int page;
    int index;
    logic [31:0] merged;
    page  = int'(addr[11:8]);
    index = int'(addr[7:2]);
    err   = 0;
    rdata = '0;
    if (page == 0 && index == 0) begin
      rdata = 32'h4C44_5331;
      err   = write;
    end else if (page == 0 && index == 1) begin
      rdata = {16'(S_MAX), 16'(LANES)};
      err   = write;
    end else if (page == 0 && shadow_word(index)) begin
      rdata = m_shadow[index];
      merged = ((m_shadow[index] & ~strobe_bits(strb)) | (data & strobe_bits(strb))) &
          field_mask(index);
      err = write && (m_pending || field_refused(index, merged));
    end else if (page == 2 && shadow_word(index)) begin
      rdata = m_active[index];
      err   = write;
    end else if (page == 1) begin
      case (index)
        0: begin
          rdata = {31'd0, m_pending};
          err   = write && strb[0] && data[0] && m_pending;
        end
        1: begin
          rdata = {28'd0, m_range_q, m_pending, m_state_q};
          err   = write;
        end
        2: rdata = {21'd0, m_status};
        3: rdata = {21'd0, m_enable};
        4: rdata = '0;
        5: begin
          rdata = {14'd0, m_foe_q};
          err   = write;
        end
        8, 9, 10, 11: begin
          rdata = {m_c_q[2*(index-8)+1], m_c_q[2*(index-8)]};
          err   = write;
        end
        default: begin
          if (index >= 16 && index <= 29) begin
            rdata = {4'd0, m_tap_q[2*(index-16)+1], 4'd0, m_tap_q[2*(index-16)]};
            err   = write;
          end else if (index >= 32 && index < 32 + NPLAIN) begin
            rdata = 32'(m_snap[index-32]);
            err   = write;
          end else if (index >= 32 + NPLAIN) begin
            rdata = ((index - 32 - NPLAIN) % 2 == 0) ? 32'(m_snap[NPLAIN+(index-32-NPLAIN)/2])
                : 32'(m_snap[NPLAIN+(index-32-NPLAIN)/2] >> 32);
            err = write;
          end else begin
            err = 1;
          end
        end
      endcase
    end else begin
      err = 1;
    end
    if (err) rdata = '0;
  endfunction

  // monitor increments and events of the unit chapter
  function automatic void stat_increments(output longint unsigned inc[NCOUNT],
                                          output bit [9:0] event_now);
    inc[0] = xin_stat.sf_written;
    inc[1] = xin_stat.sf_dropped;
    inc[2] = xin_stat.sf_abandoned;
    inc[3] = sf_out;
    inc[4] = fsync_stat.lock_gained;
    inc[5] = fsync_stat.lock_lost;
    inc[6] = fsync_stat.sb_miss;
    inc[7] = demap_stat.sf_done;
    inc[8] = slip_stat.slips[0];
    inc[9] = slip_stat.slips[1];
    inc[10] = slip_stat.pilot_fail[0];
    inc[11] = slip_stat.pilot_fail[1];
    inc[12] = longint'(slip_stat.seg_erased[0]) + longint'(slip_stat.seg_erased[1]) +
        longint'(xout_stat.end_fail[0]) + longint'(xout_stat.end_fail[1]);
    inc[13] = demap_stat.pilot_bit_err[0];
    inc[14] = demap_stat.pilot_bit_err[1];
    inc[15] = longint'(demap_stat.llr_clip[0]) + longint'(demap_stat.llr_clip[1]);
    inc[16] = longint'(iq_stat.sat[0]) + longint'(iq_stat.sat[1]);
    inc[17] = longint'(skew_stat.sat[0]) + longint'(skew_stat.sat[1]);
    inc[18] = pll_stat.valid ? pll_stat.count[0] : 0;
    inc[19] = pll_stat.valid ? pll_stat.count[1] : 0;
    inc[20] = pll_stat.valid ? pll_stat.err_sq[0] : 0;
    inc[21] = pll_stat.valid ? pll_stat.err_sq[1] : 0;
    inc[22] = demap_stat.evm_err[0];
    inc[23] = demap_stat.evm_err[1];
    inc[24] = demap_stat.evm_ref[0];
    inc[25] = demap_stat.evm_ref[1];
    event_now = '0;
    event_now[0] = fsync_stat.lock_gained;
    event_now[1] = fsync_stat.lock_lost;
    event_now[2] = xin_stat.sf_dropped;
    event_now[3] = xin_stat.sf_abandoned;
    event_now[4] = |slip_stat.slips;
    event_now[5] = |slip_stat.pilot_fail;
    event_now[6] = foe_stat.out_of_range;
    event_now[7] = |iq_stat.sat;
    event_now[8] = |skew_stat.sat;
    event_now[9] = |demap_stat.llr_clip;
  endfunction

  function automatic void model_reset();
    bank_init();
    m_ready = 0;
    m_pending = 0;
    m_pload = 0;
    m_armed = 0;
    m_applied_q = 0;
    m_status = 0;
    m_enable = 0;
    m_clear_q = 0;
    m_event_q = 0;
    m_snap_q = 0;
    foreach (m_live[i]) begin
      m_inc_q[i] = 0;
      m_live[i]  = 0;
      m_snap[i]  = 0;
    end
    m_state_q = 0;
    m_range_q = 0;
    m_foe_q   = 0;
    foreach (m_c_q[i]) m_c_q[i] = 0;
    foreach (m_tap_q[i]) m_tap_q[i] = 0;
  endfunction

  // outputs in the current cycle
  function automatic void check_outputs();
    bit err;
    logic [31:0] rdata;
    bit [1:0] load;
    cfg_t expect_stamp;
    if (!rst_n) begin
      if (pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0)
        fail("pready, pslverr or irq high in reset");
      return;
    end
    if (psel && penable) begin
      if (pready !== m_ready) fail($sformatf("pready %b, expected %b", pready, m_ready));
      if (m_ready) begin
        model_access(paddr, pwrite, pwdata, pstrb, err, rdata);
        if (pslverr !== err)
          fail($sformatf(
               "pslverr %b at %s 0x%03h data 0x%08h strb %b, expected %b",
               pslverr,
               pwrite ? "write" : "read",
               paddr,
               pwdata,
               pstrb,
               err
               ));
        if (!pwrite && !err) begin
          cov_reads++;
          if (prdata !== rdata)
            fail($sformatf("read 0x%03h gave 0x%08h, expected 0x%08h", paddr, prdata, rdata));
        end
      end
    end else if (pslverr !== 1'b0) begin
      fail("pslverr outside an access phase");
    end
    if (irq !== |(m_status & m_enable))
      fail($sformatf("irq %b, status 0x%03h enable 0x%03h", irq, m_status, m_enable));
    if (cfg_active !== to_cfg(m_active, 0, 0)) fail("active bank differs");
    load = m_armed | (m_pending ? m_pload : 2'b00);
    if (m_pending) expect_stamp = to_cfg(m_shadow, cfg_stamp.iq_load, cfg_stamp.skew_load);
    else expect_stamp = to_cfg(m_active, cfg_stamp.iq_load, cfg_stamp.skew_load);
    if (cfg_stamp !== expect_stamp) fail("stamp bank differs");
    if (sf_start) begin
      if ({cfg_stamp.skew_load, cfg_stamp.iq_load} !== load)
        fail($sformatf(
             "stamp load bits %b%b, expected %b", cfg_stamp.skew_load, cfg_stamp.iq_load, load));
      if (load != 0) cov_load_stamp++;
    end
  endfunction

  // state update at the clock edge
  function automatic void model_step();
    bit err;
    logic [31:0] rdata;
    logic [31:0] mask;
    bit apply;
    bit access;
    int page;
    int index;
    logic [31:0] n_shadow[64];
    logic [31:0] n_active[64];
    bit n_pending;
    bit [1:0] n_pload;
    bit [1:0] n_armed;
    bit [10:0] n_status;
    bit [10:0] n_enable;
    bit [10:0] n_clear_q;
    bit n_snap_q;
    longint unsigned inc[NCOUNT];
    bit [9:0] event_now;
    longint unsigned sum;

    n_shadow = m_shadow;
    n_active = m_active;
    n_pending = m_pending;
    n_pload = m_pload;
    n_enable = m_enable;
    n_clear_q = '0;
    n_snap_q = 0;

    // commit
    apply = m_pending && (sf_start || !locked);
    if (apply) begin
      n_active  = m_shadow;
      n_pending = 0;
      n_pload   = 0;
      if (locked) cov_commit_locked++;
      else cov_commit_unlocked++;
    end
    if (sf_start) n_armed = 0;
    else if (apply) n_armed = m_armed | m_pload;
    else n_armed = m_armed;

    // status
    if ((m_clear_q & {m_applied_q, m_event_q}) != 0) cov_w1c_collide++;
    n_status = (m_status & ~m_clear_q) | {m_applied_q, m_event_q};

    // access
    access   = psel && penable && m_ready;
    if (access) begin
      model_access(paddr, pwrite, pwdata, pstrb, err, rdata);
      page  = int'(paddr[11:8]);
      index = int'(paddr[7:2]);
      mask  = strobe_bits(pstrb);
      if (err && pwrite && page == 0 && shadow_word(index)) begin
        if (m_pending) cov_pending_write++;
        else cov_refused++;
      end
      if (err && !pwrite) cov_unmapped++;
      if (pwrite && !err) begin
        if (page == 0 && shadow_word(index)) begin
          n_shadow[index] = ((m_shadow[index] & ~mask) | (pwdata & mask)) & field_mask(index);
        end else if (page == 1 && index == 0 && pstrb[0] && pwdata[0]) begin
          n_pending = 1;
          n_pload   = pwdata[2:1];
        end else if (page == 1 && index == 2) begin
          n_clear_q = pwdata[10:0] & mask[10:0];
        end else if (page == 1 && index == 3) begin
          n_enable = (m_enable & ~mask[10:0]) | (pwdata[10:0] & mask[10:0]);
        end else if (page == 1 && index == 4 && pstrb[0] && pwdata[0]) begin
          n_snap_q = 1;
        end
      end
    end

    // counters
    if (m_snap_q) begin
      foreach (m_inc_q[i]) if (m_inc_q[i] != 0) cov_snap_event++;
    end
    foreach (m_live[i]) begin
      if (m_snap_q) begin
        m_snap[i] = m_live[i];
        m_live[i] = m_inc_q[i];
      end else begin
        sum = m_live[i] + m_inc_q[i];
        if (sum > count_max(i)) begin
          sum = count_max(i);
          cov_saturated++;
        end
        m_live[i] = sum;
      end
    end
    stat_increments(inc, event_now);
    m_inc_q   = inc;
    m_event_q = event_now;

    // readback
    m_state_q = fsync_stat.state;
    m_range_q = foe_stat.out_of_range;
    m_foe_q   = foe_stat.word;
    for (int pol = 0; pol < 2; pol++) begin
      for (int k = 0; k < 4; k++) m_c_q[4*pol+k] = iq_stat.c[pol][k];
    end
    for (int t = 0; t < 28; t++) m_tap_q[t] = skew_stat.taps[t/14][(t/7)%2][t%7];

    m_shadow = n_shadow;
    m_active = n_active;
    m_pending = n_pending;
    m_pload = n_pload;
    m_armed = n_armed;
    m_applied_q = apply;
    m_status = n_status;
    m_enable = n_enable;
    m_clear_q = n_clear_q;
    m_snap_q = n_snap_q;
    m_ready = 1;
  endfunction

  // random stat traffic
  function automatic logic [47:0] rand48(input int bits);
    logic [63:0] value;
    value = {$urandom, $urandom};
    return 48'(value & ((64'd1 << bits) - 1));
  endfunction

  function automatic void drive_stats();
    int busy;
    busy = $urandom_range(0, 3);
    fsync_stat.state = sync_state_e'($urandom_range(0, 2));
    fsync_stat.lock_gained = ($urandom_range(0, 15) == 0);
    fsync_stat.lock_lost = ($urandom_range(0, 15) == 0);
    fsync_stat.sb_miss = $urandom_range(0, 1);
    fsync_stat.reacquired = $urandom_range(0, 1);
    foe_stat.word = 18'($urandom);
    foe_stat.out_of_range = ($urandom_range(0, 31) == 0);
    foe_stat.update = $urandom_range(0, 1);
    xin_stat = 3'($urandom);
    pll_stat.valid = $urandom_range(0, 1);
    for (int pol = 0; pol < 2; pol++) begin
      pll_stat.err_sq[pol] = rand48(36);
      pll_stat.count[pol] = 16'($urandom);
      slip_stat.slips[pol] = (busy == 0) ? CNT_W'($urandom_range(0, LANES)) : '0;
      slip_stat.pilot_fail[pol] = (busy == 1) ? CNT_W'($urandom_range(0, LANES)) : '0;
      slip_stat.seg_erased[pol] = CNT_W'($urandom_range(0, LANES));
      demap_stat.evm_err[pol] = rand48(30);
      demap_stat.evm_ref[pol] = rand48(30);
      demap_stat.pilot_bit_err[pol] = CNT_W'($urandom_range(0, 2 * LANES));
      demap_stat.llr_clip[pol] = (busy == 2) ? CNT_W'($urandom_range(0, 2 * LANES)) : '0;
      demap_stat.noise_var[pol] = 16'($urandom);
      for (int k = 0; k < 4; k++) iq_stat.c[pol][k] = 16'($urandom);
      for (int dim = 0; dim < 2; dim++) begin
        for (int n = 0; n < SKEW_TAPS; n++) skew_stat.taps[pol][dim][n] = 12'($urandom);
      end
    end
    iq_stat.sat = ($urandom_range(0, 7) == 0) ? 2'($urandom) : 2'b00;
    iq_stat.update = 2'($urandom);
    skew_stat.sat = ($urandom_range(0, 7) == 0) ? 2'($urandom) : 2'b00;
    xout_stat.end_fail = ($urandom_range(0, 3) == 0) ? 2'($urandom) : 2'b00;
    demap_stat.sf_done = ($urandom_range(0, 7) == 0);
    sf_out = ($urandom_range(0, 7) == 0);
  endfunction

  function automatic void quiet_stats();
    fsync_stat = '0;
    foe_stat = '0;
    xin_stat = '0;
    pll_stat = '0;
    iq_stat = '0;
    slip_stat = '0;
    xout_stat = '0;
    skew_stat = '0;
    demap_stat = '0;
    sf_out = 1'b0;
  endfunction

  // the model checks each cycle before the edge and steps at the edge
  always @(negedge clk) begin
    seen_pslverr = pslverr;
    seen_prdata  = prdata;
    check_outputs();
    if (rst_n) model_step();
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "FAIL watchdog after %0d cycles", cycles);
  end

  // random traffic changes just after the edge, directed stimulus after it
  always @(posedge clk) begin
    #1;
    if (traffic) drive_stats();
    if (framing) begin
      if ($urandom_range(0, 199) == 0) locked = !locked;
      sf_start = locked && ($urandom_range(0, 15) == 0);
    end
  end

  task automatic tick();
    @(posedge clk);
    #2;
  endtask

  task automatic idle(input int count);
    repeat (count) tick();
  endtask

  // apb driver
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output bit err, output logic [31:0] rdata);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = 3'($urandom);
    tick();
    penable = 1'b1;
    tick();
    err = seen_pslverr;
    rdata = seen_prdata;
    psel = 1'b0;
    penable = 1'b0;
    pwdata = 32'($urandom);
    paddr = 12'($urandom);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0);
    bit err;
    logic [31:0] rdata;
    apb(1, addr, data, 4'hF, err, rdata);
    if (err !== expect_err)
      fail($sformatf("write 0x%03h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic wr_strb(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
    bit err;
    logic [31:0] rdata;
    apb(1, addr, data, strb, err, rdata);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    apb(0, addr, 32'd0, 4'h0, err, rdata);
  endtask

  task automatic rd_expect_err(input logic [11:0] addr);
    bit err;
    logic [31:0] rdata;
    apb(0, addr, 32'd0, 4'h0, err, rdata);
    if (!err || rdata !== 32'd0)
      fail($sformatf("read 0x%03h: pslverr %b data 0x%08h, expected an error and zero", addr, err, rdata));
  endtask

  localparam logic [11:0] unmapped_list[15] = '{
      12'h008, 12'h00C, 12'h02C, 12'h048, 12'h07C, 12'h0B8, 12'h0FC, 12'h118, 12'h11C, 12'h200, 12'h204,
      12'h22C, 12'h2B8, 12'h300, 12'hFFC};
  localparam logic [11:0] read_only_list[10] = '{
      12'h000, 12'h004, 12'h104, 12'h114, 12'h120, 12'h12C, 12'h140, 12'h174, 12'h210, 12'h244};

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    rd(addr, rdata);
    if (rdata !== value)
      fail($sformatf("read 0x%03h gave 0x%08h, directed value 0x%08h", addr, rdata, value));
  endtask

  task automatic do_reset(input int count);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    #1;
    model_reset();
    check_outputs();
    if (cfg_active !== to_cfg(m_active, 0, 0)) fail("active bank not at reset value in reset");
    idle(count);
    @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // every mapped word at reset, then a sweep of reads over the whole page range
  task automatic test_reset_values();
    logic [31:0] rdata;
    rd_expect(12'h000, 32'h4C44_5331);
    rd_expect(12'h004, {16'(S_MAX), 16'(LANES)});
    rd_expect(12'h010, 32'h0000_0101);
    rd_expect(12'h014, 32'h0000_7FFF);
    rd_expect(12'h018, 32'h0060_6884);
    rd_expect(12'h01C, 32'h0000_0041);
    rd_expect(12'h020, 32'h0000_0A04);
    rd_expect(12'h024, 32'h0000_0020);
    rd_expect(12'h028, 32'h0000_0008);
    rd_expect(12'h030, 32'h0000_4000);
    rd_expect(12'h034, 32'h4000_0000);
    rd_expect(12'h040, 32'h0000_000A);
    rd_expect(12'h044, 32'h0400_0040);
    rd_expect(12'h084, 32'h0400_0000);
    rd_expect(12'h094, 32'h0000_0400);
    rd_expect(12'h0A0, 32'h0400_0000);
    rd_expect(12'h0B0, 32'h0000_0400);
    rd_expect(12'h224, 32'h0000_0020);
    rd_expect(12'h100, 32'h0);
    rd_expect(12'h108, 32'h0);
    rd_expect(12'h10C, 32'h0);
    for (int addr = 0; addr < 12'h300; addr += 4) rd(12'(addr), rdata);
    rd(12'hFFC, rdata);
    rd(12'h801, rdata);
  endtask

  // byte strobes, refused values and read-only writes
  task automatic test_access();
    wr(12'h018, 32'h0000_0000, 1);
    wr(12'h018, 32'h0000_0050, 1);
    wr(12'h018, 32'h0000_0005, 1);
    wr(12'h018, 32'h1234_5678, 0);
    rd_expect(12'h018, 32'h0034_5678);
    wr(12'h010, 32'h0000_0003, 1);
    wr(12'h010, 32'h0000_0300, 1);
    wr(12'h010, 32'hFFFF_FC12, 0);
    rd_expect(12'h010, 32'h0000_0012);
    wr(12'h014, 32'h0000_8000, 1);
    wr(12'h024, 32'd33, 1);
    wr(12'h024, 32'd14, 1);
    wr(12'h024, 32'd50, 1);
    wr(12'h024, 32'd48, 0);
    wr(12'h024, 32'h0000_0310, 0);
    rd_expect(12'h024, 32'h0000_0310);
    wr_strb(12'h030, 32'hAABB_CCDD, 4'b0101);
    rd_expect(12'h030, 32'h00BB_40DD);
    wr_strb(12'h014, 32'h0000_0000, 4'b0010);
    wr_strb(12'h014, 32'h0000_0000, 4'b0011);
    rd_expect(12'h014, 32'h0000_00FF);
    wr_strb(12'h024, 32'h0000_0011, 4'b0000);
    wr(12'h000, 32'h1, 1);
    wr(12'h104, 32'h1, 1);
    wr(12'h114, 32'h1, 1);
    wr(12'h120, 32'h1, 1);
    wr(12'h150, 32'h1, 1);
    wr(12'h180, 32'h1, 1);
    wr(12'h210, 32'h1, 1);
    wr(12'h02C, 32'h1, 1);
    wr(12'h048, 32'h1, 1);
    wr(12'h22C, 32'h1, 1);
    wr(12'h300, 32'h1, 1);
    wr(12'h118, 32'h1, 1);
    wr(12'h110, 32'h0, 0);
    rd_expect(12'h110, 32'h0);

    // every gap of the map and every read-only block, back to back
    foreach (unmapped_list[i]) wr(unmapped_list[i], 32'hFFFF_FFFF, 1);
    foreach (read_only_list[i]) wr(read_only_list[i], 32'h0, 1);
    foreach (unmapped_list[i]) rd_expect_err(unmapped_list[i]);
    rd_expect(12'h004, {16'(S_MAX), 16'(LANES)});
    rd_expect(12'h284, 32'h0400_0000);
    rd_expect(12'h294, 32'h0000_0400);
    rd_expect(12'h2A0, 32'h0400_0000);
    rd_expect(12'h2B0, 32'h0000_0400);
  endtask

  // commits while unlocked, while locked, and the load stamps
  task automatic test_commit();
    int seen;
    locked   = 1'b0;
    sf_start = 1'b0;
    wr(12'h014, 32'h0000_1234);
    rd_expect(12'h214, 32'h0000_7FFF);
    wr(12'h100, 32'h0000_0000);
    rd_expect(12'h100, 32'h0);
    wr(12'h100, 32'h0000_0007);
    rd_expect(12'h214, 32'h0000_1234);
    rd_expect(12'h100, 32'h0);

    // a load waits for the next superframe start, and only that one carries it
    idle(5);
    seen = cov_load_stamp;
    sf_start = 1'b1;
    tick();
    sf_start = 1'b0;
    idle(3);
    sf_start = 1'b1;
    tick();
    sf_start = 1'b0;
    if (cov_load_stamp != seen + 1) fail("unlocked commit load not stamped exactly once");

    // locked: pending until the superframe start, writes refused meanwhile
    locked = 1'b1;
    idle(2);
    wr(12'h014, 32'h0000_0ABC);
    wr(12'h100, 32'h0000_0003);
    rd_expect(12'h100, 32'h1);
    rd_expect(12'h104, 32'h4);
    wr(12'h014, 32'h0000_0111, 1);
    wr(12'h100, 32'h0000_0001, 1);
    wr(12'h100, 32'h0000_0000, 0);
    rd_expect(12'h214, 32'h0000_1234);
    seen = cov_load_stamp;
    sf_start = 1'b1;
    tick();
    sf_start = 1'b0;
    idle(2);
    rd_expect(12'h214, 32'h0000_0ABC);
    rd_expect(12'h100, 32'h0);
    sf_start = 1'b1;
    tick();
    sf_start = 1'b0;
    if (cov_load_stamp != seen + 1) fail("locked commit load not stamped exactly once");

    // shadow write refused in the apply cycle
    wr(12'h100, 32'h0000_0001);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h014;
    pwdata = 32'h0000_0055;
    pstrb  = 4'hF;
    tick();
    penable  = 1'b1;
    sf_start = 1'b1;
    tick();
    if (seen_pslverr !== 1'b1) fail("shadow write in the apply cycle accepted");
    psel = 1'b0;
    penable = 1'b0;
    sf_start = 1'b0;
    idle(2);
    rd_expect(12'h014, 32'h0000_0ABC);

    // commit applied bit and irq
    rd_expect(12'h108, 32'h0000_0400);
    wr(12'h10C, 32'h0000_0400);
    if (irq !== 1'b1) fail("irq low with commit applied enabled");
    wr(12'h108, 32'h0000_0400);
    idle(1);
    if (irq !== 1'b0) fail("irq high after clear");
    wr(12'h10C, 32'h0);
    locked = 1'b0;
  endtask

  // sticky bits: clear during hunt, clear against a set in the same cycle, enables
  task automatic test_irq();
    logic [31:0] rdata;
    quiet_stats();
    fsync_stat.state = SYNC_HUNT;
    fsync_stat.lock_lost = 1'b1;
    tick();
    fsync_stat.lock_lost = 1'b0;
    idle(2);
    rd_expect(12'h108, 32'h0000_0002);
    wr(12'h10C, 32'h0000_0002);
    if (irq !== 1'b1) fail("irq low with lock lost enabled");
    wr(12'h108, 32'h0000_0002);
    idle(1);
    rd_expect(12'h108, 32'h0);
    if (irq !== 1'b0) fail("irq high after clear in hunt");

    // an event at the stat port in the cycle of the clear wins (lag is event minus access cycle)
    for (int lag = -1; lag <= 2; lag++) begin
      psel = 1'b1;
      pwrite = 1'b1;
      paddr = 12'h108;
      pwdata = 32'h0000_07FF;
      pstrb = 4'hF;
      xin_stat.sf_dropped = (lag == -1);
      tick();
      penable = 1'b1;
      xin_stat.sf_dropped = (lag == 0);
      tick();
      psel = 1'b0;
      penable = 1'b0;
      xin_stat.sf_dropped = (lag == 1);
      tick();
      xin_stat.sf_dropped = (lag == 2);
      tick();
      xin_stat.sf_dropped = 1'b0;
      idle(2);
      rd(12'h108, rdata);
      if (rdata[2] !== (lag >= 0))
        fail($sformatf("dropped bit %b after a clear with event lag %0d", rdata[2], lag));
      wr(12'h108, 32'h0000_07FF);
    end
    wr(12'h108, 32'h0000_07FF);
    wr(12'h10C, 32'h0000_07FF);
    foe_stat.out_of_range = 1'b1;
    tick();
    foe_stat.out_of_range = 1'b0;
    idle(2);
    rd_expect(12'h104, 32'h0);
    if (irq !== 1'b1) fail("irq low after FOE range event");
    wr_strb(12'h10C, 32'h0000_0000, 4'b0010);
    if (irq !== 1'b1) fail("irq dropped by an enable write without strobe");
    wr_strb(12'h10C, 32'h0000_0000, 4'b0001);
    if (irq !== 1'b0) fail("irq high with the bit disabled");
    wr(12'h108, 32'h0000_07FF);
    wr(12'h10C, 32'h0);
  endtask

  // snapshot against a counting event in the same cycle
  task automatic test_snapshot();
    quiet_stats();
    wr(12'h110, 32'h1);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h110;
    pwdata = 32'h1;
    pstrb  = 4'h1;
    tick();
    penable = 1'b1;
    xin_stat.sf_written = 1'b1;
    slip_stat.slips[1] = CNT_W'(3);
    tick();
    quiet_stats();
    psel = 1'b0;
    penable = 1'b0;
    idle(2);
    rd_expect(12'h180, 32'd0);
    rd_expect(12'h1A4, 32'd0);
    wr(12'h110, 32'h1);
    idle(2);
    rd_expect(12'h180, 32'd1);
    rd_expect(12'h1A4, 32'd3);
  endtask

  // counter and accumulator saturation
  task automatic test_saturation();
    quiet_stats();
    wr(12'h110, 32'h1);
    pll_stat.valid = 1'b1;
    pll_stat.count[0] = 16'hFFFF;
    pll_stat.count[1] = 16'hFFFF;
    pll_stat.err_sq[0] = 48'hFFFF_FFFF_FFFF;
    pll_stat.err_sq[1] = 48'h8000_0000_0000;
    demap_stat.sf_done = 1'b1;
    demap_stat.evm_err[0] = 48'h7FFF_FFFF_FFFF;
    demap_stat.evm_ref[1] = 48'h0000_0001_0000;
    idle(65540);
    quiet_stats();
    wr(12'h110, 32'h1);
    idle(2);
    rd_expect(12'h1C8, 32'hFFFF_FFFF);
    rd_expect(12'h1CC, 32'hFFFF_FFFF);
    rd_expect(12'h1D0, 32'hFFFF_FFFF);
    rd_expect(12'h1D4, 32'h0000_FFFF);
    rd_expect(12'h1D8, 32'hFFFF_FFFF);
    rd_expect(12'h1DC, 32'h0000_FFFF);
    rd_expect(12'h1E0, 32'hFFFF_FFFF);
    rd_expect(12'h1E4, 32'h0000_FFFF);
  endtask

  // random operations under random traffic and framing, with reads carrying stray strobes and data
  function automatic logic [11:0] random_addr();
    int pick;
    pick = $urandom_range(0, 15);
    case (pick)
      0, 1, 2, 3: return 12'h010 + 12'(4 * $urandom_range(0, 13));
      4: return 12'h080 + 12'(4 * $urandom_range(0, 13));
      5, 6: return 12'h100 + 12'(4 * $urandom_range(0, 5));
      7: return 12'h120 + 12'(4 * $urandom_range(0, 3));
      8: return 12'h140 + 12'(4 * $urandom_range(0, 13));
      9, 10: return 12'h180 + 12'(4 * $urandom_range(0, 31));
      11: return 12'h210 + 12'(4 * $urandom_range(0, 41));
      12: return 12'h000 + 12'(4 * $urandom_range(0, 1));
      default: return 12'($urandom);
    endcase
  endfunction

  function automatic logic [31:0] random_data(input logic [11:0] addr);
    logic [31:0] data;
    data = $urandom;
    if (addr[11:2] == 10'h009 && $urandom_range(0, 1) == 1)
      data[5:0] = 6'(2 * $urandom_range(8, 24));
    if (addr[11:2] == 10'h004 && $urandom_range(0, 1) == 1) data[9:8] = 2'($urandom_range(0, 2));
    return data;
  endfunction

  task automatic test_random(input int ops);
    bit err;
    logic [31:0] rdata;
    logic [11:0] addr;
    logic [3:0] strb;
    traffic = 1;
    framing = 1;
    for (int op = 0; op < ops; op++) begin
      addr = random_addr();
      strb = ($urandom_range(0, 1) == 1) ? 4'hF : 4'($urandom);
      if ($urandom_range(0, 4) == 0) addr[1:0] = 2'($urandom);
      apb(($urandom_range(0, 2) != 0), addr, random_data(addr), strb, err, rdata);
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 4));
    end
    traffic  = 0;
    framing  = 0;
    sf_start = 1'b0;
    quiet_stats();
    idle(4);
  endtask

  // reset in mid-transfer, then a transfer that starts in the first cycle after reset
  task automatic test_mid_reset();
    traffic = 1;
    framing = 1;
    wr(12'h10C, 32'h7FF);
    wr(12'h014, 32'h0000_0042);
    wr(12'h100, 32'h0000_0007);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h018;
    pwdata = 32'h0000_0011;
    pstrb  = 4'hF;
    tick();
    penable = 1'b1;
    do_reset(3);
    traffic  = 0;
    framing  = 0;
    sf_start = 1'b0;
    locked   = 1'b0;
    quiet_stats();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h014;
    tick();
    penable = 1'b1;
    tick();
    if (seen_pslverr !== 1'b0 || seen_prdata !== 32'h0000_7FFF)
      fail("first read after reset not the reset value");
    psel = 1'b0;
    penable = 1'b0;
    rd_expect(12'h018, 32'h0060_6884);
    rd_expect(12'h108, 32'h0);
    rd_expect(12'h10C, 32'h0);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // a falling edge before the first clock resets the random initial state
    #1 rst_n = 1'b0;
    model_reset();
    quiet_stats();
    do_reset(4);

    test_reset_values();
    test_access();
    test_commit();
    test_irq();
    test_snapshot();
    test_random(3000);
    test_saturation();
    test_mid_reset();
    test_random(3000);

    if (cov_commit_locked == 0 || cov_commit_unlocked == 0) fail("commit scenario not reached");
    if (cov_load_stamp == 0 || cov_w1c_collide == 0 || cov_snap_event == 0)
      fail("collision scenario not reached");
    if (cov_refused == 0 || cov_unmapped == 0 || cov_pending_write == 0 || cov_saturated == 0)
      fail("error or saturation scenario not reached");
    $display(
        "cycles %0d reads %0d commits %0d/%0d loads %0d collisions %0d snapshot events %0d refused %0d",
        cycles, cov_reads, cov_commit_locked, cov_commit_unlocked, cov_load_stamp, cov_w1c_collide,
        cov_snap_event, cov_refused);
    if (errors == 0) $display("TEST PASSED");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
