module lds_directed_chk;
  import lds_pkg::*;

  localparam int unsigned SLOTS = POLS * LANES;
  localparam int unsigned SEGMENTS_MAX = S_MAX / 32;
  localparam int unsigned SETTLE_CYCLES = 3 * S_MAX + 300;

  // case keys
  int min_out_beats;
  int segment_check;
  int clean_from_beat;
  int clean_s;
  int blank_superframe;
  int blank_taps_expected;
  int blank_noise_expected;
  int model_ber_errors;
  int model_ber_bits;
  int reference_ber_errors;
  int reference_ber_bits;
  int erasure_count;
  int erasure_limit_permille;
  int model_erased_segments;
  int model_counted_segments;
  int window_check;
  int head_superframe;
  int head_sub_block;
  int head_expect_erased;
  int first_dropped;
  int require_first_dropped;
  int meta_s;
  int meta_p;
  int foe_center;
  int foe_limit;
  int foe_fail_window;
  int moved_check;
  int zero_check;
  int foe_refuse_window;
  int foe_words;

  // progress
  int unsigned beat = 0;
  int unsigned in_beat = 0;
  int unsigned superframe = 0;
  int unsigned sf_beat = 0;
  bit sf_all_erased = 1'b1;
  int unsigned sf_first_cycle = 0;
  bit recover_seen = 1'b0;
  int unsigned recover_cycle = 0;
  bit data_seen = 1'b0;
  int unsigned data_cycle = 0;
  int unsigned data_superframe = 0;
  bit keys_read = 1'b0;
  bit checks_done = 1'b0;
  int unsigned segment_errors[POLS][LANES][SEGMENTS_MAX];
  int unsigned segment_bits[POLS][LANES][SEGMENTS_MAX];
  // a commit of S changes the sub-block layout, so the counts wait for the length of the superframe
  int unsigned slot_errors[S_MAX][SLOTS];
  int unsigned slot_bits[S_MAX][SLOTS];
  int unsigned wrong_segments = 0;
  int unsigned sf_erased_segments = 0;
  int unsigned erased_segments[$];
  logic [SLOTS-1:0] window_mem[int];
  longint unsigned window_bits = 0;
  longint unsigned window_errors = 0;
  logic [SLOTS-1:0] moved_mem[int];
  int unsigned moved_slots = 0;
  int unsigned moved_unerased = 0;
  string moved_first;
  logic [SLOTS-1:0] zero_mem[int];
  int unsigned zero_slots = 0;
  int unsigned zero_unerased = 0;
  string zero_first;
  int unsigned head_slots = 0;
  int unsigned head_erased = 0;
  int unsigned foe_updates = 0;
  int unsigned foe_far_words = 0;
  int unsigned foe_checked_windows = 0;
  bit foe_forced = 1'b0;
  bit foe_failed_seen = 1'b0;
  bit foe_refused = 1'b0;
  bit foe_refused_seen = 1'b0;
  logic signed [FREQ_W-1:0] foe_word_mem[int];
  int unsigned foe_words_seen = 0;

  // the first superframe after the relock, taken at its first and last output beat
  logic [POLS-1:0][1:0][SKEW_TAPS-1:0][TAP_W-1:0] blank_taps;
  logic [POLS-1:0][NOISE_W-1:0] blank_noise;
  bit blank_seen = 1'b0;
  int unsigned blank_unerased = 0;
  int unsigned blank_llrs = 0;
  bit blank_taps_moved = 1'b0;
  bit blank_noise_moved = 1'b0;

  function automatic void read_keys();
    meta_s = tb.meta_key("s", 0);
    meta_p = tb.meta_key("p", 0);
    min_out_beats = tb.meta_key("min_out_beats", -1);
    segment_check = tb.meta_key("segment_check", 0);
    clean_from_beat = tb.meta_key("clean_from_beat", -1);
    clean_s = tb.meta_key("clean_s", meta_s);
    blank_superframe = tb.meta_key("blank_superframe", -1);
    blank_taps_expected = tb.meta_key("blank_taps_expected", 1);
    blank_noise_expected = tb.meta_key("blank_noise_expected", 1);
    model_ber_errors = tb.meta_key("model_ber_errors", -1);
    model_ber_bits = tb.meta_key("model_ber_bits", -1);
    reference_ber_errors = tb.meta_key("reference_ber_errors", -1);
    reference_ber_bits = tb.meta_key("reference_ber_bits", -1);
    erasure_count = tb.meta_key("erasure_count", 0);
    erasure_limit_permille = tb.meta_key("erasure_limit_permille", -1);
    model_erased_segments = tb.meta_key("model_erased_segments", -1);
    model_counted_segments = tb.meta_key("model_counted_segments", -1);
    window_check = tb.meta_key("window_check", 0);
    head_superframe = tb.meta_key("head_superframe", -1);
    head_sub_block = tb.meta_key("head_sub_block", -1);
    head_expect_erased = tb.meta_key("head_expect_erased", -1);
    first_dropped = tb.meta_key("first_dropped", -1);
    require_first_dropped = tb.meta_key("require_first_dropped", 0);
    foe_center = tb.meta_key("foe_center", 0);
    foe_limit = tb.meta_key("foe_limit", -1);
    foe_fail_window = tb.meta_key("foe_fail_window", 0);
    moved_check = tb.meta_key("moved_check", 0);
    zero_check = tb.meta_key("zero_check", 0);
    foe_refuse_window = tb.meta_key("foe_refuse_window", 0);
    foe_words = tb.meta_key("foe_words", -1);
    if (foe_words > 0) $readmemh({tb.vec_dir, "/foe_words.hex"}, foe_word_mem, 0, foe_words - 1);
    if (window_check != 0 && tb.meta_out_beats > 0)
      $readmemh({tb.vec_dir, "/window_mask.hex"}, window_mem, 0, tb.meta_out_beats - 1);
    if (moved_check != 0 && tb.meta_out_beats > 0)
      $readmemh({tb.vec_dir, "/moved_mask.hex"}, moved_mem, 0, tb.meta_out_beats - 1);
    if (zero_check != 0 && tb.meta_out_beats > 0)
      $readmemh({tb.vec_dir, "/zero_mask.hex"}, zero_mem, 0, tb.meta_out_beats - 1);
    keys_read = 1'b1;
  endfunction

  function automatic void clear_segments();
    foreach (segment_errors[pol, lane, seg]) begin
      segment_errors[pol][lane][seg] = 0;
      segment_bits[pol][lane][seg] = 0;
    end
    foreach (slot_bits[row, slot]) begin
      slot_errors[row][slot] = 0;
      slot_bits[row][slot] = 0;
    end
  endfunction

  // a segment turned by a quarter or half turn gets about half of its bits wrong, noise a few at most
  function automatic void judge_segments(int unsigned s);
    int unsigned block_beats;
    int unsigned lane;
    int unsigned seg;

    if (s < LANES || s % LANES != 0) begin
      tb.fail($sformatf("output superframe %0d has %0d beats, not a whole number of sub-blocks", superframe, s));
      clear_segments();
      return;
    end
    block_beats = s / LANES;
    for (int unsigned row = 0; row < s; row++) begin
      lane = row / block_beats;
      for (int pol = 0; pol < int'(POLS); pol++) begin
        for (int i = 0; i < int'(LANES); i++) begin
          seg = ((row % block_beats) * LANES + i) / meta_p;
          segment_bits[pol][lane][seg] += slot_bits[row][pol * LANES + i];
          segment_errors[pol][lane][seg] += slot_errors[row][pol * LANES + i];
        end
      end
    end

    foreach (segment_bits[pol, lane, seg]) begin
      if (segment_bits[pol][lane][seg] >= 16 && 4 * segment_errors[pol][lane][seg] > segment_bits[pol][lane][seg]) begin
        wrong_segments++;
        tb.fail($sformatf("output superframe %0d pol %s sub-block %0d segment %0d: %0d of %0d bits wrong without erasure",
                          superframe, (pol == 1) ? "Y" : "X", lane, seg, segment_errors[pol][lane][seg],
                          segment_bits[pol][lane][seg]));
      end
    end
    clear_segments();
  endfunction

  function automatic void count_segments();
    int unsigned bits_per_symbol;
    logic signed [LLR_W-1:0] llr;
    bits_per_symbol = 2 * ((tb.meta_fmt == 2) ? 3 : (tb.meta_fmt == 1) ? 2 : 1);
    if (sf_beat >= S_MAX) begin
      tb.fail($sformatf("output superframe %0d runs past %0d beats", superframe, S_MAX));
      return;
    end
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      if (!tb.tx_mask_mem[beat][slot] || tb.m_axis_tuser[2*slot+1]) continue;
      for (int b = 0; b < int'(bits_per_symbol); b++) begin
        llr = tb.m_axis_tdata[(slot*LLR_N+b)*LLR_W+:LLR_W];
        slot_bits[sf_beat][slot]++;
        if ((llr < 0) != tb.tx_bits_mem[beat][slot*LLR_N+b]) slot_errors[sf_beat][slot]++;
      end
    end
  endfunction

  // slots of the case's windows, counted one by one because a window can be too short for the segment check
  function automatic void count_window();
    int unsigned bits_per_symbol;
    int unsigned slot;
    logic signed [LLR_W-1:0] llr;
    if (!window_mem.exists(beat)) return;
    bits_per_symbol = 2 * ((tb.meta_fmt == 2) ? 3 : (tb.meta_fmt == 1) ? 2 : 1);
    for (slot = 0; slot < SLOTS; slot++) begin
      if (!window_mem[beat][slot] || tb.m_axis_tuser[2*slot+1]) continue;
      for (int b = 0; b < int'(bits_per_symbol); b++) begin
        llr = tb.m_axis_tdata[(slot*LLR_N+b)*LLR_W+:LLR_W];
        window_bits++;
        if ((llr < 0) != tb.tx_bits_mem[beat][slot*LLR_N+b]) window_errors++;
      end
    end
  endfunction

  // marked data slots that must leave erased, such as moved symbols or a silence
  function automatic void count_marked(input logic [SLOTS-1:0] marked, inout int unsigned slots,
                                       inout int unsigned unerased, inout string first);
    int unsigned block_beats;
    block_beats = meta_s / LANES;
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      if (!marked[slot]) continue;
      slots++;
      if (tb.m_axis_tuser[2*slot+1]) continue;
      if (unerased == 0)
        first = $sformatf("output superframe %0d pol %s sub-block %0d symbol %0d", superframe,
                          (slot >= int'(LANES)) ? "Y" : "X", sf_beat / block_beats,
                          (sf_beat % block_beats) * LANES + slot % LANES);
      unerased++;
    end
  endfunction

  // every slot of a segment carries the erasure of the segment, so its opening slot stands for it
  function automatic int unsigned count_erased();
    int unsigned block_beats;
    int unsigned count;
    block_beats = meta_s / LANES;
    count = 0;
    for (int pol = 0; pol < int'(POLS); pol++) begin
      for (int i = 0; i < int'(LANES); i++) begin
        if (((sf_beat % block_beats) * LANES + i) % meta_p == 0 && tb.m_axis_tuser[2*(pol*LANES+i)+1]) count++;
      end
    end
    return count;
  endfunction

  // input beats as the dut sees them
  always @(negedge tb.clk) begin
    if (keys_read && tb.stream_started && !tb.stream_done && tb.s_axis_tvalid) begin
      if (clean_from_beat >= 0 && in_beat == clean_from_beat) begin
        recover_seen = 1'b1;
        recover_cycle = tb.cycle;
      end
      in_beat++;
    end
  end

  // FOE words from the second update of each lock on, which must lie within the alias limit of the carrier
  always @(negedge tb.clk) begin
    if (!tb.rst_n || tb.dut.fsync_foe_hit) begin
      foe_updates = 0;
    end else if (keys_read && foe_limit >= 0 && tb.dut.foe_mon_stat.update) begin
      foe_updates++;
      if (foe_updates >= 2 && (int'(tb.dut.foe_mon_stat.word) > foe_center + foe_limit ||
                               int'(tb.dut.foe_mon_stat.word) < foe_center - foe_limit)) begin
        foe_far_words++;
        tb.fail($sformatf("FOE word %0d at cycle %0d lies more than %0d words from %0d",
                          int'(tb.dut.foe_mon_stat.word), tb.cycle, foe_limit, foe_center));
      end
    end
  end

  // the word after every FOE update against the model
  always @(negedge tb.clk) begin
    if (tb.rst_n && keys_read && foe_words >= 0 && tb.dut.foe_mon_stat.update) begin
      if (int'(foe_words_seen) >= foe_words)
        tb.fail($sformatf("FOE update %0d at cycle %0d, the model makes %0d", foe_words_seen + 1, tb.cycle,
                          foe_words));
      else if (tb.dut.foe_mon_stat.word != foe_word_mem[foe_words_seen])
        tb.fail($sformatf("FOE update %0d at cycle %0d gives word %0d, model %0d", foe_words_seen + 1, tb.cycle,
                          int'(tb.dut.foe_mon_stat.word), int'(foe_word_mem[foe_words_seen])));
      foe_words_seen++;
    end
  end

  // the FOE check of one window forced to fail, as the model does for this case
  always @(negedge tb.clk) begin
    if (foe_forced) begin
      release tb.dut.u_foe.u_update.failed;
      foe_forced = 1'b0;
    end
    if (keys_read && foe_fail_window > 0 && tb.dut.foe_mon_stat.checked) begin
      foe_checked_windows++;
      if (foe_checked_windows == foe_fail_window && !tb.dut.foe_mon_stat.failed)
        tb.fail($sformatf("the FOE update of checked window %0d at cycle %0d did not fail", foe_fail_window,
                          tb.cycle));
      if (foe_checked_windows == foe_fail_window) foe_failed_seen = 1'b1;
      if (foe_checked_windows == foe_refuse_window && tb.dut.foe_mon_stat.failed)
        tb.fail($sformatf("the FOE update of checked window %0d at cycle %0d failed right after a failure",
                          foe_refuse_window, tb.cycle));
      if (foe_checked_windows == foe_refuse_window) foe_refused_seen = 1'b1;
    end
    // At S = S_MAX both close beats start an update and the boundary applies the later one, so every checked
    // result is forced until the window has been applied.
    if (keys_read && foe_fail_window > 0 && foe_checked_windows + 1 == foe_fail_window &&
        tb.dut.u_foe.u_update.valid_q[4] && tb.dut.u_foe.u_update.checked) begin
      force tb.dut.u_foe.u_update.failed = 1'b1;
      foe_forced = 1'b1;
    end
  end

  // every vote of the window after the forced failure refused, so that only the rule after a failure passes it
  always @(negedge tb.clk) begin
    if (foe_refused) begin
      release tb.dut.u_foe.u_update.mixed_passes;
      release tb.dut.u_foe.u_update.current_angle;
      foe_refused = 1'b0;
    end
    if (keys_read && foe_refuse_window > 0 && foe_checked_windows + 1 == foe_refuse_window &&
        tb.dut.u_foe.u_update.valid_q[4] && tb.dut.u_foe.u_update.checked) begin
      force tb.dut.u_foe.u_update.mixed_passes = 1'b0;
      force tb.dut.u_foe.u_update.current_angle = 1'b0;
      foe_refused = 1'b1;
    end
  end

  // output superframes, restarted by a reset because it loses every superframe in flight
  always @(negedge tb.clk) begin
    if (!tb.rst_n) begin
      sf_beat = 0;
      clear_segments();
    end else if (keys_read && tb.stream_started && tb.m_axis_tvalid) begin
      if (sf_beat == 0) begin
        sf_first_cycle = tb.cycle;
        sf_all_erased = 1'b1;
        sf_erased_segments = 0;
        if (int'(superframe) == blank_superframe) begin
          blank_seen  = 1'b1;
          blank_taps  = tb.dut.u_skew.taps;
          blank_noise = tb.dut.u_demap.u_noise.est_q;
        end
      end
      if (erasure_count != 0 && meta_s > 0 && meta_p > 0) sf_erased_segments += count_erased();
      for (int slot = 0; slot < int'(SLOTS); slot++) if (!tb.m_axis_tuser[2*slot+1]) sf_all_erased = 1'b0;
      if (int'(superframe) == blank_superframe) begin
        for (int slot = 0; slot < int'(SLOTS); slot++) if (!tb.m_axis_tuser[2*slot+1]) blank_unerased++;
        if (tb.m_axis_tdata != '0) blank_llrs++;
        if (tb.m_axis_tlast) begin
          blank_taps_moved  = tb.dut.u_skew.taps != blank_taps;
          blank_noise_moved = tb.dut.u_demap.u_noise.est_q != blank_noise;
        end
      end
      if (segment_check != 0 && beat < tb.meta_out_beats && meta_s > 0 && meta_p > 0) count_segments();
      if (window_check != 0 && beat < tb.meta_out_beats) count_window();
      if (moved_check != 0 && beat < tb.meta_out_beats && meta_s > 0 && moved_mem.exists(beat))
        count_marked(moved_mem[beat], moved_slots, moved_unerased, moved_first);
      if (zero_check != 0 && beat < tb.meta_out_beats && meta_s > 0 && zero_mem.exists(beat))
        count_marked(zero_mem[beat], zero_slots, zero_unerased, zero_first);
      // the missed head erases its own sub-block and the one before it
      if (int'(superframe) == head_superframe && meta_s > 0 &&
          (head_sub_block - int'(sf_beat / (meta_s / LANES))) inside {0, 1}) begin
        for (int slot = 0; slot < int'(SLOTS); slot++) begin
          head_slots++;
          if (tb.m_axis_tuser[2*slot+1]) head_erased++;
        end
      end
      sf_beat++;
      if (tb.m_axis_tlast) begin
        if (segment_check != 0) judge_segments(sf_beat);
        // a superframe entered at its first output cycle minus the measured latency
        if (!sf_all_erased && recover_seen && !data_seen && tb.latency_out_seen &&
            sf_first_cycle >= recover_cycle + tb.latency) begin
          data_seen = 1'b1;
          data_cycle = sf_first_cycle - tb.latency;
          data_superframe = superframe;
        end
        erased_segments.push_back(sf_erased_segments);
        superframe++;
        sf_beat = 0;
      end
      beat++;
    end
  end

  // closing checks, made while the testbench drains
  task automatic final_checks();
    int unsigned limit;
    real rtl_ber;
    real reference_ber;

    if (min_out_beats >= 0 && tb.meta_out_beats < min_out_beats)
      tb.fail($sformatf("model predicts %0d output beats, the case needs at least %0d", tb.meta_out_beats,
                        min_out_beats));

    if (segment_check != 0) $display("segment check: %0d output superframes, %0d wrong segments", superframe,
                                     wrong_segments);

    // a quarter or half turn gets about half of the bits wrong
    if (window_check != 0) begin
      $display("window check: %0d of %0d bits wrong without erasure", window_errors, window_bits);
      if (window_bits >= 8 && 4 * window_errors > window_bits)
        tb.fail($sformatf("window check: %0d of %0d bits wrong without erasure", window_errors, window_bits));
    end

    if (moved_check != 0) begin
      $display("moved check: %0d of %0d moved data slots left without erasure", moved_unerased, moved_slots);
      if (moved_unerased != 0)
        tb.fail($sformatf("%0d moved data slots left without erasure, the first at %s", moved_unerased, moved_first));
    end

    if (zero_check != 0) begin
      $display("zero check: %0d of %0d data slots of the silence left without erasure", zero_unerased, zero_slots);
      if (zero_slots == 0) tb.fail("no data slot of the silence left the block");
      else if (zero_unerased != 0)
        tb.fail($sformatf("%0d data slots of the silence left without erasure, the first at %s", zero_unerased,
                          zero_first));
    end

    if (head_superframe >= 0) begin
      $display("missed head: output superframe %0d sub-block %0d, %0d of %0d slots of it and the sub-block before erased, expected %s",
               head_superframe, head_sub_block, head_erased, head_slots, (head_expect_erased != 0) ? "all" : "none");
      if (head_slots == 0) tb.fail("the sub-blocks of the missed head never left");
      else if ((head_expect_erased != 0) ? (head_erased != head_slots) : (head_erased != 0))
        tb.fail($sformatf("missed head: %0d of %0d slots erased, expected %s", head_erased, head_slots,
                          (head_expect_erased != 0) ? "all" : "none"));
    end

    if (clean_from_beat >= 0) begin
      limit = 3 * clean_s;
      if (!recover_seen) tb.fail($sformatf("input beat %0d never entered", clean_from_beat));
      else if (!data_seen) tb.fail("no output superframe with data after the disturbance");
      else begin
        $display("first superframe with data: output superframe %0d, entered %0d cycles after input beat %0d, limit below %0d",
                 data_superframe, data_cycle - recover_cycle, clean_from_beat, limit);
        if (data_cycle - recover_cycle >= limit)
          tb.fail($sformatf("reacquisition took %0d cycles, limit below %0d", data_cycle - recover_cycle, limit));
      end
    end

    // the first output superframe follows lock and the last has no next head, so both are left out
    if (erasure_count != 0) begin
      int unsigned erased;
      int unsigned counted;
      erased = 0;
      counted = 0;
      for (int index = 1; index + 1 < erased_segments.size(); index++) begin
        erased += erased_segments[index];
        counted += 2 * LANES * (meta_s / meta_p);
      end
      $display("segments erased by noise: %0d of %0d (%.2f%%), model %0d of %0d, limit %0d per mille", erased,
               counted, (counted > 0) ? 100.0 * real'(erased) / real'(counted) : 0.0, model_erased_segments,
               model_counted_segments, erasure_limit_permille);
      if (counted == 0 || int'(counted) != model_counted_segments)
        tb.fail($sformatf("%0d segments counted, model %0d", counted, model_counted_segments));
      else if (int'(erased) != model_erased_segments)
        tb.fail($sformatf("%0d erased segments, model %0d", erased, model_erased_segments));
      if (erasure_limit_permille < 0 || 1000 * erased > erasure_limit_permille * counted)
        tb.fail($sformatf("%0d of %0d segments erased, limit %0d per mille", erased, counted,
                          erasure_limit_permille));
    end

    if (require_first_dropped != 0 && first_dropped != 1)
      tb.fail("the stimulus no longer makes the input transposer drop the first superframe after the lock in the model");

    if (foe_words >= 0 && int'(foe_words_seen) != foe_words)
      tb.fail($sformatf("%0d FOE updates, model %0d", foe_words_seen, foe_words));
    if (foe_fail_window > 0 && !foe_failed_seen)
      tb.fail($sformatf("only %0d FOE windows were checked, the failure was to be forced on window %0d",
                        foe_checked_windows, foe_fail_window));
    if (foe_refuse_window > 0 && !foe_refused_seen)
      tb.fail($sformatf("only %0d FOE windows were checked, the votes were to be refused on window %0d",
                        foe_checked_windows, foe_refuse_window));
    if (blank_superframe >= 0) begin
      $display("first superframe after the relock: output superframe %0d, %0d unerased slots, %0d beats with LLRs, taps moved %0d (model %0d), noise estimate moved %0d (model %0d)",
               blank_superframe, blank_unerased, blank_llrs, blank_taps_moved, blank_taps_expected,
               blank_noise_moved, blank_noise_expected);
      if (!blank_seen) tb.fail("the first superframe after the relock never left");
      else if (blank_unerased != 0 || blank_llrs != 0)
        tb.fail("the first superframe after the relock left with unerased slots or nonzero LLRs");
      else if ((blank_taps_expected != 0 && !blank_taps_moved) || (blank_noise_expected != 0 && !blank_noise_moved))
        tb.fail("the skew taps or the noise estimate did not move during the first superframe after the relock");
    end

    if (model_ber_bits > 0) begin
      if (tb.ber_errors != longint'(model_ber_errors) || tb.ber_bits != longint'(model_ber_bits))
        tb.fail($sformatf("hard decisions %0d / %0d, model %0d / %0d", tb.ber_errors, tb.ber_bits,
                          model_ber_errors, model_ber_bits));
    end

    if (reference_ber_bits > 0) begin
      rtl_ber = (tb.ber_bits > 0) ? real'(tb.ber_errors) / real'(tb.ber_bits) : 0.0;
      reference_ber = real'(reference_ber_errors) / real'(reference_ber_bits);
      $display("BER with C frozen: rtl %.3e, model %.3e; adaptive C: model %.3e; penalty %.2f",
               rtl_ber, real'(model_ber_errors) / real'(model_ber_bits), reference_ber,
               (reference_ber > 0.0) ? rtl_ber / reference_ber : 0.0);
      if (rtl_ber <= reference_ber) tb.fail("no BER penalty with C frozen at identity");
    end
    checks_done = 1'b1;
  endtask

  initial begin
    clear_segments();
    wait (tb.stream_started);
    read_keys();
    wait (tb.stream_done);
    fork
      wait (beat >= tb.meta_out_beats);
      repeat (SETTLE_CYCLES) @(posedge tb.clk);
    join_any
    disable fork;
    final_checks();
  end

  final if (!checks_done) $display("FAIL directed checks did not run");

endmodule

bind tb lds_directed_chk directed_chk ();
