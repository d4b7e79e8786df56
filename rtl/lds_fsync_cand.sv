module lds_fsync_cand
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 decide,
    input  logic                 advance,
    input  beat_t                in_data,
    input  beat_t                prev_data,
    input  logic                 cfg_s_half,
    input  p_sel_e               cfg_p_sel,
    input  logic   [ LFSR_W-1:0] cfg_seed,
    input  logic   [        7:0] check_thr,
    input  logic                 cand_held,
    input  logic                 cand_take,
    input  logic   [EPOCH_W-1:0] cand_epoch,
    input  logic   [ LANE_W-1:0] hit_lane,
    input  logic   [ BEAT_W-1:0] hit_beat,
    input  logic   [ LFSR_W-1:0] hit_lfsr,
    output logic   [ LANE_W-1:0] cand_lane,
    output logic                 cand_last,
    output logic                 cand_penult,
    output logic   [ BEAT_W-1:0] cand_beat_n,
    output logic   [ LFSR_W-1:0] cand_lfsr_n,
    output logic                 result_valid,
    output logic   [EPOCH_W-1:0] result_tag,
    output logic                 result_match
);

  // candidate framing, stepped with the decisions like the framing
  logic [LANE_W-1:0] lane_q;
  logic [BEAT_W-1:0] beat_q;
  logic [LFSR_W-1:0] tracker_q;
  logic start;
  logic sb_first;
  logic [LFSR_W-1:0] sb_lfsr;
  logic [BEAT_W-1:0] sb_mask;

  always_comb begin
    start = (beat_q == '0);
    if (cfg_s_half) begin
      sb_mask     = BEAT_W'(B_MAX / 2 - 1);
      cand_last   = (beat_q == BEAT_W'(S_MAX / 2 - 1));
      cand_penult = (beat_q == BEAT_W'(S_MAX / 2 - 2));
    end else begin
      sb_mask     = BEAT_W'(B_MAX - 1);
      cand_last   = (beat_q == BEAT_W'(S_MAX - 1));
      cand_penult = (beat_q == BEAT_W'(S_MAX - 2));
    end
    sb_first = (beat_q & sb_mask) == '0;
    sb_lfsr = start ? cfg_seed : tracker_q;
    cand_beat_n = cand_last ? '0 : beat_q + 1'b1;
    cand_lfsr_n = tracker_q;
    if (sb_first) begin
      cand_lfsr_n = cfg_s_half ? sb_jump(sb_lfsr, 1'b1, cfg_p_sel, 1) :
          sb_jump(sb_lfsr, 1'b0, cfg_p_sel, 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
      beat_q <= '0;
      tracker_q <= '0;
    end else if (decide) begin
      if (cand_take) begin
        lane_q <= hit_lane;
        beat_q <= hit_beat;
        tracker_q <= hit_lfsr;
      end else if (cand_held) begin
        beat_q <= cand_beat_n;
        tracker_q <= cand_lfsr_n;
      end
    end
  end

  assign cand_lane = lane_q;

  // a head decided before its input beat arrives waits for it
  logic head_now;
  logic wait_q;
  logic [EPOCH_W-1:0] wait_tag_q;
  logic [LFSR_W-1:0] wait_lfsr_q;
  logic complete;
  logic [EPOCH_W-1:0] complete_tag;
  logic [LFSR_W-1:0] complete_lfsr;
  iq_t [POLS-1:0][HEAD_PILOTS-1:0] head;

  assign head_now = decide && cand_held && sb_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else if (decide) begin
      wait_q <= head_now;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      wait_tag_q  <= cand_epoch;
      wait_lfsr_q <= sb_lfsr;
    end
  end

  // head symbols from the two latest input beats
  always_comb begin
    if (decide) begin
      complete = head_now;
      complete_tag = cand_epoch;
      complete_lfsr = sb_lfsr;
    end else begin
      complete = wait_q;
      complete_tag = wait_tag_q;
      complete_lfsr = wait_lfsr_q;
    end
    for (int unsigned n = 0; n < HEAD_PILOTS; n++) begin
      logic [LANE_W:0] slot;
      slot = {1'b0, lane_q} + (LANE_W + 1)'(n);
      if (slot[LANE_W]) begin
        head[0][n] = in_data.x[slot[LANE_W-1:0]];
        head[1][n] = in_data.y[slot[LANE_W-1:0]];
      end else begin
        head[0][n] = prev_data.x[slot[LANE_W-1:0]];
        head[1][n] = prev_data.y[slot[LANE_W-1:0]];
      end
    end
  end

  logic head_valid_q;
  logic [EPOCH_W-1:0] head_tag_q;
  logic [LFSR_W-1:0] head_lfsr_q;
  iq_t [POLS-1:0][HEAD_PILOTS-1:0] head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (advance) begin
      head_valid_q <= complete;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      head_tag_q  <= complete_tag;
      head_lfsr_q <= complete_lfsr;
      head_q      <= head;
    end
  end

  // the check steps with the input beats, so its result meets the decision eight beats later
  lds_fsync_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (advance),
      .head_valid  (head_valid_q),
      .head_tag    (head_tag_q),
      .head        (head_q),
      .head_lfsr   (head_lfsr_q),
      .check_thr   (check_thr),
      .result_valid(result_valid),
      .result_tag  (result_tag),
      .result_match(result_match)
  );

endmodule
