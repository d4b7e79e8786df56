module tb;
  import lds_pkg::*;

  localparam int unsigned MAX_CYCLES = 4096;
  localparam int unsigned MAX_WRITES = 64;
  localparam int unsigned CYCLE_W = 16;

  typedef struct packed {
    lock_flags_t lock;
    logic valid;
    logic first;
    logic last;
    logic [8:0] j;
    logic buf_id;
    logic [1:0] fmt;
    logic [1:0] p_sel;
    logic s_half;
    logic narrow;
    logic [5:0] m;
    logic [14:0] seed;
    logic [LANES-1:0][LFSR_W-1:0] lfsr;
    lanes_pq_t pq;
    angles_t angle;
    angles_t end_diff;
    fits_t fit;
  } in_word_t;

  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    logic last;
    logic [SEG_W-1:0] seg;
    logic [POLS-1:0][LANES-1:0][1:0] turn;
    logic [POLS-1:0][LANES-1:0] erase;
    logic [POLS-1:0][LANES-1:0][SEG_W:0] cut;
    logic [POLS-1:0][LANES-1:0] foreign;
  } side_word_t;

  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    logic [POLS-1:0][LANES-1:0] fail;
    logic [POLS-1:0][LANES-1:0] drift;
    logic [POLS-1:0][END_W-1:0] phase;
  } end_word_t;

  logic clk;
  logic rst_n;
  lane_ctl_t bps_slip_ctl;
  lanes_pq_t bps_slip_pq;
  sf_tag_t bps_slip_tag;
  angles_t bps_slip_angle;
  fits_t bps_slip_fit;
  angles_t pll_slip_end;
  lock_flags_t pll_slip_lock;
  lane_ctl_t bps_slip_next_ctl;
  cfg_t bps_slip_next_cfg;
  lane_ctl_t slip_xout_ctl;
  lanes_pq_t slip_xout_pq;
  sf_tag_t slip_xout_tag;
  side_wr_t slip_xout_side;
  end_wr_t slip_xout_end;
  slip_stat_t slip_mon_stat;

  lds_slip u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .bps_slip_ctl     (bps_slip_ctl),
      .bps_slip_pq      (bps_slip_pq),
      .bps_slip_tag     (bps_slip_tag),
      .bps_slip_angle   (bps_slip_angle),
      .bps_slip_fit     (bps_slip_fit),
      .pll_slip_end     (pll_slip_end),
      .pll_slip_lock    (pll_slip_lock),
      .bps_slip_next_ctl(bps_slip_next_ctl),
      .bps_slip_next_cfg(bps_slip_next_cfg),
      .slip_xout_ctl    (slip_xout_ctl),
      .slip_xout_pq     (slip_xout_pq),
      .slip_xout_tag    (slip_xout_tag),
      .slip_xout_side   (slip_xout_side),
      .slip_xout_end    (slip_xout_end),
      .slip_mon_stat    (slip_mon_stat)
  );

  in_word_t stimulus[MAX_CYCLES];
  side_word_t expected[MAX_WRITES];
  end_word_t expected_end[MAX_WRITES];
  int cycles;
  int writes;
  int end_writes;
  int end_seen;
  int want_stat[POLS][3];
  int got_stat[POLS][3];
  int cycle;
  int seen;
  int errors;
  in_word_t previous;
  sf_tag_t tag_held;
  sf_tag_t tag_next;
  logic tag_seen;
  logic tag_noise;
  string vec;
  string name;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic sf_tag_t make_tag(input in_word_t word);
    sf_tag_t tag;
    tag = '0;
    tag.hdr.cfg.fmt = fmt_e'(word.fmt);
    tag.hdr.cfg.p_sel = p_sel_e'(word.p_sel);
    tag.hdr.cfg.s_half = word.s_half;
    tag.hdr.cfg.bps_narrow = word.narrow;
    tag.hdr.cfg.bps_m = word.m;
    tag.hdr.cfg.seed = word.seed;
    tag.sb_lfsr = word.lfsr;
    return tag;
  endfunction

  function automatic sf_tag_t noise_tag();
    logic [$bits(sf_tag_t)-1:0] bits;
    bits = '0;
    for (int chunk = 0; chunk < $bits(sf_tag_t); chunk += 32) begin
      bits = (bits << 32) | $bits(sf_tag_t)'($urandom());
    end
    return sf_tag_t'(bits);
  endfunction

  function automatic lane_ctl_t make_ctl(input in_word_t word);
    return
    '{
        valid: word.valid,
        first: word.first,
        last: word.last,
        j: SYM_W'(word.j),
        buf_id: word.buf_id
    }
    ;
  endfunction

  // the next-cycle ports lead the control and the tag by one cycle
  task automatic drive_ahead(input int index);
    in_word_t word;
    word = (index < cycles) ? stimulus[index] : '0;
    bps_slip_next_ctl <= make_ctl(word);
    if (word.valid && word.first) begin
      tag_next = make_tag(word);
    end else if (tag_noise) begin
      tag_next = noise_tag();
    end
    bps_slip_next_cfg <= tag_next.hdr.cfg;
  endtask

  task automatic drive(input int index);
    in_word_t word;
    word = (index < cycles) ? stimulus[index] : '0;
    bps_slip_ctl <= make_ctl(word);
    bps_slip_pq <= word.pq;
    bps_slip_angle <= word.angle;
    bps_slip_fit <= word.fit;
    pll_slip_end <= word.end_diff;
    pll_slip_lock <= word.lock;
    bps_slip_tag <= tag_next;
    drive_ahead(index + 1);
  endtask

  initial begin
    int file;
    int count;
    if (!$value$plusargs("vec=%s", vec)) begin
      $fatal(1, "FAIL no +vec");
    end
    if (!$value$plusargs("case=%s", name)) begin
      name = "step";
    end
    tag_noise = $test$plusargs("tag_noise");
    void'($urandom(32'd7919));
    file = $fopen({vec, "/", name, "_len.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "FAIL cannot open the vectors of %s", name);
    end
    count = $fscanf(file, "%d %d %d", cycles, writes, end_writes);
    for (int pol = 0; pol < POLS; pol++) begin
      count += $fscanf(file, "%d %d %d", want_stat[pol][0], want_stat[pol][1], want_stat[pol][2]);
    end
    $fclose(file);
    if (count != 3 + 3 * POLS || cycles > MAX_CYCLES || writes > MAX_WRITES || writes == 0 ||
        end_writes > MAX_WRITES || end_writes == 0) begin
      $fatal(1, "FAIL bad vector length");
    end
    $readmemh({vec, "/", name, "_in.hex"}, stimulus, 0, cycles - 1);
    $readmemh({vec, "/", name, "_side.hex"}, expected, 0, writes - 1);
    $readmemh({vec, "/", name, "_end.hex"}, expected_end, 0, end_writes - 1);

    rst_n = 1'b0;
    bps_slip_ctl = '0;
    bps_slip_pq = '0;
    bps_slip_tag = '0;
    bps_slip_angle = '0;
    bps_slip_fit = '0;
    pll_slip_end = '0;
    bps_slip_next_ctl = '0;
    bps_slip_next_cfg = '0;
    tag_next = '0;
    seen = 0;
    end_seen = 0;
    errors = 0;
    previous = '0;
    tag_held = '0;
    tag_seen = 1'b0;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int kind = 0; kind < 3; kind++) begin
        got_stat[pol][kind] = 0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drive_ahead(0);
    @(posedge clk);
    cycle = 0;
    drive(0);
    while (cycle < cycles + 8) begin
      @(posedge clk);
      check(cycle);
      previous = (cycle < cycles) ? stimulus[cycle] : '0;
      cycle++;
      drive(cycle);
    end
    if (seen != writes) begin
      $display("FAIL %0d side writes seen, %0d expected", seen, writes);
      errors++;
    end
    if (end_seen != end_writes) begin
      $display("FAIL %0d end writes seen, %0d expected", end_seen, end_writes);
      errors++;
    end
    for (int pol = 0; pol < POLS; pol++) begin
      if (got_stat[pol][0] != want_stat[pol][0] || got_stat[pol][1] != want_stat[pol][1] ||
          got_stat[pol][2] != want_stat[pol][2]) begin
        $display("FAIL pol %0d counts slips %0d fails %0d erased %0d, expected %0d %0d %0d", pol,
                 got_stat[pol][0], got_stat[pol][1], got_stat[pol][2], want_stat[pol][0],
                 want_stat[pol][1], want_stat[pol][2]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED %s: %0d side writes, %0d end writes, %0d cycles", name, seen, end_seen,
               cycles);
    end
    $finish;
  end

  task automatic check(input int index);
    // one-cycle pass-through
    if (index > 0) begin
      if (slip_xout_ctl.valid !== previous.valid ||
          (previous.valid && (slip_xout_ctl.first !== previous.first || slip_xout_ctl.last !== previous.last ||
                              slip_xout_ctl.j !== SYM_W'(previous.j) || slip_xout_ctl.buf_id !== previous.buf_id ||
                              slip_xout_pq !== previous.pq))) begin
        $display("FAIL cycle %0d pass-through", index);
        errors++;
      end
      if (previous.valid && previous.first) begin
        tag_held = make_tag(previous);
        tag_seen = 1'b1;
      end
      if (previous.valid && tag_seen && slip_xout_tag !== tag_held) begin
        $display("FAIL cycle %0d tag seed %h, expected the tag of the last first beat (seed %h)",
                 index, slip_xout_tag.hdr.cfg.seed, tag_held.hdr.cfg.seed);
        errors++;
      end
    end

    // side writes against the model, at the stated cycle
    if (slip_xout_side.valid === 1'b1) begin
      if (seen >= writes) begin
        $display("FAIL cycle %0d unexpected side write", index);
        errors++;
      end else begin
        side_word_t want;
        want = expected[seen];
        if (index != int'(want.cycle) || slip_xout_side.seg !== want.seg ||
            slip_xout_side.last !== want.last || slip_xout_side.turn !== want.turn ||
            slip_xout_side.erase !== want.erase || (want.last && slip_xout_side.cut !== want.cut) ||
            (want.last && slip_xout_side.foreign !== want.foreign)) begin
          $display(
              "FAIL cycle %0d side write seg %0d last %0d turn %h erase %h cut %h, expected cycle %0d seg %0d last %0d turn %h erase %h cut %h",
              index, slip_xout_side.seg, slip_xout_side.last, slip_xout_side.turn,
              slip_xout_side.erase, slip_xout_side.cut, want.cycle, want.seg, want.last, want.turn,
              want.erase, want.cut);
          errors++;
        end
        seen++;
      end
    end else if (slip_xout_side.valid !== 1'b0) begin
      $display("FAIL cycle %0d side write valid unknown", index);
      errors++;
    end

    // end writes against the model, with the last symbol
    if (slip_xout_end.valid === 1'b1) begin
      if (end_seen >= end_writes) begin
        $display("FAIL cycle %0d unexpected end write", index);
        errors++;
      end else begin
        end_word_t want;
        want = expected_end[end_seen];
        if (index != int'(want.cycle) || slip_xout_end.fail !== want.fail ||
            slip_xout_end.drift !== want.drift || slip_xout_end.phase !== want.phase) begin
          $display(
              "FAIL cycle %0d end write fail %h drift %h phase %h, expected cycle %0d fail %h drift %h phase %h",
              index, slip_xout_end.fail, slip_xout_end.drift, slip_xout_end.phase, want.cycle, want.fail,
              want.drift, want.phase);
          errors++;
        end
        end_seen++;
      end
    end else if (slip_xout_end.valid !== 1'b0) begin
      $display("FAIL cycle %0d end write valid unknown", index);
      errors++;
    end

    for (int pol = 0; pol < POLS; pol++) begin
      got_stat[pol][0] += int'(slip_mon_stat.slips[pol]);
      got_stat[pol][1] += int'(slip_mon_stat.pilot_fail[pol]);
      got_stat[pol][2] += int'(slip_mon_stat.seg_erased[pol]);
    end
  endtask

  // watchdog
  initial begin
    #(4 * MAX_CYCLES + 1000);
    $display("FAIL watchdog");
    $fatal(1, "FAIL watchdog");
  end

endmodule
