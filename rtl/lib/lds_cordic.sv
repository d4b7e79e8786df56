module lds_cordic
  import lds_pkg::*;
#(
    parameter int unsigned IN_W = 16,
    parameter int unsigned ITERATIONS = 18,
    parameter int unsigned STAGE_ITERATIONS = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_x,
    input  logic signed [   IN_W-1:0] in_y,
    output logic                      out_valid,
    output logic        [PHASE_W-1:0] out_phase
);

  localparam int unsigned GUARD = 2;
  localparam int unsigned VEC_W = IN_W + GUARD + 2;
  localparam int unsigned ANGLE_FRAC = 4;
  localparam int unsigned ANGLE_W = PHASE_W + ANGLE_FRAC;
  localparam int unsigned STAGES = (ITERATIONS + STAGE_ITERATIONS - 1) / STAGE_ITERATIONS;
  localparam logic [ANGLE_W-1:0] ROUND_HALF = ANGLE_W'(1 << (ANGLE_FRAC - 1));
  localparam logic [ANGLE_W-1:0] QUARTER_TURN = ANGLE_W'(1 << (ANGLE_W - 2));

  // atan(2^-i) in units of 2^-24 turn
  localparam logic [ANGLE_W-1:0] ALPHA[24] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20,
      24'd10,
      24'd5,
      24'd3,
      24'd1,
      24'd1,
      24'd0
  };

  typedef struct packed {
    logic signed [VEC_W-1:0] x;
    logic signed [VEC_W-1:0] y;
    logic [ANGLE_W-1:0] angle;
  } vector_t;

  function automatic vector_t micro_rotate(input vector_t value, input int unsigned step);
    vector_t result;
    if (!value.y[VEC_W-1]) begin
      result.x = value.x + (value.y >>> step);
      result.y = value.y - (value.x >>> step);
      result.angle = value.angle + ALPHA[step];
    end else begin
      result.x = value.x - (value.y >>> step);
      result.y = value.y + (value.x >>> step);
      result.angle = value.angle - ALPHA[step];
    end
    return result;
  endfunction

  vector_t                 start;
  vector_t                 stage_q [STAGES+1];
  logic        [ STAGES:0] valid_q;
  logic signed [VEC_W-1:0] x_wide;
  logic signed [VEC_W-1:0] y_wide;

  // half-plane fold
  assign x_wide = VEC_W'(in_x) <<< GUARD;
  assign y_wide = VEC_W'(in_y) <<< GUARD;

  always_comb begin
    if (!x_wide[VEC_W-1]) begin
      start.x = x_wide;
      start.y = y_wide;
      start.angle = ROUND_HALF;
    end else if (!y_wide[VEC_W-1]) begin
      start.x = y_wide;
      start.y = -x_wide;
      start.angle = QUARTER_TURN + ROUND_HALF;
    end else begin
      start.x = -y_wide;
      start.y = x_wide;
      start.angle = 3 * QUARTER_TURN + ROUND_HALF;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_q[0] <= start;
    end
  end

  // micro-rotations
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    vector_t stage_value;

    always_comb begin
      stage_value = stage_q[s-1];
      for (int unsigned i = (s - 1) * STAGE_ITERATIONS; i < s * STAGE_ITERATIONS; i++) begin
        if (i < ITERATIONS) begin
          stage_value = micro_rotate(stage_value, i);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        stage_q[s] <= stage_value;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES];
  assign out_phase = stage_q[STAGES].angle[ANGLE_W-1:ANGLE_FRAC];

endmodule
