module lds_fsync_check
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                beat_valid,
    input  logic                                head_valid,
    input  logic [EPOCH_W-1:0]                  head_tag,
    input  iq_t  [   POLS-1:0][HEAD_PILOTS-1:0] head,
    input  logic [ LFSR_W-1:0]                  head_lfsr,
    input  logic [        7:0]                  check_thr,
    output logic                                result_valid,
    output logic [EPOCH_W-1:0]                  result_tag,
    output logic                                result_match
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned CSUM_W = PROD_W + 3;

  // control tags along the pipeline
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][EPOCH_W-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else if (beat_valid) begin
      valid_q <= {valid_q[STAGES-2:0], head_valid};
      tag_q   <= {tag_q[STAGES-2:0], head_tag};
    end
  end

  // products and strip pattern
  prod_t [POLS-1:0][HEAD_PILOTS-2:0] product_q;
  logic [HEAD_PILOTS-2:0][PAIR_ENERGY_W-1:0] pair_energy_q;
  logic [POLS-1:0][HEAD_PILOTS-2:0][1:0] strip_q;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      strip_q <= head_strip(head_bits(head_lfsr));
      for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
        logic [PAIR_ENERGY_W-1:0] pair_energy;
        pair_energy = '0;
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          product_q[pol][n] <= lag_product(coarse_iq(head[pol][n+1]), coarse_iq(head[pol][n]));
          pair_energy = pair_energy + PAIR_ENERGY_W'(energy(coarse_iq(head[pol][n+1]))) +
              PAIR_ENERGY_W'(energy(coarse_iq(head[pol][n])));
        end
        pair_energy_q[n] <= pair_energy;
      end
    end
  end

  // stripped sum
  logic signed [CSUM_W-1:0] sum_i_q;
  logic signed [CSUM_W-1:0] sum_q_q;
  logic [PAIR_ENERGY_W+1:0] energy_q;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      logic signed [CSUM_W-1:0] sum_i;
      logic signed [CSUM_W-1:0] sum_q;
      logic [PAIR_ENERGY_W+1:0] energy_sum;
      sum_i = '0;
      sum_q = '0;
      energy_sum = '0;
      for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          prod_t term;
          term  = turn(product_q[pol][n], strip_q[pol][n]);
          sum_i = sum_i + CSUM_W'(term.i);
          sum_q = sum_q + CSUM_W'(term.q);
        end
        energy_sum = energy_sum + (PAIR_ENERGY_W + 2)'(pair_energy_q[n]);
      end
      sum_i_q  <= sum_i;
      sum_q_q  <= sum_q;
      energy_q <= energy_sum;
    end
  end

  // magnitude against threshold
  logic [1:0][CSUM_W-1:0] abs_q;
  logic [1:0][CSUM_W-1:0] order_q;
  logic [CSUM_W:0] mag_q;
  logic [METRIC_W-1:0] limit_q;
  logic [METRIC_W-1:0] limit2_q;
  logic [METRIC_W-1:0] limit3_q;
  logic match_q;
  logic match2_q;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      abs_q[0] <= sum_i_q < 0 ? CSUM_W'(-sum_i_q) : CSUM_W'(sum_i_q);
      abs_q[1] <= sum_q_q < 0 ? CSUM_W'(-sum_q_q) : CSUM_W'(sum_q_q);
      limit_q <= METRIC_W'(check_thr) * METRIC_W'(energy_q);

      order_q[0] <= abs_q[0] > abs_q[1] ? abs_q[0] : abs_q[1];
      order_q[1] <= abs_q[0] > abs_q[1] ? abs_q[1] : abs_q[0];
      limit2_q <= limit_q;

      mag_q <= (CSUM_W + 1)'(order_q[0]) + (CSUM_W + 1)'((3 * (CSUM_W + 2)'(order_q[1])) >> 3);
      limit3_q <= limit2_q;

      match_q <= (METRIC_W'(mag_q) << 8) > limit3_q;
      match2_q <= match_q;
    end
  end

  assign result_valid = valid_q[STAGES-1];
  assign result_tag   = tag_q[STAGES-1];
  assign result_match = match2_q;

endmodule
