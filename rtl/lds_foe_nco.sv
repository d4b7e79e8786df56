module lds_foe_nco
  import lds_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   beat_valid,
    input  logic                                   beat_hit,
    input  logic                                   apply,
    input  logic signed [ FREQ_W-1:0]              word_next,
    output logic signed [ FREQ_W-1:0]              word,
    output logic signed [ FREQ_W-1:0]              beat_word,
    output logic        [PHASE_W-1:0]              phase1,
    output logic signed [ FREQ_W-1:0]              word1,
    output logic        [  LANES-1:0][PHASE_W-1:0] lane_phase
);

  logic signed [FREQ_W-1:0] word_q;
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] beat_phase;

  assign beat_word  = apply ? word_next : word_q;
  assign beat_phase = (beat_valid && beat_hit) ? '0 : phase_q;

  // base phase of the next beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q  <= '0;
      phase_q <= '0;
    end else if (beat_valid) begin
      phase_q <= beat_phase + (PHASE_W'(beat_word) << LANE_W);
      word_q  <= beat_word;
    end
  end

  // lane phases, offset by half a table step for the index rounding
  logic [LANES-1:0][PHASE_W-1:0] offset2_q;
  logic [PHASE_W-1:0] phase2_q;

  always_ff @(posedge clk) begin
    phase1 <= beat_phase;
    word1  <= beat_word;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      offset2_q[lane] <= PHASE_W'(lane) * PHASE_W'(word1);
    end
    phase2_q <= phase1 + PHASE_W'(1 << (PHASE_W - TRIG_IDX_W - 1));
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_phase[lane] <= phase2_q + offset2_q[lane];
    end
  end

  assign word = word_q;

endmodule
