module lds_pilot_gen
  import lds_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                in_valid,
  input  logic                                in_sof,
  /* verilator lint_off UNUSEDSIGNAL */
  // only seed, S and P are used
  input  cfg_t                                in_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        [BEAT_W-1:0]            in_beat,
  output logic                                out_valid,
  output logic                                out_sof,
  output logic        [LANES-1:0]             out_pilot,
  output logic        [POLS-1:0][LANES-1:0][1:0] out_bits,
  output logic                                out_sb_first,
  output logic        [LFSR_W-1:0]            out_sb_lfsr
);

  localparam int unsigned BODY_MAX = (LANES >= P_MIN) ? LANES / P_MIN : 1;
  localparam int unsigned PILOT_MAX = HEAD_PILOTS + BODY_MAX;
  localparam int unsigned COUNT_W = $clog2(PILOT_MAX + 1);
  localparam int unsigned STEPS = 2 * POLS;

  function automatic logic [COUNT_W-1:0] multiples_below(input int unsigned lane, input int unsigned period);
    return COUNT_W'((lane + period - 1) / period);
  endfunction

  logic        s_half_q;
  p_sel_e      p_sel_q;
  logic [LFSR_W-1:0] state_q;

  logic        cur_s_half;
  p_sel_e      cur_p_sel;
  logic [LFSR_W-1:0] cur_state;
  logic [BEAT_W-1:0] beat_in_sb;
  logic        head_beat;
  logic        body_beat_wide;
  logic [LANES:0][COUNT_W-1:0] ahead;
  logic [LANES-1:0] pilot;
  logic [PILOT_MAX:0][LFSR_W-1:0] stage_state;
  logic [LFSR_W-1:0] next_state;

  // superframe settings
  assign cur_s_half = in_sof ? in_cfg.s_half : s_half_q;
  assign cur_p_sel = in_sof ? in_cfg.p_sel : p_sel_q;
  assign cur_state = in_sof ? in_cfg.seed : state_q;

  // beat position in its sub-block
  always_comb begin
    if (cur_s_half) begin
      beat_in_sb = in_beat & BEAT_W'(S_MAX / 2 / LANES - 1);
    end else begin
      beat_in_sb = in_beat & BEAT_W'(S_MAX / LANES - 1);
    end
  end

  assign head_beat = (beat_in_sb == '0);

  // a body pilot in lane 0 when P is longer than a beat
  always_comb begin
    case (cur_p_sel)
      PSEL_64: body_beat_wide = ((32'(beat_in_sb) * LANES) % 64) == 0;
      PSEL_128: body_beat_wide = ((32'(beat_in_sb) * LANES) % 128) == 0;
      default: body_beat_wide = ((32'(beat_in_sb) * LANES) % 32) == 0;
    endcase
  end

  // pilots ahead of every lane
  always_comb begin
    int unsigned period;
    case (cur_p_sel)
      PSEL_64: period = 64;
      PSEL_128: period = 128;
      default: period = 32;
    endcase
    for (int unsigned lane = 0; lane <= LANES; lane++) begin
      logic [COUNT_W-1:0] head_count;
      logic [COUNT_W-1:0] body_count;
      head_count = (lane < HEAD_PILOTS) ? COUNT_W'(lane) : COUNT_W'(HEAD_PILOTS);
      if (period <= LANES) begin
        body_count = multiples_below(lane, period);
        if (head_beat && lane > 0) begin
          body_count = body_count - 1'b1;
        end
      end else begin
        body_count = (!head_beat && body_beat_wide && lane > 0) ? COUNT_W'(1) : '0;
      end
      ahead[lane] = head_beat ? head_count + body_count : body_count;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      pilot[lane] = ahead[lane+1] != ahead[lane];
    end
  end

  // lfsr states after each pilot of the beat
  for (genvar count = 0; count <= PILOT_MAX; count++) begin : g_stage
    assign stage_state[count] = lfsr_advance(cur_state, STEPS * count);
  end

  assign next_state = stage_state[ahead[LANES]];

  // settings and state registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_half_q <= 1'b0;
      p_sel_q <= PSEL_32;
      state_q <= '0;
    end else if (in_valid) begin
      s_half_q <= cur_s_half;
      p_sel_q <= cur_p_sel;
      state_q <= next_state;
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sof <= 1'b0;
      out_sb_first <= 1'b0;
    end else begin
      out_valid <= in_valid;
      out_sof <= in_valid && in_sof;
      out_sb_first <= in_valid && head_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_pilot <= pilot;
      out_sb_lfsr <= cur_state;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic [LFSR_W-1:0] walk;
        walk = stage_state[ahead[lane]];
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          walk = lfsr_next(walk);
          out_bits[pol][lane][0] <= pilot[lane] & walk[0];
          walk = lfsr_next(walk);
          out_bits[pol][lane][1] <= pilot[lane] & walk[0];
        end
      end
    end
  end

endmodule
