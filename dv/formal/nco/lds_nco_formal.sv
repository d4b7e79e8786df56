module lds_nco_formal
  import lds_pkg::*;
(
    input logic                     clk,
    input logic                     beat_valid,
    input logic                     beat_hit,
    input logic                     boundary,
    input logic signed [FREQ_W-1:0] word_next
);

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  logic apply;
  logic signed [FREQ_W-1:0] word;
  logic signed [FREQ_W-1:0] beat_word;
  logic [PHASE_W-1:0] phase1;
  logic signed [FREQ_W-1:0] word1;
  logic [LANES-1:0][PHASE_W-1:0] lane_phase;

  assign apply = beat_valid && boundary;

  lds_foe_nco u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(beat_valid),
      .beat_hit  (beat_hit),
      .apply     (apply),
      .word_next (word_next),
      .word      (word),
      .beat_word (beat_word),
      .phase1    (phase1),
      .word1     (word1),
      .lane_phase(lane_phase)
  );

  lds_foe_nco_chk u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_valid),
      .beat_hit   (beat_hit),
      .apply      (apply),
      .word       (word),
      .beat_word  (beat_word),
      .phase1     (phase1),
      .word1      (word1),
      .lane_phase (lane_phase),
      .phase_state(u_nco.phase_q),
      .word_state (u_nco.word_q)
  );

endmodule
