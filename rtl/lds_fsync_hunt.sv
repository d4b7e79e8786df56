module lds_fsync_hunt
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                beat_valid,
    input  logic                beat_valid_next,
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
  localparam int unsigned COPY_LANES = (LANES < 8) ? LANES : 8;
  localparam int unsigned COPIES = LANES / COPY_LANES;

  // pilot patterns
  logic [3:0][POLS-1:0][HEAD_PILOTS-2:0][1:0] head_pattern;
  logic [BODY_MAX-1:0][POLS-1:0][1:0] body_pattern;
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
      seed_q   <= '0;
      s_half_q <= 1'b0;
      p_sel_q  <= PSEL_32;
    end else if (pattern_change) begin
      seed_q   <= cfg_seed;
      s_half_q <= cfg_s_half;
      p_sel_q  <= cfg_p_sel;
    end
  end

  // Every group of lanes has its own copy of the beat strobe, the patterns and the threshold, each
  // in its own blocks marked keep. A single net into every lane slice misses the clock at
  // LANES = 128 because the floorplan adds no buffers. The strobe copies load from the next
  // strobe, and the threshold copy is taken one stage ahead of the lane multiply, so the lanes
  // see every value in the same beat as before.
  logic [COPIES-1:0] copy_valid_q;
  logic [COPIES-1:0][3:0][POLS-1:0][HEAD_PILOTS-2:0][1:0] copy_head_q;
  logic [COPIES-1:0][BODY_MAX-1:0][POLS-1:0][1:0] copy_body_q;
  logic [COPIES-1:0][7:0] copy_thr_q;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_valid_q[copy] <= 1'b0;
      end else begin
        copy_valid_q[copy] <= beat_valid_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_head_q[copy] <= '0;
        copy_body_q[copy] <= '0;
      end else if (pattern_change) begin
        copy_head_q[copy] <= head_pattern;
        copy_body_q[copy] <= body_pattern;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (beat_valid) begin
        copy_thr_q[copy] <= cfg_hunt_thr;
      end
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

  hunt_metric_t [2:0][LANES-1:0] late_q;

  // window of the previous beat and the symbols one pilot period back
  coarse_iq_t [POLS-1:0][WINDOW-1:0] window;
  coarse_iq_t [POLS-1:0][LANES-1:0] back;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned slot = 0; slot < WINDOW; slot++) begin
        window[pol][slot] = (slot < LANES) ? history_q[1][pol][slot] : history_q[0][pol][slot-LANES];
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
  end

  // lag products of the slots past the last lane, which only the heads of the last lanes read
  prod_t [HEAD_PILOTS-3:0][POLS-1:0] edge_lag_q;
  logic [HEAD_PILOTS-3:0][PAIR_ENERGY_W-1:0] edge_energy_q;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      for (int unsigned n = 0; n < HEAD_PILOTS - 2; n++) begin
        logic [PAIR_ENERGY_W-1:0] pair_energy;
        pair_energy = '0;
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          edge_lag_q[n][pol] <= lag_product(window[pol][LANES+n+1], window[pol][LANES+n]);
          pair_energy = pair_energy + PAIR_ENERGY_W'(energy(window[pol][LANES+n+1])) +
              PAIR_ENERGY_W'(energy(window[pol][LANES+n]));
        end
        edge_energy_q[n] <= pair_energy;
      end
    end
  end

  // lane slices
  /* verilator lint_off UNUSEDSIGNAL */
  // lane 0 reads its own product inside its slice
  prod_t [LANES+HEAD_PILOTS-3:0][POLS-1:0] lag_q;
  logic [LANES+HEAD_PILOTS-3:0][PAIR_ENERGY_W-1:0] lag_energy_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_t [3:0][LANES-1:0] head_sum;
  logic [LANES-1:0][ESUM_W-1:0] head_energy;
  sum_t [BODY_MAX-1:0][LANES-1:0] body_sum;
  logic [LANES-1:0][PAIR_ENERGY_W-1:0] lagp_energy_q;
  hunt_metric_t [LANES-1:0] final_metric;
  logic [LANES-1:0] pass_q;

  for (genvar n = 0; n < HEAD_PILOTS - 2; n++) begin : g_edge
    assign lag_q[LANES+n] = edge_lag_q[n];
    assign lag_energy_q[LANES+n] = edge_energy_q[n];
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    coarse_iq_t [POLS-1:0] window_here;
    coarse_iq_t [POLS-1:0] window_next;
    coarse_iq_t [POLS-1:0] lane_back;
    sum_t [3:0] lane_head_sum;
    sum_t [BODY_MAX-1:0] lane_body_sum;

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign window_here[pol] = window[pol][lane];
      assign window_next[pol] = window[pol][lane+1];
      assign lane_back[pol]   = back[pol][lane];
    end

    assign final_metric[lane] = cfg_s_half ? late_q[0][lane] : late_q[2][lane];

    lds_fsync_lane u_lane (
        .clk          (clk),
        .beat_valid   (copy_valid_q[lane/COPY_LANES]),
        .window_here  (window_here),
        .window_next  (window_next),
        .back         (lane_back),
        .head_pattern (copy_head_q[lane/COPY_LANES]),
        .body_pattern (copy_body_q[lane/COPY_LANES]),
        .ahead_lag    (lag_q[lane+HEAD_PILOTS-2:lane+1]),
        .ahead_energy (lag_energy_q[lane+HEAD_PILOTS-2:lane+1]),
        .final_zh     (final_metric[lane].zh),
        .final_w      (final_metric[lane].w),
        .final_e      (final_metric[lane].e),
        .final_eh     (final_metric[lane].eh),
        .final_weakest(final_metric[lane].weakest),
        .hunt_thr     (copy_thr_q[lane/COPY_LANES]),
        .lag_q        (lag_q[lane]),
        .lag_energy_q (lag_energy_q[lane]),
        .head_sum     (lane_head_sum),
        .head_energy  (head_energy[lane]),
        .body_sum     (lane_body_sum),
        .body_energy_q(lagp_energy_q[lane]),
        .pass_q       (pass_q[lane])
    );

    for (genvar k = 0; k < 4; k++) begin : g_head
      assign head_sum[k][lane] = lane_head_sum[k];
    end
    for (genvar j = 0; j < BODY_MAX; j++) begin : g_body
      assign body_sum[j][lane] = lane_body_sum[j];
    end
  end

  // candidate chains, two slices a lane. the hunt picks the in-body terms of each body stage,
  // which come from other lanes once LANES exceeds P_MIN.
  hunt_metric_t [LANES-1:0] chain_end;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_chain
    sum_t [BODY_STAGES-1:0][BODY_SLOTS-1:0] term;
    logic [BODY_STAGES-1:0][BODY_SLOTS-1:0][PAIR_ENERGY_W-1:0] term_energy;

    for (genvar stage = 0; stage <= B_MAX; stage++) begin : g_stage
      if (body_stage(stage)) begin : g_body
        sum_t [BODY_SLOTS-1:0] stage_term;
        logic [BODY_SLOTS-1:0][PAIR_ENERGY_W-1:0] stage_energy;

        // Only one pilot period is active, so the terms of the three periods share one adder per
        // slot of the beat.
        always_comb begin
          for (int unsigned slot = 0; slot < BODY_SLOTS; slot++) begin
            stage_term[slot]   = '0;
            stage_energy[slot] = '0;
            for (int unsigned option = 0; option < 3; option++) begin
              int unsigned found;
              found = 0;
              for (int unsigned j = 1; j < S_MAX / (P_MIN << option); j++) begin
                if ((lane + j * (P_MIN << option)) / LANES == stage) begin
                  if (found == slot && cfg_p_sel == p_sel_e'(option) &&
                      (!cfg_s_half || j < S_MAX / 2 / (P_MIN << option))) begin
                    stage_term[slot]   = body_sum[j-1][(lane+j*(P_MIN<<option))%LANES];
                    stage_energy[slot] = lagp_energy_q[(lane+j*(P_MIN<<option))%LANES];
                  end
                  found++;
                end
              end
            end
          end
        end

        assign term[body_rank(stage)] = stage_term;
        assign term_energy[body_rank(stage)] = stage_energy;
      end
    end

    hunt_head_t head_end;
    hunt_body_t body_end;

    lds_fsync_chain_head u_chain_head (
        .clk        (clk),
        .beat_valid (beat_valid),
        .cfg_s_half (cfg_s_half),
        .head_sum   ({head_sum[2][lane], head_sum[1][lane], head_sum[0][lane]}),
        .head_energy(HEAD_TOTAL_W'(head_energy[lane])),
        .chain_out  (head_end)
    );

    lds_fsync_chain_body u_chain_body (
        .clk        (clk),
        .beat_valid (beat_valid),
        .cfg_s_half (cfg_s_half),
        .head_energy(head_energy[lane]),
        .body_term  (term),
        .body_energy(term_energy),
        .chain_out  (body_end)
    );

    assign chain_end[lane] = '{
            zh: head_end.zh,
            w: body_end.w,
            e: body_end.e,
            eh: head_end.eh,
            weakest: head_end.weakest
        };
  end

  // later heads, with plain delays between them, so each head is added at the same beat as in a
  // chain of flops
  logic [2:0] late_add;

  assign late_add = {!cfg_s_half, !cfg_s_half, cfg_s_half};

  for (genvar step = 0; step < 3; step++) begin : g_late
    localparam int unsigned GAP = (step == 2) ? B_MAX - 1 : B_MAX / 2 - 1;
    localparam int unsigned HEAD = (step == 1) ? 2 : 3;

    hunt_metric_t [LANES-1:0] line_in;
    hunt_metric_t [LANES-1:0] line_out;
    hunt_metric_t [LANES-1:0] next;

    if (step == 0) begin : g_first
      assign line_in = chain_end;
    end else begin : g_follow
      assign line_in = late_q[step-1];
    end

    lds_delay_line #(
        .WIDTH($bits(hunt_metric_t) * LANES),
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
          next[lane].eh = next[lane].eh + HEAD_TOTAL_W'(head_energy[lane]);
          if (HEAD_ENERGY_W'(head_energy[lane]) < next[lane].weakest) begin
            next[lane].weakest = HEAD_ENERGY_W'(head_energy[lane]);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (beat_valid) begin
        late_q[step] <= next;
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
