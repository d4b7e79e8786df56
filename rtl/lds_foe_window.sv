module lds_foe_window
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  foe_beat_t   share,
    output foe_window_t window
);

  localparam int unsigned COMBINE_STAGES = 5;

  typedef struct packed {
    logic signed [FSUM_W-1:0] q;
    logic signed [FSUM_W-1:0] i;
  } window_sum_t;

  typedef struct packed {
    logic signed [FCOARSE_W-1:0] q;
    logic signed [FCOARSE_W-1:0] i;
  } coarse_sum_t;

  function automatic window_sum_t widen(input fhead_t value);
    window_sum_t result;
    result.i = FSUM_W'(value.i);
    result.q = FSUM_W'(value.q);
    return result;
  endfunction

  function automatic window_sum_t add(input window_sum_t total, input fhead_t value);
    window_sum_t result;
    result.i = total.i + FSUM_W'(value.i);
    result.q = total.q + FSUM_W'(value.q);
    return result;
  endfunction

  function automatic coarse_sum_t scale(input window_sum_t value,
                                        input logic [FWEIGHT_W-1:0] weight);
    coarse_sum_t result;
    // a signed sum times an unsigned weight fits the sum of both widths, which is FCOARSE_W
    result.i = value.i * signed'({1'b0, weight});
    result.q = value.q * signed'({1'b0, weight});
    return result;
  endfunction

  function automatic coarse_sum_t plus(input coarse_sum_t left, input coarse_sum_t right);
    coarse_sum_t result;
    result.i = left.i + right.i;
    result.q = left.q + right.q;
    return result;
  endfunction

  // window sums
  window_sum_t [POLS-1:0] sum_eq_q;
  window_sum_t [POLS-1:0] sum_a_q;
  window_sum_t [POLS-1:0] sum_b_q;
  logic signed [FFAR_W-1:0] far_i_q;
  logic signed [FFAR_W-1:0] far_q_q;
  logic [POLS-1:0][FCOUNT_W-1:0] count_a_q;
  logic [POLS-1:0][FCOUNT_W-1:0] count_b_q;
  logic [FHEADS_W-1:0] heads_q;
  logic [FHEADS_W-1:0] far_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_a_q <= '0;
      count_b_q <= '0;
      heads_q <= '0;
      far_count_q <= '0;
    end else begin
      if (share.restart) begin
        heads_q <= FHEADS_W'(share.head);
        far_count_q <= FHEADS_W'(share.far_valid);
      end else begin
        heads_q <= heads_q + FHEADS_W'(share.head);
        far_count_q <= far_count_q + FHEADS_W'(share.far_valid);
      end
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        if (share.restart) begin
          count_a_q[pol] <= share.head ? FCOUNT_W'(share.count_a[pol]) : '0;
          count_b_q[pol] <= share.head ? FCOUNT_W'(share.count_b[pol]) : '0;
        end else if (share.head) begin
          count_a_q[pol] <= count_a_q[pol] + FCOUNT_W'(share.count_a[pol]);
          count_b_q[pol] <= count_b_q[pol] + FCOUNT_W'(share.count_b[pol]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      if (share.restart) begin
        sum_eq_q[pol] <= share.head ? widen(share.sum_eq[pol]) : '0;
        sum_a_q[pol]  <= share.head ? widen(share.sum_a[pol]) : '0;
        sum_b_q[pol]  <= share.head ? widen(share.sum_b[pol]) : '0;
      end else if (share.head) begin
        sum_eq_q[pol] <= add(sum_eq_q[pol], share.sum_eq[pol]);
        sum_a_q[pol]  <= add(sum_a_q[pol], share.sum_a[pol]);
        sum_b_q[pol]  <= add(sum_b_q[pol], share.sum_b[pol]);
      end
    end
    if (share.restart) begin
      far_i_q <= share.far_valid ? FFAR_W'(share.far_sum.i) : '0;
      far_q_q <= share.far_valid ? FFAR_W'(share.far_sum.q) : '0;
    end else if (share.far_valid) begin
      far_i_q <= far_i_q + FFAR_W'(share.far_sum.i);
      far_q_q <= far_q_q + FFAR_W'(share.far_sum.q);
    end
  end

  // copy at the close beat, held until the next one
  logic copy;
  logic [COMBINE_STAGES:0] combine_q;
  window_sum_t [POLS-1:0] copy_eq_q;
  window_sum_t [POLS-1:0] copy_a_q;
  window_sum_t [POLS-1:0] copy_b_q;
  logic [POLS-1:0][FCOUNT_W-1:0] copy_count_a_q;
  logic [POLS-1:0][FCOUNT_W-1:0] copy_count_b_q;
  logic [FHEADS_W-1:0] copy_heads_q;
  logic [FHEADS_W-1:0] copy_far_count_q;
  logic signed [FFAR_W-1:0] copy_far_i_q;
  logic signed [FFAR_W-1:0] copy_far_q_q;

  assign copy = share.close && !share.restart && (heads_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      combine_q <= '0;
      copy_count_a_q <= '0;
      copy_count_b_q <= '0;
      copy_heads_q <= '0;
      copy_far_count_q <= '0;
    end else begin
      combine_q <= {combine_q[COMBINE_STAGES-1:0], copy};
      if (copy) begin
        copy_count_a_q <= count_a_q;
        copy_count_b_q <= count_b_q;
        copy_heads_q <= heads_q;
        copy_far_count_q <= far_count_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy) begin
      copy_eq_q <= sum_eq_q;
      copy_a_q <= sum_a_q;
      copy_b_q <= sum_b_q;
      copy_far_i_q <= far_i_q;
      copy_far_q_q <= far_q_q;
    end
  end

  // weights
  logic [POLS-1:0][FWEIGHT_W-1:0] weight_eq_q;
  logic [POLS-1:0][FWEIGHT_W-1:0] weight_a_q;
  logic [POLS-1:0][FWEIGHT_W-1:0] weight_b_q;

  always_ff @(posedge clk) begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      weight_eq_q[pol] <= FWEIGHT_W'(copy_count_a_q[pol]) + FWEIGHT_W'(copy_count_b_q[pol]) + 1'b1;
      weight_a_q[pol]  <= FWEIGHT_W'(copy_count_b_q[pol]) << 1;
      weight_b_q[pol]  <= FWEIGHT_W'(copy_count_a_q[pol]) << 1;
    end
  end

  // weighted terms and their sum
  coarse_sum_t [POLS-1:0][2:0] term_q;
  coarse_sum_t [2:0] pair_q;
  coarse_sum_t [1:0] half_q;
  coarse_sum_t coarse_q;

  always_ff @(posedge clk) begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      term_q[pol][0] <= scale(copy_eq_q[pol], weight_eq_q[pol]);
      term_q[pol][1] <= scale(copy_a_q[pol], weight_a_q[pol]);
      term_q[pol][2] <= scale(copy_b_q[pol], weight_b_q[pol]);
    end
    pair_q[0] <= plus(term_q[0][0], term_q[0][1]);
    pair_q[1] <= plus(term_q[0][2], term_q[1][0]);
    pair_q[2] <= plus(term_q[1][1], term_q[1][2]);
    half_q[0] <= plus(pair_q[0], pair_q[1]);
    half_q[1] <= pair_q[2];
    coarse_q  <= plus(half_q[0], half_q[1]);
  end

  always_comb begin
    window.valid = combine_q[COMBINE_STAGES];
    window.coarse_i = coarse_q.i;
    window.coarse_q = coarse_q.q;
    window.far_i = copy_far_i_q;
    window.far_q = copy_far_q_q;
    window.heads = copy_heads_q;
    window.far_count = copy_far_count_q;
  end

endmodule
