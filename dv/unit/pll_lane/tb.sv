module tb;
  import lds_pkg::*;

  localparam int unsigned MAX_CYCLES = 1 << 17;
  localparam int unsigned MAX_FRAMES = 80;
  localparam int unsigned MAX_HEADS = MAX_FRAMES * LANES * 2;
  localparam int unsigned BLOCKS = S_MAX / 16;
  localparam int unsigned META = 15;
  localparam int unsigned LOOP_DELAY = 5;
  localparam int unsigned SEGMENTS = S_MAX / 32;
  // cycles from the first check of a lock flag to its read in lds_slip, side write and end write
  localparam int unsigned SIDE_READ = 37;
  localparam int unsigned END_READ = 34;

  logic                       clk;
  logic                       rst_n;
  head_tap_t                  foe_pll_tap;
  logic signed [  FREQ_W-1:0] foe_pll_correction;
  logic signed [  FREQ_W-1:0] foe_pll_window;
  logic                       xin_pll_next_buf;
  logic                       xin_pll_accept;
  lane_ctl_t                  xin_pll_ctl;
  beat_t                      xin_pll_data;
  sf_tag_t                    xin_pll_tag;
  lane_ctl_t                  pll_bps_ctl;
  lanes_pq_t                  pll_bps_pq;
  sf_tag_t                    pll_bps_tag;
  pll_stat_t                  pll_mon_stat;
  iq_stat_t                   iq_mon_stat;
  angles_t                    pll_slip_end;
  sof_head_t                  pll_xout_head;
  lock_flags_t                pll_slip_lock;

  logic        [        63:0] sched_mem         [       MAX_CYCLES];
  logic        [       215:0] frame_mem         [       MAX_FRAMES];
  logic        [       215:0] head_mem          [        MAX_HEADS];
  logic        [40*LANES-1:0] data_mem          [ MAX_FRAMES*S_MAX];
  logic        [96*LANES-1:0] exp_mem           [ MAX_FRAMES*S_MAX];
  logic        [       135:0] block_mem         [MAX_FRAMES*BLOCKS];
  logic        [       111:0] stat_mem          [       MAX_FRAMES];
  angles_t                    end_mem           [       MAX_FRAMES];
  logic        [        17:0] sof_head_mem      [        MAX_HEADS];
  logic        [        31:0] meta_mem          [             META];
  logic        [ 4*LANES-1:0] lock_mem          [MAX_FRAMES*SEGMENTS];

  int unsigned                cycles;
  int unsigned                frames;
  int unsigned                errors;
  int unsigned                symbols_checked;
  int unsigned                blocks_checked;
  int unsigned                stats_checked;
  int                         out_frame;
  int                         out_first_count;
  int                         out_last_frame;
  int unsigned                out_last_count;
  int                         frame_queue       [                $];
  int                         lane_frame;
  int                         stat_frame;
  int                         block_pending;
  int unsigned                block_count;
  int unsigned                sat_count;
  int unsigned                held_count;
  int                         delay_found;
  logic                       delay_armed;
  int                         sof_queue         [                $];
  int                         sof_cycle         [                $];
  int                         sof_delay;
  int unsigned                ends_checked;
  int unsigned                sof_heads_checked;
  int unsigned                locks_checked;
  int unsigned                locks_set;
  int                         lock_due          [                $];
  int                         lock_line         [                $];
  int                         lock_parity       [                $];
  logic                       lock_read         [                $];
  int                         now;
  string                      vec;
  string                      name;

  lds_pll dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .foe_pll_tap     (foe_pll_tap),
      .foe_pll_correction(foe_pll_correction),
      .foe_pll_window    (foe_pll_window),
      .xin_pll_next_buf(xin_pll_next_buf),
      .xin_pll_accept  (xin_pll_accept),
      .xin_pll_ctl     (xin_pll_ctl),
      .xin_pll_data    (xin_pll_data),
      .xin_pll_tag     (xin_pll_tag),
      .pll_bps_ctl     (pll_bps_ctl),
      .pll_bps_pq      (pll_bps_pq),
      .pll_bps_tag     (pll_bps_tag),
      .pll_slip_end    (pll_slip_end),
      .pll_slip_lock   (pll_slip_lock),
      .pll_xout_head   (pll_xout_head),
      .pll_mon_stat    (pll_mon_stat),
      .iq_mon_stat     (iq_mon_stat)
  );

  function automatic sf_tag_t frame_tag(input int frame);
    logic [215:0] line;
    sf_tag_t tag;
    line = frame_mem[frame];
    tag = '0;
    tag.hdr.cfg.fmt = fmt_e'(line[1:0]);
    tag.hdr.cfg.s_half = line[2];
    tag.hdr.cfg.pll_kp = line[6:3];
    tag.hdr.cfg.pll_ki = line[10:7];
    tag.hdr.cfg.pll_joint = line[11];
    tag.hdr.cfg.iq_mu = line[15:12];
    tag.hdr.cfg.iq_freeze = line[17:16];
    tag.hdr.cfg.iq_load = line[18];
    tag.hdr.first_after_lock = line[19];
    tag.hdr.foe_delta = line[37:20];
    tag.hdr.cfg.iq_c = line[191:64];
    tag.hdr.cfg.p_sel = p_sel_e'(line[57:56]);
    tag.hdr.cfg.seed = 15'h1ace;
    tag.sb_lfsr[0] = LFSR_W'(frame);
    return tag;
  endfunction

  function automatic head_tap_t head_tap(input int index, input logic sof);
    logic [215:0] line;
    head_tap_t tap;
    line = head_mem[index];
    tap.valid = 1'b1;
    tap.sof = sof;
    tap.sb_first = 1'b1;
    tap.beat = '0;
    tap.head = line[159:0];
    tap.phase = line[179:160];
    tap.freq = line[197:180];
    tap.sb_lfsr = line[212:198];
    return tap;
  endfunction

  function automatic real frobenius(input cmat_t [POLS-1:0] c, input int pol);
    real diff;
    real norm;
    diff = 0.0;
    norm = 0.0;
    for (int n = 0; n < 4; n++) begin
      real value;
      real target;
      value  = real'($signed(c[pol][n]));
      target = real'($signed(meta_mem[4+4*pol+n][15:0]));
      diff += (value - target) * (value - target);
      norm += target * target;
    end
    return $sqrt(diff / norm);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("vec=%s", vec) || !$value$plusargs("case=%s", name)) begin
      $fatal(1, "FAIL +vec and +case are required");
    end
    vec = {vec, "/", name};
    $readmemh({vec, "/meta.hex"}, meta_mem);
    $readmemh({vec, "/sched.hex"}, sched_mem);
    $readmemh({vec, "/frame.hex"}, frame_mem);
    $readmemh({vec, "/head.hex"}, head_mem);
    $readmemh({vec, "/data.hex"}, data_mem);
    $readmemh({vec, "/exp.hex"}, exp_mem);
    $readmemh({vec, "/block.hex"}, block_mem);
    $readmemh({vec, "/stat.hex"}, stat_mem);
    $readmemh({vec, "/end.hex"}, end_mem);
    $readmemh({vec, "/sof_head.hex"}, sof_head_mem);
    $readmemh({vec, "/lock.hex"}, lock_mem);
    cycles = meta_mem[0];
    frames = meta_mem[1];
    if (cycles > MAX_CYCLES || frames > MAX_FRAMES) begin
      $fatal(1, "FAIL vector set too large");
    end
  end

  // stimulus and checks, on the falling edge
  initial begin
    errors = 0;
    symbols_checked = 0;
    blocks_checked = 0;
    stats_checked = 0;
    out_frame = -1;
    out_first_count = 0;
    out_last_frame = -1;
    out_last_count = 0;
    lane_frame = -1;
    stat_frame = 0;
    block_pending = -1;
    block_count = 0;
    sat_count = 0;
    held_count = 0;
    delay_found = -1;
    delay_armed = 1'b0;
    sof_delay = -1;
    ends_checked = 0;
    sof_heads_checked = 0;
    locks_checked = 0;
    locks_set = 0;
    now = 0;
    rst_n = 1'b0;
    foe_pll_tap = '0;
    foe_pll_correction = '0;
    foe_pll_window = '0;
    xin_pll_next_buf = 1'b0;
    xin_pll_accept = 1'b0;
    xin_pll_ctl = '0;
    xin_pll_data = '0;
    xin_pll_tag = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      logic [63:0] event_word;
      @(negedge clk);
      now = int'(cycle);
      check_outputs();

      event_word = sched_mem[cycle];
      rst_n = !event_word[48];
      if (event_word[48]) begin
        frame_queue.delete();
        block_pending = -1;
        sof_queue.delete();
        sof_cycle.delete();
        lock_due.delete();
        lock_line.delete();
        lock_parity.delete();
        lock_read.delete();
        foe_pll_correction = '0;
        foe_pll_window = '0;
      end
      if (event_word[49]) begin
        foe_pll_correction = frame_mem[int'(event_word[57:50])][55:38];
        foe_pll_window = frame_mem[int'(event_word[57:50])][209:192];
      end
      foe_pll_tap = '0;
      if (event_word[0]) begin
        foe_pll_tap = head_tap(int'(event_word[39:24]), event_word[2]);
        if (event_word[2]) begin
          sof_queue.push_back(int'(event_word[39:24]));
          sof_cycle.push_back(int'(cycle));
        end
      end
      xin_pll_accept = event_word[3];
      xin_pll_next_buf = event_word[4];
      xin_pll_ctl = '0;
      if (event_word[5]) begin
        int frame;
        int j;
        frame = int'(event_word[47:40]);
        j = int'(event_word[17:9]);
        xin_pll_ctl.valid = 1'b1;
        xin_pll_ctl.first = event_word[6];
        xin_pll_ctl.last = event_word[7];
        xin_pll_ctl.buf_id = event_word[8];
        xin_pll_ctl.j = SYM_W'(j);
        xin_pll_data = data_mem[frame*S_MAX+j];
        if (event_word[6]) begin
          lane_frame  = frame;
          xin_pll_tag = frame_tag(frame);
          frame_queue.push_back(frame);
        end
        if (j % 16 == 0) begin
          block_pending = frame * BLOCKS + j / 16;
        end
      end else begin
        xin_pll_data = 'x;
      end
    end

    repeat (40) begin
      @(negedge clk);
      now++;
      check_outputs();
    end
    if (sof_queue.size() != 0 || sof_heads_checked == 0) begin
      $display("FAIL %0d sof head phases seen, %0d not seen", sof_heads_checked, sof_queue.size());
      errors++;
    end
    if (ends_checked != out_last_count) begin
      $display("FAIL %0d end phase differences checked, %0d superframes completed", ends_checked,
               out_last_count);
      errors++;
    end
    $display(
        "checked %0d end phase differences and %0d sof head phases, %0d cycles after their tap",
        ends_checked, sof_heads_checked, sof_delay);
    if (lock_due.size() != 0 || locks_checked == 0) begin
      $display("FAIL %0d lock flag checks made, %0d not made", locks_checked, lock_due.size());
      errors++;
    end
    $display("checked %0d lock flag words, %0d flags set", locks_checked, locks_set);

    if (out_first_count != int'(frames) || out_last_count != frames - meta_mem[13]) begin
      $display("FAIL %0d superframes started and %0d completed at the output, %0d expected",
               out_first_count, out_last_count, frames);
      errors++;
    end
    if (stats_checked != out_last_count) begin
      $display("FAIL %0d statistics pulses, %0d expected", stats_checked, out_last_count);
      errors++;
    end
    if (meta_mem[2] != 0) begin
      if (delay_found < 0) begin
        $display("FAIL loop delay not observed");
        errors++;
      end else begin
        $display("loop delay measured: error of symbol %0d first acts on symbol %0d, %0d symbols",
                 meta_mem[2], int'(meta_mem[2]) + delay_found, delay_found);
        if (delay_found != LOOP_DELAY) begin
          $display("FAIL loop delay %0d, %0d required", delay_found, LOOP_DELAY);
          errors++;
        end
      end
    end
    if (meta_mem[3] != 0 && blocks_checked < meta_mem[3]) begin
      $display("FAIL convergence point not reached");
      errors++;
    end
    if (held_count < meta_mem[14]) begin
      $display("FAIL %0d updates with held off-diagonal terms, at least %0d expected", held_count,
               meta_mem[14]);
      errors++;
    end
    if (sat_count < meta_mem[12]) begin
      $display("FAIL %0d saturated C updates, at least %0d expected", sat_count, meta_mem[12]);
      errors++;
    end
    $display(
        "checked %0d lane clocks, %0d block starts, %0d statistics, %0d saturated C updates, %0d held",
        symbols_checked, blocks_checked, stats_checked, sat_count, held_count);
    if (errors == 0 && symbols_checked > 0 && blocks_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

  // a flag of segment s is first checked in the cycle in which symbol (s + 1) P + 1 leaves, or two cycles after the
  // last symbol, and again in the cycle in which lds_slip reads it
  task automatic schedule_lock(input int line, input int segment);
    int first;
    first = pll_bps_ctl.last ? now + 2 : now;
    lock_due.push_back(first);
    lock_line.push_back(line);
    lock_parity.push_back(segment % 2);
    lock_read.push_back(1'b0);
    lock_due.push_back(first + (pll_bps_ctl.last ? END_READ : SIDE_READ));
    lock_line.push_back(line);
    lock_parity.push_back(segment % 2);
    lock_read.push_back(1'b1);
  endtask

  task automatic check_locks();
    for (int index = lock_due.size() - 1; index >= 0; index--) begin
      if (lock_due[index] == now) begin
        logic [2*LANES-1:0] got;
        logic [2*LANES-1:0] expected;
        expected = lock_read[index] ? lock_mem[lock_line[index]][2*LANES-1:0] :
            lock_mem[lock_line[index]][4*LANES-1:2*LANES];
        for (int pol = 0; pol < POLS; pol++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            got[pol*LANES+lane] = pll_slip_lock[pol][lane][lock_parity[index]];
          end
        end
        if (got != expected) begin
          $display("FAIL lock flags of superframe %0d segment %0d got %h expected %h",
                   lock_line[index] / SEGMENTS, lock_line[index] % SEGMENTS, got, expected);
          errors++;
        end
        locks_checked++;
        locks_set += $countones(got);
        lock_due.delete(index);
        lock_line.delete(index);
        lock_parity.delete(index);
        lock_read.delete(index);
      end
    end
  endtask

  task automatic check_outputs();
    check_locks();
    if (pll_bps_ctl.valid) begin
      logic [96*LANES-1:0] expected;
      if (pll_bps_ctl.first) begin
        if (frame_queue.size() == 0) begin
          $fatal(1, "FAIL output superframe that never entered");
        end
        out_frame = frame_queue.pop_front();
        out_first_count++;
        if (pll_bps_tag.hdr != frame_tag(out_frame).hdr) begin
          $display("FAIL tag of superframe %0d at the output", out_frame);
          errors++;
        end
      end
      expected = exp_mem[out_frame*S_MAX+int'(pll_bps_ctl.j)];
      if (pll_bps_pq != expected) begin
        errors++;
        if (errors < 10) begin
          for (int pol = 0; pol < POLS; pol++) begin
            for (int lane = 0; lane < LANES; lane++) begin
              logic [47:0] got;
              logic [47:0] want;
              got  = pll_bps_pq[48*(pol*LANES+lane)+:48];
              want = expected[48*(pol*LANES+lane)+:48];
              if (got != want) begin
                $display("FAIL superframe %0d j %0d pol %0d lane %0d got %h expected %h",
                         out_frame, pll_bps_ctl.j, pol, lane, got, want);
              end
            end
          end
        end
      end
      symbols_checked++;
      begin
        int p_len;
        int j;
        p_len = 32 << frame_mem[out_frame][57:56];
        j = int'(pll_bps_ctl.j);
        if (j > 1 && j % p_len == 1) begin
          schedule_lock(out_frame * SEGMENTS + j / p_len - 1, j / p_len - 1);
        end
        if (pll_bps_ctl.last) begin
          schedule_lock(out_frame * SEGMENTS + (j + 1) / p_len - 1, (j + 1) / p_len - 1);
        end
        check_locks();
      end
      if (pll_bps_ctl.last) begin
        out_last_frame = out_frame;
        out_last_count++;
        if (pll_slip_end != end_mem[out_frame]) begin
          $display("FAIL end phase difference of superframe %0d got %h expected %h", out_frame,
                   pll_slip_end, end_mem[out_frame]);
          errors++;
        end
        ends_checked++;
      end
    end

    // head phase of every sof tap, once and in order, at one fixed delay
    if (pll_xout_head.valid) begin
      if (sof_queue.size() == 0) begin
        $display("FAIL sof head phase without a sof tap");
        errors++;
      end else begin
        int index;
        int delay;
        index = sof_queue.pop_front();
        delay = now - sof_cycle.pop_front();
        if (pll_xout_head.phase != sof_head_mem[index]) begin
          $display("FAIL sof head phase of tap %0d got %h expected %h", index, pll_xout_head.phase,
                   sof_head_mem[index]);
          errors++;
        end
        if (sof_delay >= 0 && delay != sof_delay) begin
          $display("FAIL sof head phase %0d cycles after its tap, earlier %0d", delay, sof_delay);
          errors++;
        end
        sof_delay = delay;
        sof_heads_checked++;
      end
    end

    if (block_pending >= 0) begin
      logic [135:0] line;
      line = block_mem[block_pending];
      if (iq_mon_stat.c != line[127:0] || iq_mon_stat.update != line[129:128] ||
          iq_mon_stat.sat != line[131:130]) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL C at block %0d got %h %b %b expected %h %b %b", block_pending,
                   iq_mon_stat.c, iq_mon_stat.update, iq_mon_stat.sat, line[127:0], line[129:128],
                   line[131:130]);
        end
      end
      blocks_checked++;
      block_count++;
      sat_count += $countones(iq_mon_stat.sat);
      held_count += $countones(line[133:132]);
      if (meta_mem[3] != 0 && block_count == meta_mem[3]) begin
        real error_x;
        real error_y;
        error_x = frobenius(iq_mon_stat.c, 0);
        error_y = frobenius(iq_mon_stat.c, 1);
        $display(
            "C after %0d lane clocks (%0d symbols per polarization at LANES = 128): %.2f%% and %.2f%% from the target",
            16 * block_count, 16 * 128 * block_count, 100.0 * error_x, 100.0 * error_y);
        if (error_x > 0.02 || error_y > 0.02) begin
          $display("FAIL C not within 2%% of the target");
          errors++;
        end
      end
      block_pending = -1;
    end

    if (pll_mon_stat.valid) begin
      logic [111:0] line;
      stat_frame = out_last_frame;
      line = stat_mem[stat_frame];
      if (pll_mon_stat.err_sq[0] != line[47:0] || pll_mon_stat.err_sq[1] != line[95:48] ||
          pll_mon_stat.count[0] != line[111:96] || pll_mon_stat.count[1] != line[111:96]) begin
        $display("FAIL statistics of superframe %0d got %h %h %0d expected %h %h %0d", stat_frame,
                 pll_mon_stat.err_sq[0], pll_mon_stat.err_sq[1], pll_mon_stat.count[0], line[47:0],
                 line[95:48], line[111:96]);
        errors++;
      end
      stats_checked++;
    end
  endtask

  // loop delay, from two lanes that differ only by a phase step
  always @(posedge clk) begin
    if (meta_mem[2] != 0 && lane_frame == int'(frames) - 1 && dut.ctl_q[1].valid) begin
      if (dut.ctl_q[1].first) begin
        delay_armed = 1'b1;
      end
      if (delay_armed && delay_found < 0 &&
          dut.g_pol[0].g_lane[0].u_lane.phase_q != dut.g_pol[0].g_lane[1].u_lane.phase_q) begin
        delay_found = int'(dut.ctl_q[1].j) - int'(meta_mem[2]);
      end
    end
  end

  // watchdog
  initial begin
    #(10 * (MAX_CYCLES + 1000));
    $display("FAIL watchdog");
    $finish;
  end

endmodule
