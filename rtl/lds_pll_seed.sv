module lds_pll_seed
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  sample,
    input  logic        [       POLS-1:0][LANES-1:0][INTEG_W-1:0] lane_integ,
    input  logic                                                  start,
    input  logic        [SF_NUMBER_W-1:0]                         start_number,
    input  logic                                                  start_s_half,
    input  logic                                                  first_after_lock,
    input  logic signed [     FREQ_W-1:0]                         foe_delta,
    input  logic signed [     FREQ_W-1:0]                         correction,
    input  logic signed [     FREQ_W-1:0]                         window,
    input  logic        [       POLS-1:0][LANES-1:0]              lane_lost,
    input  logic                                                  drift_enable,
    output logic        [       POLS-1:0][LANES-1:0]              lane_departed,
    output logic        [       POLS-1:0][LANES-1:0][INTEG_W-1:0] seed
);

  localparam int unsigned LEVELS = $clog2(LANES);
  localparam int unsigned MEAN_STAGE = LEVELS;
  localparam int unsigned TREND_STAGE = LEVELS + 1;
  localparam int unsigned SUM_W = INTEG_W + LEVELS;
  localparam int unsigned OFFSET_W = INTEG_W + 2;
  localparam int unsigned TREND_SUM_W = INTEG_W + 2;
  localparam int unsigned SEED_SUM_W = INTEG_W + 3;
  localparam int unsigned GROUP = (LANES < DRIFT_GROUP) ? LANES : DRIFT_GROUP;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned PAIRS = GROUP * (GROUP - 1) / 2;
  localparam int unsigned RANK_W = $clog2(GROUP);
  localparam int unsigned ORDER_STAGE = 1;
  localparam int unsigned RANK_STAGE = 2;
  localparam int unsigned MIDDLE_STAGE = 3;
  localparam int unsigned CENTRE_STAGE = 4;
  localparam int unsigned DRIFT_STAGE = 5;
  localparam int unsigned FLAG_STAGE = 6;
  localparam int unsigned STAGES = (LEVELS + 2 > FLAG_STAGE + 1) ? LEVELS + 2 : FLAG_STAGE + 1;
  localparam int unsigned DRIFT_W = INTEG_W + 1;
  localparam logic signed [DRIFT_W-1:0] DRIFT_LIMIT = DRIFT_W'(DRIFT_BOUND);
  localparam logic signed [DRIFT_W-1:0] ERASE_LIMIT = DRIFT_W'(DRIFT_ERASE);
  localparam logic signed [DRIFT_W-1:0] RESTART_LIMIT = DRIFT_W'(DRIFT_RESTART);

  // below this the lane slope is mostly noise, so the trend after a lock stays 0
  localparam int unsigned SLOPE_LANES = 64;

  function automatic logic signed [INTEG_W-1:0] sat_integ(
      input logic signed [SEED_SUM_W-1:0] value);
    if (value > SEED_SUM_W'((1 << (INTEG_W - 1)) - 1)) begin
      return INTEG_W'((1 << (INTEG_W - 1)) - 1);
    end else if (value < -SEED_SUM_W'(1 << (INTEG_W - 1))) begin
      return INTEG_W'(-(1 << (INTEG_W - 1)));
    end
    return value[INTEG_W-1:0];
  endfunction

  logic [STAGES-1:0] sample_stage;
  logic [STAGES-1:1] sample_q;
  logic first_q;
  logic follows_first_q;
  logic signed [FREQ_W-1:0] delta_q;
  logic signed [FREQ_W-1:0] correction_q;
  logic signed [FREQ_W-1:0] missed;
  logic signed [INTEG_W-1:0] lock_start_q;
  logic signed [INTEG_W-1:0] window_start_q;
  logic [SF_NUMBER_W-1:0] number_q;
  logic s_half_q;
  logic continues;
  logic continues_q;
  logic halved_q;
  logic doubled_q;
  logic drift_enable_q;

  if (LEVELS < 3 || LANES != (1 << LEVELS)) begin : g_size
    $error("lds_pll_seed needs LANES to be a power of two of at least 8");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else begin
      sample_q <= sample_stage[STAGES-2:0];
    end
  end

  assign sample_stage = {sample_q, sample};

  // format of the superframe sampled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_enable_q <= 1'b0;
    end else if (sample) begin
      drift_enable_q <= drift_enable;
    end
  end

  // the means of two superframes are only one period apart when they follow each other with the same S
  assign continues = (start_number == number_q + SF_NUMBER_W'(1)) && (start_s_half == s_half_q);

  // a second superframe after a lock that does not continue the first lacks its correction in foe_delta
  assign missed = (first_q && !continues) ? correction_q : '0;

  // header of the superframe in the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b0;
      follows_first_q <= 1'b0;
      delta_q <= '0;
      correction_q <= '0;
      lock_start_q <= '0;
      window_start_q <= '0;
      number_q <= '0;
      s_half_q <= 1'b0;
      continues_q <= 1'b0;
      halved_q <= 1'b0;
      doubled_q <= 1'b0;
    end else if (start) begin
      first_q <= first_after_lock;
      follows_first_q <= first_q;
      delta_q <= foe_delta;
      correction_q <= first_after_lock ? correction : '0;
      // 256 times an 18-bit correction fills the 26-bit integrator without saturation
      lock_start_q <= {correction, 8'd0};
      window_start_q <= {window, 8'd0};
      number_q <= start_number;
      s_half_q <= start_s_half;
      continues_q <= continues;
      halved_q <= start_s_half && !s_half_q;
      doubled_q <= !start_s_half && s_half_q;
    end
  end

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    logic signed [    INTEG_W-1:0] lane_sample_q[      LANES];
    logic signed [      SUM_W-1:0] node_value   [2:2*LANES-1];
    logic signed [    INTEG_W-1:0] mean_q;
    logic signed [    INTEG_W-1:0] mean_prev_q;
    logic signed [TREND_SUM_W-1:0] trend_sum;
    logic signed [    INTEG_W-1:0] slope;
    logic signed [    INTEG_W-1:0] trend_q;
    logic signed [   OFFSET_W-1:0] offset_q;
    logic signed [    INTEG_W-1:0] centre_q     [     GROUPS];
    logic signed [    INTEG_W-1:0] group_seed   [     GROUPS];
    logic        [     GROUPS-1:0] unsettled;
    logic        [     GROUPS-1:0] scattered;
    logic        [      LANES-1:0] departed_q;
    logic        [      LANES-1:0] restart_q;
    logic        [      LANES-1:0] prior_q;
    logic        [      LANES-1:0] far_q;
    logic        [      LANES-1:0] flagged_q;
    logic        [      LANES-1:0] window_lane;
    logic        [     GROUPS-1:0] window_group_q;
    logic                          windowed_q;

    // own sample of every lane
    for (genvar lane = 0; lane < LANES; lane++) begin : g_leaf
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_sample_q[lane] <= '0;
        end else if (sample) begin
          lane_sample_q[lane] <= lane_integ[pol][lane];
        end
      end

      assign node_value[LANES+lane] = SUM_W'(lane_sample_q[lane]);
      assign window_lane[lane] = lane_lost[pol][lane] || (restart_q[lane] && scattered[lane/GROUP]);

      always_comb begin
        if (first_q) begin
          seed[pol][lane] = lock_start_q;
        end else if (window_lane[lane]) begin
          seed[pol][lane] = window_start_q;
        end else if (restart_q[lane]) begin
          seed[pol][lane] = group_seed[lane/GROUP];
        end else begin
          seed[pol][lane] = sat_integ(SEED_SUM_W'(lane_sample_q[lane]) + SEED_SUM_W'(offset_q));
        end
      end

      // departure from the group centre
      logic signed [DRIFT_W-1:0] drift;

      assign drift = DRIFT_W'(lane_sample_q[lane]) - DRIFT_W'(centre_q[lane/GROUP]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          departed_q[lane] <= 1'b0;
          restart_q[lane] <= 1'b0;
          prior_q[lane] <= 1'b0;
          far_q[lane] <= 1'b0;
        end else if (sample_stage[DRIFT_STAGE]) begin
          departed_q[lane] <= drift_enable_q && (drift > DRIFT_LIMIT || drift < -DRIFT_LIMIT);
          restart_q[lane] <= drift_enable_q && (drift > RESTART_LIMIT || drift < -RESTART_LIMIT);
          prior_q[lane] <= departed_q[lane];
          far_q[lane] <= drift_enable_q && (drift > ERASE_LIMIT || drift < -ERASE_LIMIT);
        end
      end

      // A lane in lock departs now and then by itself and is back in its group at the next sample. Only a second
      // departure in a row, a far one or a group without a majority inside the bound erases the last segment.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flagged_q[lane] <= 1'b0;
        end else if (sample_stage[FLAG_STAGE]) begin
          flagged_q[lane] <= (departed_q[lane] && prior_q[lane]) || far_q[lane] || unsettled[lane/GROUP];
        end
      end

      assign lane_departed[pol][lane] = flagged_q[lane];
    end

    // group centres, the median of the group from the rank of every lane
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int unsigned BASE = group * GROUP;
      logic        [       PAIRS-1:0] order_q;
      logic        [       GROUP-1:0] ahead       [GROUP];
      logic        [      RANK_W-1:0] rank_q      [GROUP];
      logic signed [     INTEG_W-1:0] lower;
      logic signed [     INTEG_W-1:0] upper;
      logic signed [     INTEG_W-1:0] lower_q;
      logic signed [     INTEG_W-1:0] upper_q;
      logic        [RANK_W:0]         departures;
      logic        [RANK_W:0]         restarts;

      // one compare per pair, the lower index first on a tie
      for (genvar first = 0; first < GROUP; first++) begin : g_first
        for (genvar second = first + 1; second < GROUP; second++) begin : g_second
          localparam int unsigned PAIR = first * GROUP - first * (first + 1) / 2 + second - first - 1;

          always_ff @(posedge clk) begin
            if (sample_stage[ORDER_STAGE]) begin
              order_q[PAIR] <= (lane_sample_q[BASE+first] <= lane_sample_q[BASE+second]);
            end
          end

          assign ahead[second][first] = order_q[PAIR];
          assign ahead[first][second] = !order_q[PAIR];
        end
        assign ahead[first][first] = 1'b0;
      end

      for (genvar lane = 0; lane < GROUP; lane++) begin : g_rank
        always_ff @(posedge clk) begin
          if (sample_stage[RANK_STAGE]) begin
            rank_q[lane] <= RANK_W'($countones(ahead[lane]));
          end
        end
      end

      // the ranks are a permutation, so exactly one lane holds each middle rank
      always_comb begin
        lower = '0;
        upper = '0;
        for (int unsigned lane = 0; lane < GROUP; lane++) begin
          if (rank_q[lane] == RANK_W'(GROUP / 2 - 1)) begin
            lower = lower | lane_sample_q[BASE+lane];
          end
          if (rank_q[lane] == RANK_W'(GROUP / 2)) begin
            upper = upper | lane_sample_q[BASE+lane];
          end
        end
      end

      always_ff @(posedge clk) begin
        if (sample_stage[MIDDLE_STAGE]) begin
          lower_q <= lower;
          upper_q <= upper;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          centre_q[group] <= '0;
        end else if (sample_stage[CENTRE_STAGE]) begin
          centre_q[group] <= INTEG_W'((DRIFT_W'(lower_q) + DRIFT_W'(upper_q)) >>> 1);
        end
      end

      assign group_seed[group] = sat_integ(SEED_SUM_W'(centre_q[group]) + SEED_SUM_W'(offset_q));

      // half the group or more departed
      assign departures = (RANK_W + 1)'($countones(departed_q[BASE+:GROUP]));
      assign unsettled[group] = departures >= (RANK_W + 1)'(GROUP / 2);

      // With half the group off together the median lies between the clusters, so the restarted lanes of such a
      // group start from the FOE target as a lost lane does.
      assign restarts = (RANK_W + 1)'($countones(restart_q[BASE+:GROUP]));
      assign scattered[group] = restarts >= (RANK_W + 1)'(GROUP / 2);

      // The window starts are ORed per group one cycle ahead of ctl.first to keep the LANES-wide OR off the clock.
      // The lost and restart bits are final at least 9 cycles before ctl.first and hold until after the load.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_group_q[group] <= 1'b0;
        end else begin
          window_group_q[group] <= |window_lane[BASE+:GROUP];
        end
      end
    end

    // a superframe with lanes started from the window target keeps the trend
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        windowed_q <= 1'b0;
      end else if (start) begin
        windowed_q <= !first_after_lock && (|window_group_q);
      end
    end

    // adder tree, one registered level per cycle
    for (genvar node = 2; node < LANES; node++) begin : g_node
      localparam int unsigned LEVEL = LEVELS - $clog2(node + 1) + 1;
      logic signed [SUM_W-1:0] sum_q;

      always_ff @(posedge clk) begin
        if (sample_stage[LEVEL]) begin
          sum_q <= node_value[2*node] + node_value[2*node+1];
        end
      end

      assign node_value[node] = sum_q;
    end

    // lane slope
    if (LANES >= SLOPE_LANES) begin : g_slope
      logic signed [     SUM_W-1:0] slope_sum;
      logic signed [SEED_SUM_W-1:0] slope_q;

      // the halves sample half a period apart, so their difference over LANES/4 is the change over one period
      assign slope_sum = node_value[3] - node_value[2];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slope_q <= '0;
        end else if (sample_stage[MEAN_STAGE]) begin
          slope_q <= SEED_SUM_W'(slope_sum >>> (LEVELS - 2));
        end
      end

      assign slope = sat_integ(slope_q);
    end else begin : g_flat
      assign slope = '0;
    end

    // mean and trend
    assign trend_sum = TREND_SUM_W'(mean_q) - TREND_SUM_W'(mean_prev_q) + (TREND_SUM_W'(delta_q) <<< 8);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mean_q <= '0;
        mean_prev_q <= '0;
        trend_q <= '0;
      end else begin
        if (sample_stage[MEAN_STAGE]) begin
          mean_q <= INTEG_W'((node_value[2] + node_value[3]) >>> LEVELS);
          mean_prev_q <= mean_q;
        end
        if (sample_stage[TREND_STAGE] && !windowed_q) begin
          if (first_q || follows_first_q) begin
            trend_q <= slope;
          end else if (continues_q) begin
            trend_q <= sat_integ(SEED_SUM_W'(trend_sum));
          end else if (halved_q) begin
            trend_q <= trend_q >>> 1;
          end else if (doubled_q) begin
            trend_q <= sat_integ(SEED_SUM_W'(trend_q) <<< 1);
          end
        end
      end
    end

    // trend less the FOE change of the new superframe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offset_q <= '0;
      end else if (start) begin
        offset_q <= OFFSET_W'(trend_q) - ((OFFSET_W'(foe_delta) + OFFSET_W'(missed)) <<< 8);
      end
    end
  end

endmodule
