module lds_foe_update
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  foe_window_t               window,
    input  logic                      cancel,
    input  logic                      acquire,
    input  logic                      track,
    input  logic        [        3:0] shift,
    input  fmt_e                      fmt,
    input  p_sel_e                    p_sel,
    input  logic signed [ FREQ_W-1:0] word,
    input  logic                      word_refined,
    input  logic                      word_tracked,
    input  logic signed [ FREQ_W-1:0] confirm,
    input  logic                      relock,
    input  logic                      retry,
    input  logic signed [PHASE_W-1:0] coarse_word,
    input  logic                      settled,
    input  logic        [ FAGE_W-1:0] age,
    output logic                      result_valid,
    output logic signed [ FREQ_W-1:0] result_word,
    output logic signed [ FREQ_W-1:0] result_target,
    output logic                      result_oor,
    output logic signed [PHASE_W-1:0] result_coarse,
    output logic                      result_settled,
    output logic        [ FAGE_W-1:0] result_age,
    output logic                      result_refined,
    output logic                      result_kept,
    output logic                      result_checked,
    output logic                      result_disagree,
    output logic                      result_failed,
    output logic                      result_far,
    output logic signed [ FREQ_W-1:0] result_second
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned DIFF_W = PHASE_W + 1;
  localparam int unsigned STEP_W = PHASE_W + 2;
  localparam int unsigned P_SHIFT_MIN = 5;
  localparam int signed KEEP_BOUND = 3 << 13;
  localparam int signed STEP_BOUND = 1 << 15;

  function automatic logic signed [DIFF_W-1:0] round_shift(input logic signed [DIFF_W-1:0] value,
                                                           input logic [3:0] amount);
    logic signed [DIFF_W:0] wide;
    wide = (DIFF_W + 1)'(value);
    if (amount != '0) begin
      wide = (wide + ((DIFF_W + 1)'(1) <<< (amount - 1'b1))) >>> amount;
    end
    return DIFF_W'(wide);
  endfunction

  // angles of the three sums, in parallel
  logic coarse_done;
  logic span_done;
  logic far_done;
  logic [PHASE_W-1:0] coarse_angle;
  logic [PHASE_W-1:0] span_angle;
  logic [PHASE_W-1:0] far_angle;

  lds_foe_angle #(
      .IN_W      (FCOARSE_W),
      .ITERATIONS(20)
  ) u_coarse_angle (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (window.valid),
      .cancel (cancel),
      .start_x(window.coarse_i),
      .start_y(window.coarse_q),
      .done   (coarse_done),
      .angle  (coarse_angle)
  );

  lds_foe_angle #(
      .IN_W      (FCOARSE_W),
      .ITERATIONS(20)
  ) u_span_angle (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (window.valid),
      .cancel (cancel),
      .start_x(window.span_i),
      .start_y(window.span_q),
      .done   (span_done),
      .angle  (span_angle)
  );

  lds_foe_angle #(
      .IN_W      (FFAR_W),
      .ITERATIONS(20)
  ) u_far_angle (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (window.valid),
      .cancel (cancel),
      .start_x(window.far_i),
      .start_y(window.far_q),
      .done   (far_done),
      .angle  (far_angle)
  );

  // stage control
  logic [STAGES:1] valid_q;
  logic [STAGES:1] acquire_q;
  logic [STAGES:1][3:0] shift_q;
  logic [STAGES:1][1:0] p_shift_q;
  logic [STAGES:1][FAGE_W-1:0] age_q;
  logic [STAGES:2] settled_q;
  logic [STAGES:2] gate_q;
  logic [STAGES:5] checked_q;
  logic [STAGES:5] disagree_q;
  logic [STAGES:5] failed_q;
  logic [STAGES:5] refined_q;
  logic [STAGES:5] kept_q;
  logic [STAGES:1] far_q;

  // a tracking window whose coarse angle lies far from c is dropped, so that one window of foreign heads cannot
  // move c past the alias limit
  logic signed [DIFF_W-1:0] coarse_diff1_q;
  logic step_far1;

  assign step_far1 = (coarse_diff1_q >= DIFF_W'(STEP_BOUND)) || (coarse_diff1_q <= -DIFF_W'(STEP_BOUND));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (cancel) begin
      valid_q <= '0;
    end else begin
      valid_q <= {
        valid_q[STAGES-1:2],
        valid_q[1] && (acquire_q[1] || !step_far1),
        coarse_done && span_done && far_done && (acquire || track)
      };
    end
  end

  // gates on the window and on the settling of c
  logic [31:0] acquire_heads;
  logic [31:0] steady_heads;
  logic acquire_gate1_q;
  logic heads_gate1_q;
  logic steady1_q;
  logic aged;

  assign acquire_heads = 32'(foe_gate_heads(1'b1, fmt, p_sel));
  assign steady_heads  = (32'(window.heads) << (5'(shift) + 5'd1)) - 32'(window.heads);
  assign aged          = 32'(age_q[1]) >= (32'(1) << (5'(shift_q[1]) + 5'd1));

  always_ff @(posedge clk) begin
    acquire_q[1] <= acquire;
    far_q[1] <= window.far_count != '0;
    shift_q[1] <= shift;
    p_shift_q[1] <= p_sel;
    acquire_gate1_q <= (window.far_count != '0) && (32'(window.heads) >= acquire_heads);
    heads_gate1_q <= (window.far_count != '0) && (32'(window.heads) >= 32'(foe_gate_heads(
        1'b0, fmt, p_sel
    )));
    steady1_q <= steady_heads >= acquire_heads;
    if (acquire) begin
      age_q[1] <= '0;
    end else if (age != FAGE_W'(FAGE_LIMIT)) begin
      age_q[1] <= age + 1'b1;
    end else begin
      age_q[1] <= age;
    end

    if (acquire_q[1]) begin
      settled_q[2] <= acquire_gate1_q;
      gate_q[2] <= acquire_gate1_q;
    end else begin
      settled_q[2] <= steady1_q && (settled || aged);
      gate_q[2] <= steady1_q && (settled || aged) && heads_gate1_q;
    end

    for (int unsigned stage = 2; stage <= STAGES; stage++) begin
      acquire_q[stage] <= acquire_q[stage-1];
      far_q[stage] <= far_q[stage-1];
      shift_q[stage] <= shift_q[stage-1];
      p_shift_q[stage] <= p_shift_q[stage-1];
      age_q[stage] <= age_q[stage-1];
    end
    for (int unsigned stage = 3; stage <= STAGES; stage++) begin
      settled_q[stage] <= settled_q[stage-1];
      gate_q[stage] <= gate_q[stage-1];
    end
  end

  // coarse word and the word of an unrefined update
  logic signed [DIFF_W-1:0] mixed_q[1:4];
  logic signed [PHASE_W-1:0] far_angle_q[1:2];
  logic signed [PHASE_W-1:0] coarse_angle1_q;
  logic signed [PHASE_W-1:0] coarse2_q;
  logic signed [PHASE_W-1:0] mixed2_q;
  logic signed [PHASE_W-1:0] coarse_angle2_q;
  logic signed [DIFF_W+1:0] mixed_sum;

  // A_s turns over three symbols, so the rounded quarter of A_c + A_s weights them 1/4 and 3/4
  assign mixed_sum = (DIFF_W + 2)'(signed'(coarse_angle)) + (DIFF_W + 2)'(signed'(span_angle)) + (DIFF_W + 2)'(2);

  always_ff @(posedge clk) begin
    if (window.far_count != '0) begin
      mixed_q[1] <= DIFF_W'(mixed_sum >>> 2);
    end else begin
      mixed_q[1] <= DIFF_W'(signed'(coarse_angle));
    end
    for (int unsigned stage = 2; stage <= 4; stage++) begin
      mixed_q[stage] <= mixed_q[stage-1];
    end
    far_angle_q[1]  <= signed'(far_angle);
    far_angle_q[2]  <= far_angle_q[1];
    coarse_angle1_q <= signed'(coarse_angle);
    coarse_diff1_q  <= DIFF_W'(signed'(coarse_angle)) - DIFF_W'(coarse_word);

    // the step lies between the old word and the angle, which are both 20-bit values
    if (acquire_q[1]) begin
      coarse2_q <= PHASE_W'(mixed_q[1]);
    end else begin
      coarse2_q <= PHASE_W'(DIFF_W'(coarse_word) + round_shift(coarse_diff1_q, shift_q[1]));
    end

    // both estimates of the window for the agreement check
    mixed2_q <= PHASE_W'(mixed_q[1]);
    coarse_angle2_q <= coarse_angle1_q;
  end

  // refinements around c, m, A_c and the current word
  logic [PHASE_W-1:0] far_diff3_q;
  logic [PHASE_W-1:0] mixed_diff3_q;
  logic [PHASE_W-1:0] angle_diff3_q;
  logic [PHASE_W-1:0] current_diff3_q;
  logic signed [PHASE_W-1:0] coarse_q[3:STAGES];
  logic signed [PHASE_W-1:0] mixed3_q;
  logic signed [PHASE_W-1:0] angle3_q;
  logic signed [PHASE_W-1:0] current3_q;
  logic signed [DIFF_W-1:0] refined4_q;
  logic signed [DIFF_W-1:0] mixed_word4_q;
  logic signed [DIFF_W-1:0] angle_word4_q;
  logic signed [DIFF_W-1:0] current4_q;
  logic inner4_q;
  logic current_valid4_q;
  logic signed [DIFF_W-1:0] mixed_gap3_q;
  logic mixed_near4_q;
  logic word_tracked4_q;
  logic relock4_q;
  logic retry4_q;

  always_ff @(posedge clk) begin
    far_diff3_q <= far_angle_q[2] - (coarse2_q <<< (P_SHIFT_MIN + 32'(p_shift_q[2])));
    mixed_diff3_q <= far_angle_q[2] - (mixed2_q <<< (P_SHIFT_MIN + 32'(p_shift_q[2])));
    angle_diff3_q <= far_angle_q[2] - (coarse_angle2_q <<< (P_SHIFT_MIN + 32'(p_shift_q[2])));
    current_diff3_q <= far_angle_q[2] - (PHASE_W'(confirm) <<< (P_SHIFT_MIN + 32'(p_shift_q[2])));
    mixed_gap3_q <= DIFF_W'(mixed2_q) - DIFF_W'(word);
    coarse_q[3] <= coarse2_q;
    mixed3_q <= mixed2_q;
    angle3_q <= coarse_angle2_q;
    current3_q <= PHASE_W'(confirm);
    for (int unsigned stage = 4; stage <= STAGES; stage++) begin
      coarse_q[stage] <= coarse_q[stage-1];
    end
    refined4_q <= DIFF_W'(coarse_q[3]) + round_shift(
        DIFF_W'(signed'(far_diff3_q)), 4'(P_SHIFT_MIN + 32'(p_shift_q[3]))
    );
    mixed_word4_q <= DIFF_W'(mixed3_q) + round_shift(
        DIFF_W'(signed'(mixed_diff3_q)), 4'(P_SHIFT_MIN + 32'(p_shift_q[3]))
    );
    angle_word4_q <= DIFF_W'(angle3_q) + round_shift(
        DIFF_W'(signed'(angle_diff3_q)), 4'(P_SHIFT_MIN + 32'(p_shift_q[3]))
    );
    current4_q <= DIFF_W'(current3_q) + round_shift(
        DIFF_W'(signed'(current_diff3_q)), 4'(P_SHIFT_MIN + 32'(p_shift_q[3]))
    );

    // m within a quarter turn of F when the two top bits of the phase difference are equal
    inner4_q <= mixed_diff3_q[PHASE_W-1] == mixed_diff3_q[PHASE_W-2];
    current_valid4_q <= word_refined;
    // the old tracked word votes for m alone, and only from the inner half of its own interval
    relock4_q <= relock && acquire_q[3] && !word_refined &&
        (current_diff3_q[PHASE_W-1] == current_diff3_q[PHASE_W-2]);
    retry4_q <= retry;
    mixed_near4_q <= (mixed_gap3_q < DIFF_W'(KEEP_BOUND)) && (mixed_gap3_q > -DIFF_W'(KEEP_BOUND));
    word_tracked4_q <= word_tracked && (fmt == FMT_QPSK);
  end

  // agreement check where the reference is the estimate of one window
  logic checked;
  logic pair_agrees;
  logic current_mixed;
  logic current_angle;
  logic mixed_passes;
  logic disagree;
  logic failed;
  logic kept;
  logic signed [DIFF_W-1:0] chosen;

  assign checked = gate_q[4] && (acquire_q[4] || shift_q[4] == '0);
  assign pair_agrees = mixed_word4_q == angle_word4_q;
  assign current_mixed = (current_valid4_q || relock4_q) && (current4_q == mixed_word4_q);
  assign current_angle = current_valid4_q && (current4_q == angle_word4_q);
  assign mixed_passes = pair_agrees || inner4_q || current_mixed;
  assign disagree = checked && !pair_agrees;
  assign failed = checked && !mixed_passes && !current_angle && !retry4_q;

  // an unrefined QPSK acquisition keeps the tracked word unless m lies far from it
  assign kept = acquire_q[4] && far_q[4] && !gate_q[4] && word_tracked4_q && mixed_near4_q;

  always_comb begin
    if (!checked) begin
      chosen = refined4_q;
    end else if (mixed_passes || !current_angle) begin
      chosen = mixed_word4_q;
    end else begin
      chosen = angle_word4_q;
    end
  end

  logic signed [DIFF_W-1:0] second5_q;
  logic signed [DIFF_W-1:0] second6_q;

  always_ff @(posedge clk) begin
    second5_q <= mixed_word4_q;
    second6_q <= second5_q;
    checked_q[5] <= checked;
    disagree_q[5] <= disagree;
    failed_q[5] <= failed;
    refined_q[5] <= gate_q[4] && !failed;
    kept_q[5] <= kept;
    checked_q[6] <= checked_q[5];
    disagree_q[6] <= disagree_q[5];
    failed_q[6] <= failed_q[5];
    refined_q[6] <= refined_q[5];
    kept_q[6] <= kept_q[5];
  end

  // word
  logic signed [DIFF_W-1:0] target;
  logic signed [DIFF_W-1:0] target5_q;
  logic signed [DIFF_W-1:0] word_diff5_q;
  logic signed [STEP_W-1:0] word6_q;
  logic signed [DIFF_W-1:0] target6_q;

  always_comb begin
    if (kept) begin
      target = DIFF_W'(word);
    end else if (gate_q[4] && !failed) begin
      target = chosen;
    end else begin
      target = mixed_q[4];
    end
  end

  always_ff @(posedge clk) begin
    target5_q <= target;
    target6_q <= target5_q;
    word_diff5_q <= target - DIFF_W'(word);
    if (acquire_q[5]) begin
      word6_q <= STEP_W'(target5_q);
    end else begin
      word6_q <= STEP_W'(word) + STEP_W'(round_shift(word_diff5_q, shift_q[5]));
    end
  end

  always_comb begin
    result_valid    = valid_q[STAGES];
    result_coarse   = kept_q[STAGES] ? PHASE_W'(word) : coarse_q[STAGES];
    result_settled  = settled_q[STAGES];
    result_age      = age_q[STAGES];
    result_checked  = checked_q[STAGES];
    result_disagree = disagree_q[STAGES];
    result_failed   = failed_q[STAGES];
    result_refined  = refined_q[STAGES];
    result_kept     = kept_q[STAGES];
    result_far      = far_q[STAGES];
    result_oor      = 1'b1;
    if (second6_q > DIFF_W'(FREQ_LIMIT)) begin
      result_second = FREQ_W'(FREQ_LIMIT);
    end else if (second6_q < -DIFF_W'(FREQ_LIMIT)) begin
      result_second = -FREQ_W'(FREQ_LIMIT);
    end else begin
      result_second = FREQ_W'(second6_q);
    end
    if (target6_q > DIFF_W'(FREQ_LIMIT)) begin
      result_target = FREQ_W'(FREQ_LIMIT);
    end else if (target6_q < -DIFF_W'(FREQ_LIMIT)) begin
      result_target = -FREQ_W'(FREQ_LIMIT);
    end else begin
      result_target = FREQ_W'(target6_q);
    end
    if (word6_q > STEP_W'(FREQ_LIMIT)) begin
      result_word = FREQ_W'(FREQ_LIMIT);
    end else if (word6_q < -STEP_W'(FREQ_LIMIT)) begin
      result_word = -FREQ_W'(FREQ_LIMIT);
    end else begin
      result_word = FREQ_W'(word6_q);
      result_oor  = 1'b0;
    end
  end

endmodule
