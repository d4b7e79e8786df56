module lds_fsync_hunt
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                beat_valid,
    input  beat_t               beat_data,
    input  logic                cfg_s_half,
    input  p_sel_e              cfg_p_sel,
    input  logic   [LFSR_W-1:0] cfg_seed,
    input  logic   [       7:0] cfg_hunt_thr,
    output logic                hunt_restart,
    output logic                hunt_hit,
    output logic   [LANE_W-1:0] hunt_lane
);

  localparam int unsigned BACK_BEATS = (P_MAX >= LANES) ? P_MAX / LANES : 1;
  localparam int unsigned HISTORY = BACK_BEATS + 2;
  localparam int unsigned WINDOW = LANES + HEAD_PILOTS - 1;
  localparam int unsigned GROUP = (LANES < 16) ? LANES : 16;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned GROUP_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned PAD = 2;

  typedef struct packed {
    sum_t zh;
    sum_t w;
    logic [ESUM_W-1:0] e;
  } metric_t;

  // pilot patterns
  logic [3:0][POLS-1:0][HEAD_PILOTS-2:0][1:0] head_pattern;
  logic [BODY_MAX-1:0][POLS-1:0][1:0] body_pattern;
  logic [3:0][POLS-1:0][HEAD_PILOTS-2:0][1:0] head_pattern_q;
  logic [BODY_MAX-1:0][POLS-1:0][1:0] body_pattern_q;
  logic pattern_change;
  logic [LFSR_W-1:0] seed_q;
  logic s_half_q;
  p_sel_e p_sel_q;

  always_comb begin
    logic [STREAM_BITS-1:0] stream;
    logic [1:0] earlier;
    logic [1:0] later;
    stream = lfsr_stream(cfg_seed);
    for (int unsigned k = 0; k < 4; k++) begin
      head_pattern[k] = head_strip(head_bits(sb_jump(cfg_seed, cfg_s_half, cfg_p_sel, k)));
    end
    for (int unsigned j = 1; j <= BODY_MAX; j++) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        if (j == 1) begin
          earlier = quarter(stream[2*pol], stream[2*pol+1]);
        end else begin
          earlier = quarter(stream[4*(2+j)+2*pol], stream[4*(2+j)+2*pol+1]);
        end
        later = quarter(stream[4*(3+j)+2*pol], stream[4*(3+j)+2*pol+1]);
        body_pattern[j-1][pol] = earlier - later;
      end
    end
  end

  assign pattern_change = (cfg_seed != seed_q) || (cfg_s_half != s_half_q) || (cfg_p_sel != p_sel_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q <= '0;
      s_half_q <= 1'b0;
      p_sel_q <= PSEL_32;
      head_pattern_q <= '0;
      body_pattern_q <= '0;
    end else if (pattern_change) begin
      seed_q <= cfg_seed;
      s_half_q <= cfg_s_half;
      p_sel_q <= cfg_p_sel;
      head_pattern_q <= head_pattern;
      body_pattern_q <= body_pattern;
    end
  end

  // coarse history
  coarse_iq_t [HISTORY-1:0][POLS-1:0][LANES-1:0] history_q;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        history_q[0][0][lane] <= coarse_iq(beat_data.x[lane]);
        history_q[0][1][lane] <= coarse_iq(beat_data.y[lane]);
      end
      for (int unsigned age = 1; age < HISTORY; age++) begin
        history_q[age] <= history_q[age-1];
      end
    end
  end

  // products of the window of the previous beat
  prod_t [POLS-1:0][WINDOW-2:0] lag1;
  logic [WINDOW-2:0][PAIR_ENERGY_W-1:0] lag1_energy;
  prod_t [POLS-1:0][LANES-1:0] lagp;
  logic [LANES-1:0][PAIR_ENERGY_W-1:0] lagp_energy;
  prod_t [POLS-1:0][WINDOW-2:0] lag1_q;
  logic [WINDOW-2:0][PAIR_ENERGY_W-1:0] lag1_energy_q;
  prod_t [POLS-1:0][LANES-1:0] lagp_q;
  logic [LANES-1:0][PAIR_ENERGY_W-1:0] lagp_energy_q;

  always_comb begin
    coarse_iq_t [POLS-1:0][WINDOW-1:0] window;
    coarse_iq_t [POLS-1:0][ LANES-1:0] back;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned slot = 0; slot < WINDOW; slot++) begin
        window[pol][slot] = (slot < LANES) ? history_q[1][pol][slot] : history_q[0][pol][slot-LANES];
      end
    end

    for (int unsigned slot = 0; slot < WINDOW - 1; slot++) begin
      lag1_energy[slot] = '0;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        lag1[pol][slot] = lag_product(window[pol][slot+1], window[pol][slot]);
        lag1_energy[slot] = lag1_energy[slot] + PAIR_ENERGY_W'(energy(window[pol][slot+1])) +
            PAIR_ENERGY_W'(energy(window[pol][slot]));
      end
    end

    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        back[pol][lane] = '0;
        for (int unsigned option = 0; option < 3; option++) begin
          int offset;
          int beats_back;
          offset = int'(lane) - int'(P_MIN << option);
          beats_back = (offset >= 0) ? 0 : (-offset + int'(LANES) - 1) / int'(LANES);
          if (cfg_p_sel == p_sel_e'(option)) begin
            back[pol][lane] = history_q[1+beats_back][pol][offset+beats_back*int'(LANES)];
          end
        end
      end
    end

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lagp_energy[lane] = '0;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        lagp[pol][lane] = lag_product(window[pol][lane], back[pol][lane]);
        lagp_energy[lane] = lagp_energy[lane] + PAIR_ENERGY_W'(energy(window[pol][lane])) +
            PAIR_ENERGY_W'(energy(back[pol][lane]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      lag1_q <= lag1;
      lag1_energy_q <= lag1_energy;
      lagp_q <= lagp;
      lagp_energy_q <= lagp_energy;
    end
  end

  // stripped terms shared by every stage
  sum_t [3:0][LANES-1:0] head_sum;
  logic [LANES-1:0][ESUM_W-1:0] head_energy;
  sum_t [BODY_MAX-1:0][LANES-1:0] body_sum;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      head_energy[lane] = '0;
      for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
        head_energy[lane] = head_energy[lane] + ESUM_W'(lag1_energy_q[lane+n]);
      end
      for (int unsigned k = 0; k < 4; k++) begin
        head_sum[k][lane] = '0;
        for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
          for (int unsigned pol = 0; pol < POLS; pol++) begin
            prod_t term;
            term = turn(lag1_q[pol][lane+n], head_pattern_q[k][pol][n]);
            head_sum[k][lane].i = head_sum[k][lane].i + SUM_W'(term.i);
            head_sum[k][lane].q = head_sum[k][lane].q + SUM_W'(term.q);
          end
        end
      end
      for (int unsigned j = 0; j < BODY_MAX; j++) begin
        body_sum[j][lane] = '0;
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          prod_t term;
          term = turn(lagp_q[pol][lane], body_pattern_q[j][pol]);
          body_sum[j][lane].i = body_sum[j][lane].i + SUM_W'(term.i);
          body_sum[j][lane].q = body_sum[j][lane].q + SUM_W'(term.q);
        end
      end
    end
  end

  // candidate chain, stage i holds the candidate that started i beats ago. pilots of sub-block 0
  // are added up to stage B_MAX, and past it only the heads of sub-blocks 1 to 3.
  metric_t [B_MAX:0][LANES-1:0] chain_q;

  for (genvar stage = 0; stage <= B_MAX; stage++) begin : g_stage
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      metric_t previous;
      metric_t next;

      if (stage == 0) begin : g_start
        assign previous = '0;
      end else begin : g_follow
        assign previous = chain_q[stage-1][lane];
      end

      always_comb begin
        next = previous;

        // heads of sub-blocks 0 to 3
        for (int unsigned k = 0; k < 4; k++) begin
          if ((stage == k * B_MAX && !cfg_s_half) || (stage == k * (B_MAX / 2) && cfg_s_half)) begin
            next.zh.i = next.zh.i + head_sum[k][lane].i;
            next.zh.q = next.zh.q + head_sum[k][lane].q;
            next.e = next.e + head_energy[lane];
          end
        end

        // in-body pilots of sub-block 0
        for (int unsigned option = 0; option < 3; option++) begin
          for (int unsigned j = 1; j < S_MAX / (P_MIN << option); j++) begin
            if ((lane + j * (P_MIN << option)) / LANES == stage) begin
              if (cfg_p_sel == p_sel_e'(option) &&
                  (!cfg_s_half || j < S_MAX / 2 / (P_MIN << option))) begin
                next.w.i = next.w.i + body_sum[j-1][(lane+j*(P_MIN<<option))%LANES].i;
                next.w.q = next.w.q + body_sum[j-1][(lane+j*(P_MIN<<option))%LANES].q;
                next.e   = next.e + ESUM_W'(lagp_energy_q[(lane+j*(P_MIN<<option))%LANES]);
              end
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (beat_valid) begin
          chain_q[stage][lane] <= next;
        end
      end
    end
  end

  // later heads, with plain delays between them, so each head is added at the same beat as in a
  // chain of flops
  metric_t [2:0][LANES-1:0] late_q;
  logic [2:0] late_add;

  assign late_add = {!cfg_s_half, !cfg_s_half, cfg_s_half};

  for (genvar step = 0; step < 3; step++) begin : g_late
    localparam int unsigned GAP = (step == 2) ? B_MAX - 1 : B_MAX / 2 - 1;
    localparam int unsigned HEAD = (step == 1) ? 2 : 3;

    metric_t [LANES-1:0] line_in;
    metric_t [LANES-1:0] line_out;
    metric_t [LANES-1:0] next;

    if (step == 0) begin : g_first
      assign line_in = chain_q[B_MAX];
    end else begin : g_follow
      assign line_in = late_q[step-1];
    end

    lds_delay_line #(
        .WIDTH($bits(metric_t) * LANES),
        .DEPTH(GAP)
    ) u_line (
        .clk     (clk),
        .rst_n   (rst_n),
        .enable  (beat_valid),
        .in_data (line_in),
        .out_data(line_out)
    );

    always_comb begin
      next = line_out;
      if (late_add[step]) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          next[lane].zh.i = next[lane].zh.i + head_sum[HEAD][lane].i;
          next[lane].zh.q = next[lane].zh.q + head_sum[HEAD][lane].q;
          next[lane].e = next[lane].e + head_energy[lane];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (beat_valid) begin
        late_q[step] <= next;
      end
    end
  end

  // threshold test
  logic [LANES-1:0][3:0][SUM_W-1:0] abs_q;
  logic [LANES-1:0][METRIC_W-1:0] limit_q;
  logic [LANES-1:0][3:0][SUM_W-1:0] order_q;
  logic [LANES-1:0][METRIC_W-1:0] limit2_q;
  logic [LANES-1:0][1:0][MAG_W-1:0] mag_q;
  logic [LANES-1:0][METRIC_W-1:0] limit3_q;
  logic [LANES-1:0] pass_q;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        metric_t final_metric;
        final_metric = cfg_s_half ? late_q[0][lane] : late_q[2][lane];
        abs_q[lane][0] <= final_metric.zh.i < 0 ? SUM_W'(-final_metric.zh.i) : SUM_W'(final_metric.zh.i);
        abs_q[lane][1] <= final_metric.zh.q < 0 ? SUM_W'(-final_metric.zh.q) : SUM_W'(final_metric.zh.q);
        abs_q[lane][2] <= final_metric.w.i < 0 ? SUM_W'(-final_metric.w.i) : SUM_W'(final_metric.w.i);
        abs_q[lane][3] <= final_metric.w.q < 0 ? SUM_W'(-final_metric.w.q) : SUM_W'(final_metric.w.q);
        limit_q[lane] <= METRIC_W'(cfg_hunt_thr) * METRIC_W'(final_metric.e);

        for (int unsigned pair = 0; pair < 2; pair++) begin
          if (abs_q[lane][2*pair] > abs_q[lane][2*pair+1]) begin
            order_q[lane][2*pair]   <= abs_q[lane][2*pair];
            order_q[lane][2*pair+1] <= abs_q[lane][2*pair+1];
          end else begin
            order_q[lane][2*pair]   <= abs_q[lane][2*pair+1];
            order_q[lane][2*pair+1] <= abs_q[lane][2*pair];
          end
        end
        limit2_q[lane] <= limit_q[lane];

        for (int unsigned pair = 0; pair < 2; pair++) begin
          mag_q[lane][pair] <= MAG_W'(order_q[lane][2*pair]) +
              MAG_W'((3 * (MAG_W + 2)'(order_q[lane][2*pair+1])) >> 3);
        end
        limit3_q[lane] <= limit2_q[lane];

        pass_q[lane] <= ((METRIC_W'(mag_q[lane][0]) + METRIC_W'(mag_q[lane][1])) << 8) > limit3_q[lane];
      end
    end
  end

  // lowest passing lane
  logic [GROUPS-1:0] group_any_q;
  logic [GROUPS-1:0][GROUP_W-1:0] group_index_q;
  logic [PAD:0] hit_q;
  logic [PAD:0][LANE_W-1:0] lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_q <= '0;
      hit_q <= '0;
    end else if (beat_valid) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        group_any_q[group] <= |pass_q[group*GROUP+:GROUP];
      end
      hit_q[0] <= |group_any_q;
      for (int unsigned stage = 1; stage <= PAD; stage++) begin
        hit_q[stage] <= hit_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        group_index_q[group] <= '0;
        for (int lane = GROUP - 1; lane >= 0; lane--) begin
          if (pass_q[group*GROUP+lane]) begin
            group_index_q[group] <= GROUP_W'(lane);
          end
        end
      end
      lane_q[0] <= '0;
      for (int group = GROUPS - 1; group >= 0; group--) begin
        if (group_any_q[group]) begin
          lane_q[0] <= LANE_W'(group * GROUP) + LANE_W'(group_index_q[group]);
        end
      end
      for (int unsigned stage = 1; stage <= PAD; stage++) begin
        lane_q[stage] <= lane_q[stage-1];
      end
    end
  end

  assign hunt_restart = pattern_change;
  assign hunt_hit = hit_q[PAD];
  assign hunt_lane = lane_q[PAD];

endmodule
