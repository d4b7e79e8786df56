module tb;
  import lds_pkg::*;

  localparam int unsigned DATA_W = $bits(beat_t);
  localparam int unsigned MAX_LINES = 32768;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // vectors
  logic [DATA_W:0] in_mem[MAX_LINES];
  logic [DATA_W+31:0] exp_mem[MAX_LINES];
  logic [37:0] tap_mem[MAX_LINES];
  logic [FREQ_W-1:0] eof_mem[MAX_LINES];
  logic [50:0] sof_mem[MAX_LINES];
  logic [63:0] cfg_mem[2];
  int
      beats,
      exp_count,
      tap_count,
      sof_count_exp,
      hits_exp,
      abandons_exp,
      gained_exp,
      lost_exp,
      commit_after;
  int word_exp, oor_exp;
  string vec, case_name, dir;

  function automatic cfg_t make_cfg(input logic [63:0] word);
    cfg_t cfg;
    cfg = '0;
    cfg.fmt = fmt_e'(word[1:0]);
    cfg.s_half = word[2];
    cfg.p_sel = p_sel_e'(word[4:3]);
    cfg.seed = word[19:5];
    cfg.sync_k = word[23:20];
    cfg.sync_l = word[27:24];
    cfg.hunt_thr = word[35:28];
    cfg.check_thr = word[43:36];
    cfg.foe_track = word[44];
    cfg.foe_shift = word[48:45];
    return cfg;
  endfunction

  // register bank stand-in
  cfg_t active;
  cfg_t pending;
  logic pending_valid;
  cfg_t stamp;
  int   sf_starts;

  assign stamp = pending_valid ? pending : active;

  // design
  logic s_axis_tvalid;
  beat_t s_axis_tdata;
  logic fsync_regs_sf_start;
  logic fsync_regs_locked;
  nat_t fsync_foe_nat;
  sf_hdr_t fsync_foe_hdr;
  logic fsync_foe_abandon;
  logic fsync_foe_hit;
  logic fsync_foe_locked;
  fsync_stat_t fsync_mon_stat;
  nat_t foe_xin_nat;
  sf_hdr_t foe_xin_hdr;
  logic foe_xin_abandon;
  head_tap_t foe_pll_tap;
  logic signed [FREQ_W-1:0] foe_pll_correction;
  // the window is checked by the top-level cases only
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [FREQ_W-1:0] foe_pll_window;
  /* verilator lint_on UNUSEDSIGNAL */
  foe_stat_t foe_mon_stat;

  lds_fsync u_fsync (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tdata         (s_axis_tdata),
      .regs_fsync_cfg_active(active),
      .regs_fsync_cfg_stamp (stamp),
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

  // checking
  int errors = 0;
  int out_index = 0;
  int tap_index = 0;
  int eof_index = 0;
  int sof_index = 0;
  int hits = 0;
  int abandons = 0;
  int gained = 0;
  int lost = 0;
  int cycle = 0;
  logic [50:0] hdr_exp;
  logic first_after_lock_exp;
  sf_hdr_t hdr_held;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("FAIL %s: %s", case_name, text);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (fsync_regs_sf_start) begin
        sf_starts = sf_starts + 1;
        if (pending_valid) begin
          active <= pending;
          pending_valid <= 1'b0;
        end
        if (sf_starts == commit_after) begin
          pending <= make_cfg(cfg_mem[1]);
          pending_valid <= 1'b1;
        end
      end
      if (fsync_foe_hit) begin
        hits++;
      end
      if (fsync_foe_abandon) begin
        abandons++;
      end
      if (fsync_mon_stat.lock_gained) begin
        gained++;
      end
      if (fsync_mon_stat.lock_lost) begin
        lost++;
      end

      if (foe_xin_nat.valid) begin
        if (out_index >= exp_count) begin
          fail($sformatf("unexpected output beat %0d", out_index));
        end else begin
          logic [DATA_W+31:0] expected;
          logic [31:0] flags;
          expected = exp_mem[out_index];
          flags = expected[DATA_W+:32];
          if (foe_xin_nat.sof != flags[0] || foe_xin_nat.eof != flags[1] || foe_xin_nat.sb_first != flags[2] ||
              foe_xin_nat.sb_miss != flags[3] || foe_xin_nat.beat != flags[4+:BEAT_W]) begin
            fail($sformatf(
                 "beat %0d flags sof %0b eof %0b first %0b miss %0b beat %0d, expected %0b %0b %0b %0b %0d",
                 out_index,
                 foe_xin_nat.sof,
                 foe_xin_nat.eof,
                 foe_xin_nat.sb_first,
                 foe_xin_nat.sb_miss,
                 foe_xin_nat.beat,
                 flags[0],
                 flags[1],
                 flags[2],
                 flags[3],
                 flags[4+:BEAT_W]
                 ));
          end
          if (foe_xin_nat.sb_first && foe_xin_nat.sb_lfsr != flags[16+:LFSR_W]) begin
            fail(
                $sformatf(
                "beat %0d sb_lfsr %h expected %h", out_index, foe_xin_nat.sb_lfsr, flags[16+:LFSR_W]
                ));
          end
          if (foe_xin_nat.data != expected[DATA_W-1:0]) begin
            fail($sformatf(
                 "beat %0d (index %0d) data mismatch\n  got %h\n  exp %h",
                 out_index,
                 foe_xin_nat.beat,
                 foe_xin_nat.data,
                 expected[DATA_W-1:0]
                 ));
          end
          // correction taken at the eof beat, 7 cycles earlier at the input
          if (foe_xin_nat.eof) begin
            if (foe_pll_correction != eof_mem[eof_index]) begin
              fail($sformatf(
                   "eof %0d correction %0d, expected %0d",
                   eof_index,
                   foe_pll_correction,
                   $signed(
                       eof_mem[eof_index]
                   )
                   ));
            end
            eof_index++;
          end
          if (foe_xin_nat.sof) begin
            if (foe_xin_hdr.first_after_lock != flags[31]) begin
              fail($sformatf(
                   "beat %0d first_after_lock %0b", out_index, foe_xin_hdr.first_after_lock));
            end
            if (sof_index < sof_count_exp) begin
              if (foe_xin_hdr.foe_delta != sof_mem[sof_index][17:0] || foe_xin_hdr.cfg.seed != sof_mem[sof_index][36+:LFSR_W]) begin
                fail($sformatf(
                     "sof %0d delta %0d seed %h, expected %0d %h",
                     sof_index,
                     foe_xin_hdr.foe_delta,
                     foe_xin_hdr.cfg.seed,
                     $signed(
                         sof_mem[sof_index][17:0]
                     ),
                     sof_mem[sof_index][36+:LFSR_W]
                     ));
              end
            end
            hdr_exp = (sof_index < sof_count_exp) ? sof_mem[sof_index] : '0;
            first_after_lock_exp = flags[31];
            hdr_held = foe_xin_hdr;
            sof_index++;
          end else if (sof_index > 0) begin
            // header holds from its sof beat to the next one
            if (foe_xin_hdr !== hdr_held) begin
              fail($sformatf("beat %0d header changed since sof %0d", out_index, sof_index - 1));
            end
            if (sof_index <= sof_count_exp && (foe_xin_hdr.foe_delta != hdr_exp[17:0] ||
                foe_xin_hdr.cfg.seed != hdr_exp[36+:LFSR_W] ||
                foe_xin_hdr.first_after_lock != first_after_lock_exp)) begin
              fail($sformatf(
                   "beat %0d header delta %0d seed %h first_after_lock %0b, expected those of sof %0d",
                   out_index,
                   foe_xin_hdr.foe_delta,
                   foe_xin_hdr.cfg.seed,
                   foe_xin_hdr.first_after_lock,
                   sof_index - 1
                   ));
            end
          end
        end
        out_index++;
      end

      if (foe_pll_tap.valid) begin
        if (tap_index < tap_count) begin
          if (foe_pll_tap.phase != tap_mem[tap_index][18+:PHASE_W] || foe_pll_tap.freq != tap_mem[tap_index][17:0]) begin
            fail($sformatf(
                 "tap %0d phase %h freq %0d, expected %h %0d",
                 tap_index,
                 foe_pll_tap.phase,
                 foe_pll_tap.freq,
                 tap_mem[tap_index][18+:PHASE_W],
                 $signed(
                     tap_mem[tap_index][17:0]
                 )
                 ));
          end
        end
        tap_index++;
      end
    end
  end

  // stimulus
  initial begin
    int fd;
    int line;
    if (!$value$plusargs("vec=%s", vec)) vec = "vec";
    if (!$value$plusargs("case=%s", case_name)) case_name = "hunt_qpsk";
    dir = {vec, "/", case_name};
    fd  = $fopen({dir, "/summary.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s: no vectors in %s", case_name, dir);
      $finish;
    end
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d",
        beats,
        exp_count,
        tap_count,
        sof_count_exp,
        hits_exp,
        abandons_exp,
        gained_exp,
        lost_exp,
        commit_after
    ));
    void'($fscanf(fd, "%d %d", word_exp, oor_exp));
    $fclose(fd);
    if (beats > MAX_LINES) begin
      $display("FAIL %s: %0d input lines exceed the testbench memory", case_name, beats);
      $finish;
    end
    $readmemh({dir, "/in.hex"}, in_mem);
    $readmemh({dir, "/exp.hex"}, exp_mem);
    $readmemh({dir, "/tap.hex"}, tap_mem);
    $readmemh({dir, "/eof.hex"}, eof_mem);
    $readmemh({dir, "/sof.txt"}, sof_mem);
    $readmemh({dir, "/cfg.hex"}, cfg_mem);
    active = make_cfg(cfg_mem[0]);
    pending = active;
    pending_valid = 1'b0;
    sf_starts = 0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (line = 0; line < beats; line++) begin
      s_axis_tvalid <= in_mem[line][DATA_W];
      s_axis_tdata  <= in_mem[line][DATA_W-1:0];
      @(posedge clk);
    end
    s_axis_tvalid <= 1'b0;
    repeat (200) @(posedge clk);

    if (out_index != exp_count)
      fail($sformatf("%0d output beats, expected %0d", out_index, exp_count));
    if (tap_index != tap_count) fail($sformatf("%0d taps, expected %0d", tap_index, tap_count));
    if (sof_index != sof_count_exp)
      fail($sformatf("%0d sof, expected %0d", sof_index, sof_count_exp));
    if (hits != hits_exp) fail($sformatf("%0d hits, expected %0d", hits, hits_exp));
    if (abandons != abandons_exp)
      fail($sformatf("%0d abandons, expected %0d", abandons, abandons_exp));
    if (foe_mon_stat.word != 18'(word_exp) || foe_mon_stat.out_of_range != oor_exp[0]) begin
      fail($sformatf(
           "final word %0d oor %0b, expected %0d %0d",
           foe_mon_stat.word,
           foe_mon_stat.out_of_range,
           $signed(
               18'(word_exp)
           ),
           oor_exp
           ));
    end
    $display(
        "%s: %0d beats out, %0d sof, %0d hits, %0d abandons, lock gained %0d lost %0d, word %0d",
        case_name, out_index, sof_index, hits, abandons, gained, lost, foe_mon_stat.word);
    fd = $fopen({dir, "/summary.txt"}, "r");
    begin
      string note;
      void'($fgets(note, fd));
      void'($fgets(note, fd));
      while ($fgets(note, fd)) $write("%s", note);
    end
    $fclose(fd);
    if (errors == 0) $display("TEST PASSED %s", case_name);
    $finish;
  end

  // watchdog
  initial begin
    #(2 * (MAX_LINES + 2000));
    $display("FAIL %s: watchdog", case_name);
    $finish;
  end

endmodule
