module lds_foe_weight
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       copy,
    input  window_sum_t [         2:0] sum,
    input  logic        [FCOUNT_W-1:0] count_a,
    input  logic        [FCOUNT_W-1:0] count_b,
    output coarse_sum_t [         2:0] term
);

  function automatic coarse_sum_t scale(input window_sum_t value,
                                        input logic [FWEIGHT_W-1:0] weight);
    coarse_sum_t result;
    // a signed sum times an unsigned weight fits the sum of both widths, which is FCOARSE_W
    result.i = value.i * signed'({1'b0, weight});
    result.q = value.q * signed'({1'b0, weight});
    return result;
  endfunction

  // copy at the close beat, held until the next one
  window_sum_t [2:0] sum_q;
  logic [FCOUNT_W-1:0] count_a_q;
  logic [FCOUNT_W-1:0] count_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_a_q <= '0;
      count_b_q <= '0;
    end else if (copy) begin
      count_a_q <= count_a;
      count_b_q <= count_b;
    end
  end

  always_ff @(posedge clk) begin
    if (copy) begin
      sum_q <= sum;
    end
  end

  // weights of the equal, a and b classes and the weighted terms
  logic [2:0][FWEIGHT_W-1:0] weight_q;
  coarse_sum_t [2:0] term_q;

  always_ff @(posedge clk) begin
    weight_q[0] <= FWEIGHT_W'(count_a_q) + FWEIGHT_W'(count_b_q) + 1'b1;
    weight_q[1] <= FWEIGHT_W'(count_b_q) << 1;
    weight_q[2] <= FWEIGHT_W'(count_a_q) << 1;
    for (int unsigned index = 0; index < 3; index++) begin
      term_q[index] <= scale(sum_q[index], weight_q[index]);
    end
  end

  assign term = term_q;

endmodule
