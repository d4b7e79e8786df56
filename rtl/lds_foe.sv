module lds_foe
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  nat_t      fsync_foe_nat,
    /* verilator lint_off UNUSEDSIGNAL */
    // foe_delta is zero at this point
    input  sf_hdr_t   fsync_foe_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      fsync_foe_abandon,
    input  logic      fsync_foe_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    // the window rules need only hit, abandon and sof
    input  logic      fsync_foe_locked,
    /* verilator lint_on UNUSEDSIGNAL */
    output nat_t      foe_xin_nat,
    output sf_hdr_t   foe_xin_hdr,
    output logic      foe_xin_abandon,
    output head_tap_t foe_pll_tap,
    output foe_stat_t foe_mon_stat
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned GEN_W = 3;
  localparam int unsigned DIFF_W = PHASE_W + 1;
  localparam int unsigned STEP_W = PHASE_W + 2;

  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic [BEAT_W-1:0] beat;
    logic sb_first;
    logic sb_miss;
    logic [LFSR_W-1:0] sb_lfsr;
    logic abandon;
  } control_t;

  typedef struct packed {
    logic head;
    logic restart;
    logic close;
    logic [GEN_W-1:0] gen;
  } window_t;

  // word state
  logic signed [FREQ_W-1:0] word_q;
  logic signed [FREQ_W-1:0] word_next_q;
  logic oor_next_q;
  logic ready_q;
  logic pending_q;
  logic tracked_q;
  logic track_enable_q;
  logic [3:0] track_shift_q;
  logic oor_q;
  logic update_q;
  logic [GEN_W-1:0] gen_q;

  logic boundary;
  logic apply;
  logic signed [FREQ_W-1:0] beat_word;
  logic [GEN_W-1:0] beat_gen;

  assign boundary = fsync_foe_nat.valid && (fsync_foe_nat.beat == '0);
  assign apply = boundary && ready_q;
  assign beat_gen = (boundary || (fsync_foe_nat.valid && fsync_foe_hit)) ? gen_q + 1'b1 : gen_q;

  // update result
  logic result_ready;
  logic signed [FREQ_W-1:0] result_word;
  logic result_oor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oor_q <= 1'b0;
      update_q <= 1'b0;
      ready_q <= 1'b0;
      word_next_q <= '0;
      oor_next_q <= 1'b0;
      pending_q <= 1'b0;
      tracked_q <= 1'b0;
      track_enable_q <= 1'b0;
      track_shift_q <= '0;
      gen_q <= '0;
    end else begin
      update_q <= apply;
      gen_q <= beat_gen;

      if (apply) begin
        oor_q <= oor_next_q;
      end

      // a result that meets a restart belongs to the closed window and is dropped
      if (boundary || (fsync_foe_nat.valid && fsync_foe_hit)) begin
        ready_q <= 1'b0;
      end else if (result_ready) begin
        ready_q <= 1'b1;
        word_next_q <= result_word;
        oor_next_q <= result_oor;
      end

      // an acquisition applies at every boundary up to the end of the first tracked superframe
      if (fsync_foe_nat.valid && fsync_foe_hit) begin
        pending_q <= 1'b1;
      end else if (boundary && tracked_q) begin
        pending_q <= 1'b0;
      end

      if (boundary) begin
        tracked_q <= fsync_foe_nat.sof;
        track_enable_q <= fsync_foe_hdr.cfg.foe_track;
        track_shift_q <= fsync_foe_hdr.cfg.foe_shift;
      end else if (fsync_foe_abandon || (fsync_foe_nat.valid && fsync_foe_hit)) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // first stage, tap
  control_t control_q[STAGES];
  beat_t data1_q;
  logic [PHASE_W-1:0] phase1_q;
  logic signed [FREQ_W-1:0] word1_q;
  // the table takes the top bits, the full phases are kept for the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0][PHASE_W-1:0] lane_phase3_q;
  /* verilator lint_on UNUSEDSIGNAL */

  lds_foe_nco u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(fsync_foe_nat.valid),
      .beat_hit  (fsync_foe_hit),
      .apply     (apply),
      .word_next (word_next_q),
      .word      (word_q),
      .beat_word (beat_word),
      .phase1    (phase1_q),
      .word1     (word1_q),
      .lane_phase(lane_phase3_q)
  );
  window_t window1_q;
  sf_hdr_t hdr_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        control_q[stage] <= '0;
      end
      window1_q <= '0;
    end else begin
      control_q[0].valid <= fsync_foe_nat.valid;
      control_q[0].sof <= fsync_foe_nat.sof;
      control_q[0].eof <= fsync_foe_nat.eof;
      control_q[0].beat <= fsync_foe_nat.beat;
      control_q[0].sb_first <= fsync_foe_nat.sb_first;
      control_q[0].sb_miss <= fsync_foe_nat.sb_miss;
      control_q[0].sb_lfsr <= fsync_foe_nat.sb_lfsr;
      control_q[0].abandon <= fsync_foe_abandon;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        control_q[stage] <= control_q[stage-1];
      end
      window1_q.head <= fsync_foe_nat.valid && fsync_foe_nat.sb_first;
      window1_q.restart <= (boundary && !(pending_q && !tracked_q)) || (fsync_foe_nat.valid && fsync_foe_hit);
      window1_q.close <= fsync_foe_nat.valid &&
          (fsync_foe_nat.beat == BEAT_W'(S_MAX / 2 - CLOSE_BEATS) ||
           fsync_foe_nat.beat == BEAT_W'(S_MAX - CLOSE_BEATS));
      window1_q.gen <= beat_gen;
    end
  end

  always_ff @(posedge clk) begin
    data1_q <= fsync_foe_nat.data;
    if (fsync_foe_nat.sof) begin
      hdr_hold_q.cfg <= fsync_foe_hdr.cfg;
      hdr_hold_q.first_after_lock <= fsync_foe_hdr.first_after_lock;
      hdr_hold_q.foe_delta <= beat_word - word_q;
    end
  end

  always_comb begin
    foe_pll_tap.valid = control_q[0].valid && control_q[0].sb_first;
    foe_pll_tap.sof = control_q[0].sof;
    foe_pll_tap.sb_first = control_q[0].sb_first;
    foe_pll_tap.beat = control_q[0].beat;
    foe_pll_tap.phase = phase1_q;
    foe_pll_tap.freq = word1_q;
    for (int unsigned n = 0; n < HEAD_PILOTS; n++) begin
      foe_pll_tap.head[0][n] = data1_q.x[n];
      foe_pll_tap.head[1][n] = data1_q.y[n];
    end
    foe_pll_tap.sb_lfsr = control_q[0].sb_lfsr;
  end

  // data waits for the lane phases
  beat_t data2_q;
  beat_t data3_q;

  always_ff @(posedge clk) begin
    data2_q <= data1_q;
    data3_q <= data2_q;
  end

  // de-rotation
  beat_t rotated;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    iq_t [POLS-1:0] lane_out;

    lds_foe_lane u_lane (
        .clk     (clk),
        .index   (lane_phase3_q[lane][PHASE_W-1-:TRIG_IDX_W]),
        .in_data ({data3_q.y[lane], data3_q.x[lane]}),
        .out_data(lane_out)
    );

    assign rotated.x[lane] = lane_out[0];
    assign rotated.y[lane] = lane_out[1];
  end

  // output
  sf_hdr_t out_hdr_q;

  always_ff @(posedge clk) begin
    if (control_q[STAGES-2].sof) begin
      out_hdr_q <= hdr_hold_q;
    end
  end

  always_comb begin
    foe_xin_nat.valid = control_q[STAGES-1].valid;
    foe_xin_nat.sof = control_q[STAGES-1].sof;
    foe_xin_nat.eof = control_q[STAGES-1].eof;
    foe_xin_nat.beat = control_q[STAGES-1].beat;
    foe_xin_nat.sb_first = control_q[STAGES-1].sb_first;
    foe_xin_nat.sb_miss = control_q[STAGES-1].sb_miss;
    foe_xin_nat.sb_lfsr = control_q[STAGES-1].sb_lfsr;
    foe_xin_nat.data = rotated;
    foe_xin_abandon = control_q[STAGES-1].abandon;
  end

  assign foe_xin_hdr = out_hdr_q;

  // head products
  prod_f_t [POLS-1:0][HEAD_PILOTS-2:0] product2_q;
  logic [POLS-1:0][HEAD_PILOTS-2:0][1:0] strip2_q;
  window_t window2_q;
  logic signed [FHEAD_W-1:0] head3_i_q;
  logic signed [FHEAD_W-1:0] head3_q_q;
  window_t window3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window2_q <= '0;
      window3_q <= '0;
    end else begin
      window2_q <= window1_q;
      window3_q <= window2_q;
    end
  end

  always_ff @(posedge clk) begin
    strip2_q <= head_strip(head_bits(control_q[0].sb_lfsr));
    for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
      product2_q[0][n] <= full_product(data1_q.x[n+1], data1_q.x[n]);
      product2_q[1][n] <= full_product(data1_q.y[n+1], data1_q.y[n]);
    end
  end

  always_ff @(posedge clk) begin
    logic signed [FHEAD_W-1:0] sum_i;
    logic signed [FHEAD_W-1:0] sum_q;
    sum_i = '0;
    sum_q = '0;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
        prod_f_t term;
        term  = turn_full(product2_q[pol][n], strip2_q[pol][n]);
        sum_i = sum_i + FHEAD_W'(term.i);
        sum_q = sum_q + FHEAD_W'(term.q);
      end
    end
    head3_i_q <= sum_i;
    head3_q_q <= sum_q;
  end

  // window accumulator
  logic signed [FACC_W-1:0] acc_i_q;
  logic signed [FACC_W-1:0] acc_q_q;
  logic acc_heads_q;
  logic angle_start;
  logic [GEN_W-1:0] run_gen_q;

  assign angle_start = window3_q.close && acc_heads_q && !window3_q.restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_heads_q <= 1'b0;
      run_gen_q   <= '0;
    end else begin
      if (window3_q.restart) begin
        acc_heads_q <= window3_q.head;
      end else if (window3_q.head) begin
        acc_heads_q <= 1'b1;
      end
      if (angle_start) begin
        run_gen_q <= window3_q.gen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (window3_q.restart) begin
      acc_i_q <= window3_q.head ? FACC_W'(head3_i_q) : '0;
      acc_q_q <= window3_q.head ? FACC_W'(head3_q_q) : '0;
    end else if (window3_q.head) begin
      acc_i_q <= acc_i_q + FACC_W'(head3_i_q);
      acc_q_q <= acc_q_q + FACC_W'(head3_q_q);
    end
  end

  // angle of the window
  logic angle_done;
  logic [PHASE_W-1:0] angle;

  lds_foe_angle #(
      .IN_W      (FACC_W),
      .ITERATIONS(20)
  ) u_angle (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (angle_start),
      .start_x(acc_i_q),
      .start_y(acc_q_q),
      .done   (angle_done),
      .angle  (angle)
  );

  // word update
  logic update1_q;
  logic update2_q;
  logic acquire1_q;
  logic signed [PHASE_W-1:0] angle1_q;
  logic signed [DIFF_W-1:0] diff1_q;
  logic signed [STEP_W-1:0] target2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update1_q  <= 1'b0;
      update2_q  <= 1'b0;
      acquire1_q <= 1'b0;
    end else begin
      update1_q <= angle_done && (run_gen_q == gen_q) && (pending_q || (tracked_q && track_enable_q));
      acquire1_q <= pending_q;
      update2_q <= update1_q && (run_gen_q == gen_q);
    end
  end

  always_ff @(posedge clk) begin
    logic signed [DIFF_W:0] rounded;
    angle1_q <= signed'(angle);
    diff1_q  <= DIFF_W'(signed'(angle)) - DIFF_W'(word_q);

    if (track_shift_q == '0) begin
      rounded = (DIFF_W + 1)'(diff1_q);
    end else begin
      rounded = ((DIFF_W + 1)'(diff1_q) + ((DIFF_W + 1)'(1) <<< (track_shift_q - 1'b1))) >>> track_shift_q;
    end
    target2_q <= acquire1_q ? STEP_W'(angle1_q) : STEP_W'(word_q) + STEP_W'(rounded);
  end

  assign result_ready = update2_q && (run_gen_q == gen_q);

  always_comb begin
    result_oor = 1'b1;
    if (target2_q > STEP_W'(FREQ_LIMIT)) begin
      result_word = FREQ_W'(FREQ_LIMIT);
    end else if (target2_q < -STEP_W'(FREQ_LIMIT)) begin
      result_word = -FREQ_W'(FREQ_LIMIT);
    end else begin
      result_word = FREQ_W'(target2_q);
      result_oor  = 1'b0;
    end
  end

  // monitor
  always_comb begin
    foe_mon_stat.word = word_q;
    foe_mon_stat.out_of_range = oor_q;
    foe_mon_stat.update = update_q;
  end

endmodule
