module lds_sum_tree #(
    parameter int unsigned N = 8,
    parameter int unsigned IN_W = 8,
    parameter int unsigned OUT_W = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic [    N-1:0][IN_W-1:0] in_value,
    output logic                       out_valid,
    output logic [OUT_W-1:0]           out_sum
);

  localparam int unsigned STAGES = (N <= 4) ? 1 : ($clog2(N) + 1) / 2;
  localparam int unsigned WIDTH = 4 ** STAGES;

  logic [STAGES-1:0] valid_q;
  logic [WIDTH-1:0][OUT_W-1:0] leaves;

  always_comb begin
    for (int unsigned index = 0; index < WIDTH; index++) begin
      leaves[index] = (index < N) ? OUT_W'(in_value[index]) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= STAGES'({valid_q, in_valid});
    end
  end

  // four to one per stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned COUNT = WIDTH >> (2 * (stage + 1));
    logic [COUNT-1:0][OUT_W-1:0] sum_q;
    logic [4*COUNT-1:0][OUT_W-1:0] below;
    logic enable;

    if (stage == 0) begin : g_leaf
      assign below  = leaves;
      assign enable = in_valid;
    end else begin : g_node
      assign below  = g_stage[stage-1].sum_q;
      assign enable = valid_q[stage-1];
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        for (int unsigned group = 0; group < COUNT; group++) begin
          sum_q[group] <= (below[4*group] + below[4*group+1]) + (below[4*group+2] + below[4*group+3]);
        end
      end
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_sum   = g_stage[STAGES-1].sum_q[0];

endmodule
