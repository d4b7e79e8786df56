module lds_foe_window
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  foe_beat_t   share,
    input  logic        cancel,
    output foe_window_t window
);

  localparam int unsigned COMBINE_STAGES = 5;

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
  window_sum_t [POLS-1:0] span_eq_q;
  window_sum_t [POLS-1:0] span_a_q;
  window_sum_t [POLS-1:0] span_b_q;
  logic [POLS-1:0][FCOUNT_W-1:0] span_count_a_q;
  logic [POLS-1:0][FCOUNT_W-1:0] span_count_b_q;
  logic [FHEADS_W-1:0] heads_q;
  logic [FHEADS_W-1:0] far_count_q;
  logic [POLS-1:0] head_eq;
  logic [POLS-1:0] head_a;
  logic [POLS-1:0] head_b;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      head_eq[pol] = share.head && (share.span_class[pol] == CLASS_EQ);
      head_a[pol]  = share.head && (share.span_class[pol] == CLASS_A);
      head_b[pol]  = share.head && (share.span_class[pol] == CLASS_B);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_a_q <= '0;
      count_b_q <= '0;
      span_count_a_q <= '0;
      span_count_b_q <= '0;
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
        if (share.restart) begin
          span_count_a_q[pol] <= FCOUNT_W'(head_a[pol]);
          span_count_b_q[pol] <= FCOUNT_W'(head_b[pol]);
        end else begin
          span_count_a_q[pol] <= span_count_a_q[pol] + FCOUNT_W'(head_a[pol]);
          span_count_b_q[pol] <= span_count_b_q[pol] + FCOUNT_W'(head_b[pol]);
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
      if (share.restart) begin
        span_eq_q[pol] <= head_eq[pol] ? widen(share.span[pol]) : '0;
        span_a_q[pol]  <= head_a[pol] ? widen(share.span[pol]) : '0;
        span_b_q[pol]  <= head_b[pol] ? widen(share.span[pol]) : '0;
      end else begin
        if (head_eq[pol]) begin
          span_eq_q[pol] <= add(span_eq_q[pol], share.span[pol]);
        end
        if (head_a[pol]) begin
          span_a_q[pol] <= add(span_a_q[pol], share.span[pol]);
        end
        if (head_b[pol]) begin
          span_b_q[pol] <= add(span_b_q[pol], share.span[pol]);
        end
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
  logic [FHEADS_W-1:0] copy_heads_q;
  logic [FHEADS_W-1:0] copy_far_count_q;
  logic signed [FFAR_W-1:0] copy_far_i_q;
  logic signed [FFAR_W-1:0] copy_far_q_q;

  assign copy = share.close && !share.restart && !cancel && (heads_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      combine_q <= '0;
      copy_heads_q <= '0;
      copy_far_count_q <= '0;
    end else begin
      combine_q <= cancel ? '0 : {combine_q[COMBINE_STAGES-1:0], copy};
      if (copy) begin
        copy_heads_q <= heads_q;
        copy_far_count_q <= far_count_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy) begin
      copy_far_i_q <= far_i_q;
      copy_far_q_q <= far_q_q;
    end
  end

  // weighted terms, the coarse sum first and the span sum second
  localparam int unsigned KINDS = 2;

  window_sum_t [KINDS-1:0][POLS-1:0][2:0] class_sum;
  logic [KINDS-1:0][POLS-1:0][FCOUNT_W-1:0] class_count_a;
  logic [KINDS-1:0][POLS-1:0][FCOUNT_W-1:0] class_count_b;
  coarse_sum_t [KINDS-1:0][POLS-1:0][2:0] class_term;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      class_sum[0][pol][0]  = sum_eq_q[pol];
      class_sum[0][pol][1]  = sum_a_q[pol];
      class_sum[0][pol][2]  = sum_b_q[pol];
      class_sum[1][pol][0]  = span_eq_q[pol];
      class_sum[1][pol][1]  = span_a_q[pol];
      class_sum[1][pol][2]  = span_b_q[pol];
      class_count_a[0][pol] = count_a_q[pol];
      class_count_b[0][pol] = count_b_q[pol];
      class_count_a[1][pol] = span_count_a_q[pol];
      class_count_b[1][pol] = span_count_b_q[pol];
    end
  end

  // The copies, weights and terms of each sum kind and polarization sit in a block of their
  // own, so that the layout of lds_foe places the multipliers as routed blocks.
  for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      lds_foe_weight u_weight (
          .clk    (clk),
          .rst_n  (rst_n),
          .copy   (copy),
          .sum    (class_sum[kind][pol]),
          .count_a(class_count_a[kind][pol]),
          .count_b(class_count_b[kind][pol]),
          .term   (class_term[kind][pol])
      );
    end
  end

  // sum of the terms
  coarse_sum_t [KINDS-1:0][2:0] pair_q;
  coarse_sum_t [KINDS-1:0][1:0] half_q;
  coarse_sum_t [KINDS-1:0] total_q;

  always_ff @(posedge clk) begin
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      pair_q[kind][0] <= plus(class_term[kind][0][0], class_term[kind][0][1]);
      pair_q[kind][1] <= plus(class_term[kind][0][2], class_term[kind][1][0]);
      pair_q[kind][2] <= plus(class_term[kind][1][1], class_term[kind][1][2]);
      half_q[kind][0] <= plus(pair_q[kind][0], pair_q[kind][1]);
      half_q[kind][1] <= pair_q[kind][2];
      total_q[kind]   <= plus(half_q[kind][0], half_q[kind][1]);
    end
  end

  always_comb begin
    window.valid = combine_q[COMBINE_STAGES];
    window.coarse_i = total_q[0].i;
    window.coarse_q = total_q[0].q;
    window.span_i = total_q[1].i;
    window.span_q = total_q[1].q;
    window.far_i = copy_far_i_q;
    window.far_q = copy_far_q_q;
    window.heads = copy_heads_q;
    window.far_count = copy_far_count_q;
  end

endmodule
