module tb;

  import lds_pkg::*;

  localparam int unsigned MAX_BEATS = 8192;
  localparam int unsigned MAX_SF = 16;
  localparam int unsigned CTL_W = 20 + 3 * LANES;
  localparam int unsigned DATA_W = 48 * LANES;
  localparam int unsigned LLR_BITS = 2 * LANES * 36;
  localparam int unsigned USER_W = 4 * LANES;
  localparam int unsigned LATENCY = 13;
  localparam int unsigned STAT_LAG = 4;
  localparam int unsigned WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  out_t in_beat;
  sf_hdr_t in_hdr;
  logic m_axis_tvalid;
  logic [LLR_BITS-1:0] m_axis_tdata;
  logic [USER_W-1:0] m_axis_tuser;
  logic m_axis_tlast;
  demap_stat_t stat;
  logic sf_out;

  lds_demap dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .skew_demap_out  (in_beat),
      .skew_demap_hdr  (in_hdr),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .demap_mon_stat  (stat),
      .demap_mon_sf_out(sf_out)
  );

  logic [CTL_W-1:0] ctl_mem[MAX_BEATS];
  logic [DATA_W-1:0] data_mem[MAX_BEATS];
  logic [LLR_BITS-1:0] llr_mem[MAX_BEATS];
  logic [USER_W-1:0] user_mem[MAX_BEATS];
  logic [511:0] stat_mem[MAX_BEATS];
  logic [47:0] hdr_mem[MAX_SF];
  logic [31:0] noise_mem[MAX_SF];
  logic [31:0] count_mem[4];
  int unsigned reset_beat;
  int unsigned reset_sf;
  logic mid_reset = 1'b0;

  int unsigned beats;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned stat_checked = 0;
  longint unsigned cycle = 0;
  longint unsigned enter_cycle[MAX_BEATS];

  function automatic cfg_t make_cfg(input logic [47:0] word);
    cfg_t cfg;
    cfg = '0;
    cfg.fmt = fmt_e'(word[1:0]);
    cfg.s_half = word[2];
    cfg.p_sel = p_sel_e'(word[4:3]);
    cfg.seed = word[19:5];
    cfg.llr_scale = word[27:20];
    cfg.noise_default = word[43:28];
    return cfg;
  endfunction

  // an event driven after edge k is in the port during cycle k + 1
  always @(posedge clk) cycle <= cycle + 1;

  function automatic sf_hdr_t sof_hdr(input int unsigned sf);
    return '{cfg: make_cfg(hdr_mem[sf]), first_after_lock: hdr_mem[sf][44], foe_delta: '0};
  endfunction

  `include "lds_out_drive.svh"

  // stimulus
  initial begin
    string vec;
    string set;
    read_beats(vec, set);
    $readmemh({vec, "/", set, "_llr.hex"}, llr_mem);
    $readmemh({vec, "/", set, "_user.hex"}, user_mem);
    $readmemh({vec, "/", set, "_stat.hex"}, stat_mem);
    $readmemh({vec, "/", set, "_noise.hex"}, noise_mem);
    drive_beats();
  end

  // output beats
  int unsigned out_index = 0;
  int unsigned out_sf = 0;
  always @(posedge clk) begin
    if (!rst_n && mid_reset) begin
      out_index = reset_beat;
      checked   = reset_beat;
    end else if (rst_n && m_axis_tvalid) begin
      logic [CTL_W-1:0] ctl;
      ctl = ctl_mem[out_index];
      if (m_axis_tdata !== llr_mem[out_index] || m_axis_tuser !== user_mem[out_index] ||
          m_axis_tlast !== ctl[9] || sf_out !== ctl[9]) begin
        if (errors < 10) begin
          $display("FAIL beat %0d: llr %h expected %h user %h expected %h", out_index,
                   m_axis_tdata, llr_mem[out_index], m_axis_tuser, user_mem[out_index]);
        end
        errors++;
      end
      if (cycle != enter_cycle[out_index] + 1 + LATENCY) begin
        if (errors < 10) begin
          $display("FAIL beat %0d left in cycle %0d, entered %0d", out_index, cycle,
                   enter_cycle[out_index] + 1);
        end
        errors++;
      end
      out_index++;
      checked++;
    end else if (rst_n && (m_axis_tlast || sf_out)) begin
      $display("FAIL tlast without tvalid");
      errors++;
    end
  end

  // monitor increments, a fixed lag after each beat
  logic [STAT_LAG:0] lag_valid = '0;
  always @(posedge clk) lag_valid <= rst_n ? {lag_valid[STAT_LAG-1:0], m_axis_tvalid} : '0;

  int unsigned stat_index = 0;
  always @(posedge clk) begin
    if (!rst_n && mid_reset) begin
      stat_index = reset_beat;
      stat_checked = reset_beat;
      out_sf = reset_sf;
    end else if (rst_n && lag_valid[STAT_LAG-1]) begin
      logic [511:0] word;
      logic mismatch;
      word = stat_mem[stat_index];
      mismatch = 1'b0;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        mismatch |= stat.evm_err[pol] != word[64*(4*pol)+:ACC_W];
        mismatch |= stat.evm_ref[pol] != word[64*(4*pol+1)+:ACC_W];
        mismatch |= stat.pilot_bit_err[pol] != word[64*(4*pol+2)+:CNT_W];
        mismatch |= stat.llr_clip[pol] != word[64*(4*pol+3)+:CNT_W];
      end
      if (mismatch) begin
        if (errors < 10) $display("FAIL statistics of beat %0d: %p", stat_index, stat);
        errors++;
      end
      if (stat.sf_done !== ctl_mem[stat_index][9]) begin
        $display("FAIL sf_done at beat %0d", stat_index);
        errors++;
      end
      if (stat.sf_done) begin
        if (stat.noise_var !== noise_mem[out_sf]) begin
          $display("FAIL noise variance of superframe %0d: %h expected %h", out_sf, stat.noise_var,
                   noise_mem[out_sf]);
          errors++;
        end
        out_sf++;
      end
      stat_index++;
      stat_checked++;
    end else if (rst_n && (stat.sf_done || stat.evm_err != '0 || stat.llr_clip != '0)) begin
      $display("FAIL statistics without a beat");
      errors++;
    end
  end

  // end of run
  initial begin
    wait (rst_n);
    while (stat_checked < beats || beats == 0) begin
      @(posedge clk);
      if (cycle > WATCHDOG) begin
        $display("FAIL watchdog at %0d of %0d beats", checked, beats);
        $fatal(1);
      end
    end
    repeat (20) @(posedge clk);
    if (checked != beats || out_sf != count_mem[1]) begin
      $display("FAIL %0d beats and %0d superframes out", checked, out_sf);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED %0d beats, %0d superframes", checked, out_sf);
      $finish;
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
