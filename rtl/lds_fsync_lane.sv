module lds_fsync_lane
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                                                                    clk,
    input  logic                                                                    beat_valid,
    input  coarse_iq_t [         POLS-1:0]                                          window_here,
    input  coarse_iq_t [         POLS-1:0]                                          window_next,
    input  coarse_iq_t [         POLS-1:0]                                          back,
    input  logic       [              3:0][         POLS-1:0][HEAD_PILOTS-2:0][1:0] head_pattern,
    input  logic       [     BODY_MAX-1:0][         POLS-1:0][            1:0]      body_pattern,
    input  prod_t      [  HEAD_PILOTS-3:0][         POLS-1:0]                       ahead_lag,
    input  logic       [  HEAD_PILOTS-3:0][PAIR_ENERGY_W-1:0]                       ahead_energy,
    input  sum_t                                                                    final_zh,
    input  sum_t                                                                    final_w,
    input  logic       [       ESUM_W-1:0]                                          final_e,
    input  logic       [ HEAD_TOTAL_W-1:0]                                          final_eh,
    input  logic       [HEAD_ENERGY_W-1:0]                                          final_weakest,
    input  logic       [              7:0]                                          hunt_thr,
    output prod_t      [         POLS-1:0]                                          lag_q,
    output logic       [PAIR_ENERGY_W-1:0]                                          lag_energy_q,
    output sum_t       [              3:0]                                          head_sum,
    output logic       [       ESUM_W-1:0]                                          head_energy,
    output sum_t       [     BODY_MAX-1:0]                                          body_sum,
    output logic       [PAIR_ENERGY_W-1:0]                                          body_energy_q,
    output logic                                                                    pass_q
);

  // products of the previous beat
  prod_t [POLS-1:0] lag;
  logic [PAIR_ENERGY_W-1:0] lag_energy;
  prod_t [POLS-1:0] body_lag;
  logic [PAIR_ENERGY_W-1:0] body_energy;
  prod_t [POLS-1:0] body_lag_q;

  always_comb begin
    lag_energy  = '0;
    body_energy = '0;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      lag[pol] = lag_product(window_next[pol], window_here[pol]);
      lag_energy = lag_energy + PAIR_ENERGY_W'(energy(window_next[pol])) +
          PAIR_ENERGY_W'(energy(window_here[pol]));
      body_lag[pol] = lag_product(window_here[pol], back[pol]);
      body_energy = body_energy + PAIR_ENERGY_W'(energy(window_here[pol])) +
          PAIR_ENERGY_W'(energy(back[pol]));
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      lag_q <= lag;
      lag_energy_q <= lag_energy;
      body_lag_q <= body_lag;
      body_energy_q <= body_energy;
    end
  end

  // stripped terms
  always_comb begin
    prod_t [HEAD_PILOTS-2:0][POLS-1:0] head_lag;
    logic [HEAD_PILOTS-2:0][PAIR_ENERGY_W-1:0] head_lag_energy;

    head_lag[0] = lag_q;
    head_lag_energy[0] = lag_energy_q;
    for (int unsigned n = 1; n < HEAD_PILOTS - 1; n++) begin
      head_lag[n] = ahead_lag[n-1];
      head_lag_energy[n] = ahead_energy[n-1];
    end

    head_energy = '0;
    for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
      head_energy = head_energy + ESUM_W'(head_lag_energy[n]);
    end
    for (int unsigned k = 0; k < 4; k++) begin
      head_sum[k] = '0;
      for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          prod_t term;
          term = turn(head_lag[n][pol], head_pattern[k][pol][n]);
          head_sum[k].i = head_sum[k].i + SUM_W'(term.i);
          head_sum[k].q = head_sum[k].q + SUM_W'(term.q);
        end
      end
    end
    for (int unsigned j = 0; j < BODY_MAX; j++) begin
      body_sum[j] = '0;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        prod_t term;
        term = turn(body_lag_q[pol], body_pattern[j][pol]);
        body_sum[j].i = body_sum[j].i + SUM_W'(term.i);
        body_sum[j].q = body_sum[j].q + SUM_W'(term.q);
      end
    end
  end

  // threshold test
  localparam int unsigned BALANCE_W = HEAD_ENERGY_W + $clog2(HEAD_BALANCE);

  logic [3:0][SUM_W-1:0] abs_q;
  logic [ESUM_W-1:0] energy_q;
  logic [3:0][SUM_W-1:0] order_q;
  logic [METRIC_W-1:0] limit2_q;
  logic [1:0][MAG_W-1:0] mag_q;
  logic [METRIC_W-1:0] limit3_q;
  logic [HEAD_TOTAL_W-1:0] eh_q;
  logic [HEAD_ENERGY_W-1:0] weakest_q;
  logic [2:1] low_q;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      abs_q[0] <= final_zh.i < 0 ? SUM_W'(-final_zh.i) : SUM_W'(final_zh.i);
      abs_q[1] <= final_zh.q < 0 ? SUM_W'(-final_zh.q) : SUM_W'(final_zh.q);
      abs_q[2] <= final_w.i < 0 ? SUM_W'(-final_w.i) : SUM_W'(final_w.i);
      abs_q[3] <= final_w.q < 0 ? SUM_W'(-final_w.q) : SUM_W'(final_w.q);
      energy_q <= final_e;
      eh_q <= final_eh;
      weakest_q <= final_weakest;

      for (int unsigned pair = 0; pair < 2; pair++) begin
        if (abs_q[2*pair] > abs_q[2*pair+1]) begin
          order_q[2*pair]   <= abs_q[2*pair];
          order_q[2*pair+1] <= abs_q[2*pair+1];
        end else begin
          order_q[2*pair]   <= abs_q[2*pair+1];
          order_q[2*pair+1] <= abs_q[2*pair];
        end
      end
      limit2_q <= METRIC_W'(hunt_thr) * METRIC_W'(energy_q);
      low_q[1] <= (weakest_q < HEAD_ENERGY_W'(HEAD_FLOOR)) ||
          (BALANCE_W'(weakest_q) * BALANCE_W'(HEAD_BALANCE) < BALANCE_W'(eh_q));

      for (int unsigned pair = 0; pair < 2; pair++) begin
        mag_q[pair] <= MAG_W'(order_q[2*pair]) + MAG_W'((3 * (MAG_W + 2)'(order_q[2*pair+1])) >> 3);
      end
      limit3_q <= limit2_q;
      low_q[2] <= low_q[1];

      pass_q   <= !low_q[2] && ((METRIC_W'(mag_q[0]) + METRIC_W'(mag_q[1])) << 8) > limit3_q;
    end
  end

endmodule
