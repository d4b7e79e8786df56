module lds_pll_seed
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               sample,
    input  logic        [  POLS-1:0][  LANES-1:0][INTEG_W-1:0] lane_integ,
    input  logic                                               start,
    input  logic                                               first_after_lock,
    input  logic signed [FREQ_W-1:0]                           foe_delta,
    output logic        [  POLS-1:0][INTEG_W-1:0]              seed
);

  localparam int unsigned LEVELS = $clog2(LANES);
  localparam int unsigned STAGES = LEVELS;
  localparam int unsigned SUM_W = INTEG_W + LEVELS;
  localparam int unsigned DIFF_W = INTEG_W + 2;

  logic [STAGES-1:0] sample_stage;
  logic [STAGES-1:1] sample_q;

  if (STAGES < 2) begin : g_size
    $error("lds_pll_seed needs LANES >= 8");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else begin
      sample_q <= sample_stage[STAGES-2:0];
    end
  end

  assign sample_stage = {sample_q, sample};

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    logic signed [  SUM_W-1:0] node_value[2:2*LANES-1];
    logic signed [INTEG_W-1:0] mean_q;
    logic signed [ DIFF_W-1:0] corrected;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_leaf
      assign node_value[LANES+lane] = SUM_W'($signed(lane_integ[pol][lane]));
    end

    // adder tree, one registered level per cycle
    for (genvar node = 2; node < LANES; node++) begin : g_node
      localparam int unsigned LEVEL = LEVELS - $clog2(node + 1) + 1;
      logic signed [SUM_W-1:0] sum_q;

      always_ff @(posedge clk) begin
        if (sample_stage[LEVEL-1]) begin
          sum_q <= node_value[2*node] + node_value[2*node+1];
        end
      end

      assign node_value[node] = sum_q;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mean_q <= '0;
      end else if (sample_stage[STAGES-1]) begin
        mean_q <= INTEG_W'((node_value[2] + node_value[3]) >>> LEVELS);
      end
    end

    // seed of the next superframe
    assign corrected = DIFF_W'(mean_q) - (DIFF_W'(foe_delta) <<< 8);

    always_ff @(posedge clk) begin
      if (start) begin
        if (first_after_lock) begin
          seed[pol] <= '0;
        end else if (corrected > DIFF_W'((1 << (INTEG_W - 1)) - 1)) begin
          seed[pol] <= INTEG_W'((1 << (INTEG_W - 1)) - 1);
        end else if (corrected < -DIFF_W'(1 << (INTEG_W - 1))) begin
          seed[pol] <= INTEG_W'(-(1 << (INTEG_W - 1)));
        end else begin
          seed[pol] <= corrected[INTEG_W-1:0];
        end
      end
    end
  end

endmodule
