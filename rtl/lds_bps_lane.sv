module lds_bps_lane
  import lds_pkg::*;
  import lds_bps_pkg::*;
(
    input  logic                  clk,
    input  lane_cmd_t             ctl_lane_cmd,
    input  pq_t                   pll_lane_pq,
    output pq_t                   lane_slip_pq,
    output logic      [END_W-1:0] lane_slip_angle,
    output logic      [FIT_W-1:0] lane_slip_fit
);

  /*verilator no_inline_module*/

  typedef logic signed [TEST_W-1:0] test_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic [ERR_W-1:0] err_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    test_t q;
    test_t i;
  } test_cplx_t;

  typedef struct packed {
    test_cplx_t q;
    test_cplx_t p;
  } test_pq_t;

  localparam int unsigned PROD_W = PQ_W + COEF_W + 1;
  localparam int unsigned MAC_W = PROD_W + 1;
  localparam int unsigned TEST_PROD_W = TEST_W + TEST_COEF_W;
  localparam int unsigned TEST_MAC_W = TEST_PROD_W + 1;
  localparam int unsigned QPSK_DROP = grid_shift(FMT_QPSK) - TEST_FRAC;
  localparam int unsigned QAM16_DROP = grid_shift(FMT_QAM16) - TEST_FRAC;
  localparam int unsigned ERR_SHIFT = TEST_FRAC - ERR_FRAC;
  localparam int unsigned SQ_W = 2 * ERR_W + 1;
  localparam int unsigned DIST_SHIFT = 2 * ERR_FRAC - DIST_FRAC;
  localparam logic signed [MAC_W-1:0] MAC_HI = MAC_W'(2 ** (PQ_W - 1) - 1);
  localparam logic signed [MAC_W-1:0] MAC_LO = -MAC_W'(2 ** (PQ_W - 1));
  localparam logic signed [PQ_W-1:0] PQ_HI = PQ_W'(2 ** (PQ_W - 1) - 1);
  localparam logic signed [PQ_W-1:0] PQ_LO = -PQ_W'(2 ** (PQ_W - 1));
  localparam logic signed [PQ_W:0] TEST_HI = (PQ_W + 1)'(2 ** (TEST_W - 1) - 1);
  localparam logic signed [PQ_W:0] TEST_LO = -(PQ_W + 1)'(2 ** (TEST_W - 1));
  localparam logic signed [TEST_MAC_W-1:0] TEST_ROUND = TEST_MAC_W'(1 << (TEST_COEF_FRAC - 1));
  localparam logic [SQ_W-1:0] DIST_ROUND = (DIST_SHIFT > 0) ? SQ_W'(1 << (DIST_SHIFT - 1)) : '0;

  // one component on the test grid, rounded and saturated
  function automatic test_t test_value(input logic signed [PQ_W-1:0] value, input fmt_e fmt);
    logic signed [PQ_W:0] rounded;
    case (fmt)
      FMT_QPSK:  rounded = ((PQ_W + 1)'(value) + (PQ_W + 1)'(1 << QPSK_DROP >> 1)) >>> QPSK_DROP;
      FMT_QAM16: rounded = ((PQ_W + 1)'(value) + (PQ_W + 1)'(1 << QAM16_DROP >> 1)) >>> QAM16_DROP;
      default:   rounded = (PQ_W + 1)'(value);
    endcase
    if (rounded > TEST_HI) begin
      return TEST_HI[TEST_W-1:0];
    end else if (rounded < TEST_LO) begin
      return TEST_LO[TEST_W-1:0];
    end
    return rounded[TEST_W-1:0];
  endfunction

  function automatic test_pq_t test_input(input pq_t value, input fmt_e fmt);
    test_pq_t result;
    result.p.i = test_value(value.p.i, fmt);
    result.p.q = test_value(value.p.q, fmt);
    result.q.i = test_value(value.q.i, fmt);
    result.q.q = test_value(value.q.q, fmt);
    return result;
  endfunction

  function automatic z_t round_z(input logic signed [TEST_MAC_W-1:0] acc);
    return Z_W'((acc + TEST_ROUND) >>> TEST_COEF_FRAC);
  endfunction

  // slicer error on the test grid, rounded to ERR_FRAC fraction bits and clipped
  function automatic err_t err_mag(input z_t z, input fmt_e fmt);
    logic signed [Z_W:0] level;
    logic signed [Z_W:0] limit;
    logic signed [Z_W+1:0] diff;
    logic [Z_W+1:0] size;
    logic [Z_W+1:0] rounded;
    limit = (Z_W + 1)'(outer_level(fmt) << TEST_FRAC);
    level = (Z_W + 1)'(signed'({z[Z_W-1:TEST_FRAC+1], 1'b1, TEST_FRAC'(0)}));
    if (level > limit) begin
      level = limit;
    end else if (level < -limit) begin
      level = -limit;
    end
    diff = (Z_W + 2)'(z) - (Z_W + 2)'(level);
    size = diff[Z_W+1] ? (Z_W + 2)'(-diff) : (Z_W + 2)'(diff);
    rounded = (ERR_SHIFT > 0) ? (size + (Z_W + 2)'(1 << ERR_SHIFT >> 1)) >> ERR_SHIFT : size;
    return (rounded > (Z_W + 2)'((1 << ERR_W) - 1)) ? '1 : err_t'(rounded);
  endfunction

  function automatic logic signed [PQ_W-1:0] sat_pq(input logic signed [MAC_W-1:0] acc);
    logic signed [MAC_W-1:0] shifted;
    shifted = (acc + MAC_W'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC;
    if (shifted > MAC_HI) begin
      return PQ_HI;
    end else if (shifted < MAC_LO) begin
      return PQ_LO;
    end
    return shifted[PQ_W-1:0];
  endfunction

  function automatic cplx_t negate(input cplx_t value);
    cplx_t result;
    result.i = (value.i == PQ_LO) ? PQ_HI : -value.i;
    result.q = (value.q == PQ_LO) ? PQ_HI : -value.q;
    return result;
  endfunction

  // input register
  pq_t pq_s1;
  test_pq_t test_s1;
  logic [1:0] shift_s1;
  fmt_e fmt_s1;
  fmt_e fmt_s2;
  logic narrow_s1;
  logic narrow_s2;
  logic narrow_s3;

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.load_en) begin
      pq_s1 <= pll_lane_pq;
      test_s1 <= test_input(pll_lane_pq, ctl_lane_cmd.load_fmt);
      shift_s1 <= ctl_lane_cmd.load_shift;
      fmt_s1 <= ctl_lane_cmd.load_fmt;
      narrow_s1 <= ctl_lane_cmd.load_narrow;
    end
    if (ctl_lane_cmd.test_en) begin
      fmt_s2 <= fmt_s1;
      narrow_s2 <= narrow_s1;
    end
  end

  // test rotations
  test_t [3:0] operand;
  z_t [PHASES-1:0] test_i_s2;
  z_t [PHASES-1:0] test_q_s2;

  assign operand = {test_s1.q.q, test_s1.q.i, test_s1.p.q, test_s1.p.i};

  // Every slot forms the constant products of each of its phase sets and the mode picks one. Phases
  // +phi and -phi of a slot share cos(phi) p' and sin(phi) q'. The 16-phase narrow set is the first
  // half of the 32-phase wide set, so it needs no products of its own.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic signed [SHIFTS-1:0][TEST_PROD_W-1:0] cos_i;
    logic signed [SHIFTS-1:0][TEST_PROD_W-1:0] cos_q;
    logic signed [SHIFTS-1:0][TEST_PROD_W-1:0] sin_i;
    logic signed [SHIFTS-1:0][TEST_PROD_W-1:0] sin_q;

    for (genvar shift = 0; shift < SHIFTS; shift++) begin : g_shift
      logic signed [3:0][TEST_PROD_W-1:0] product;

      // shift-add over the nonzero digits of the constant
      for (genvar index = 0; index < 4; index++) begin : g_product
        localparam csd_terms_t TERMS = (index < 2) ? SLOT_CSD[shift][slot].cos_terms :
            SLOT_CSD[shift][slot].sin_terms;
        logic signed [TERMS_MAX:0][TEST_PROD_W-1:0] partial;

        assign partial[0] = '0;

        for (genvar term = 0; term < TERMS_MAX; term++) begin : g_term
          if (term >= TERMS.count) begin : g_none
            assign partial[term+1] = partial[term];
          end else if (TERMS.minus[term]) begin : g_minus
            assign partial[term+1] = partial[term] - (TEST_PROD_W'(operand[index]) <<< TERMS.position[term]);
          end else begin : g_plus
            assign partial[term+1] = partial[term] + (TEST_PROD_W'(operand[index]) <<< TERMS.position[term]);
          end
        end

        assign product[index] = partial[TERMS_MAX];
      end

      assign cos_i[shift] = product[0];
      assign cos_q[shift] = product[1];
      assign sin_i[shift] = product[2];
      assign sin_q[shift] = product[3];
    end

    always_ff @(posedge clk) begin
      if (ctl_lane_cmd.test_en) begin
        test_i_s2[SLOTS+slot] <= round_z(
            TEST_MAC_W'(signed'(cos_i[shift_s1])) + TEST_MAC_W'(signed'(sin_i[shift_s1]))
        );
        test_q_s2[SLOTS+slot] <= round_z(
            TEST_MAC_W'(signed'(cos_q[shift_s1])) + TEST_MAC_W'(signed'(sin_q[shift_s1]))
        );
        test_i_s2[SLOTS-1-slot] <= round_z(
            TEST_MAC_W'(signed'(cos_i[shift_s1])) - TEST_MAC_W'(signed'(sin_i[shift_s1]))
        );
        test_q_s2[SLOTS-1-slot] <= round_z(
            TEST_MAC_W'(signed'(cos_q[shift_s1])) - TEST_MAC_W'(signed'(sin_q[shift_s1]))
        );
      end
    end
  end

  // slicer error
  err_t [PHASES-1:0] err_i_s3;
  err_t [PHASES-1:0] err_q_s3;

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.err_en) begin
      narrow_s3 <= narrow_s2;
      for (int b = 0; b < PHASES; b++) begin
        err_i_s3[b] <= err_mag(test_i_s2[b], fmt_s2);
        err_q_s3[b] <= err_mag(test_q_s2[b], fmt_s2);
      end
    end
  end

  // quantized distance
  dist_t [PHASES-1:0] dist_s4;
  logic  [  SQ_W-1:0] dist_limit;

  // The narrow range clips the distance at half the wide limit. The wide limit lowers the 64-QAM
  // BER over +/-pi/4 by about 30% but raises it by about a quarter over +/-pi/8.
  assign dist_limit = narrow_s3 ? SQ_W'(NARROW_DIST_MAX) : SQ_W'(DIST_MAX);

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.dist_en) begin
      for (int b = 0; b < PHASES; b++) begin
        logic [SQ_W-1:0] square;
        logic [SQ_W-1:0] rounded;
        square  = SQ_W'(err_i_s3[b]) * SQ_W'(err_i_s3[b]) + SQ_W'(err_q_s3[b]) * SQ_W'(err_q_s3[b]);
        rounded = (square + DIST_ROUND) >> DIST_SHIFT;
        dist_s4[b] <= (rounded > dist_limit) ? dist_t'(dist_limit) : dist_t'(rounded);
      end
    end
  end

  // window ram, one row of distances per symbol
  dist_t [PHASES-1:0] drop_rdata;
  dist_t [PHASES-1:0] drop_s4;

  lds_ram_1r1w #(
      .DEPTH(M_MAX),
      .WIDTH(PHASES * DIST_W)
  ) u_window (
      .clk  (clk),
      .we   (ctl_lane_cmd.win_we),
      .waddr(ctl_lane_cmd.win_waddr),
      .wdata(dist_s4),
      .re   (ctl_lane_cmd.win_re),
      .raddr(ctl_lane_cmd.win_raddr),
      .rdata(drop_rdata)
  );

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.drop_en) begin
      drop_s4 <= drop_rdata;
    end
  end

  // running sums, two banks
  sum_t [1:0][PHASES-1:0] sum_s5;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_ff @(posedge clk) begin
      if (ctl_lane_cmd.bank_en[bank]) begin
        for (int b = 0; b < PHASES; b++) begin
          sum_t base;
          sum_t add;
          sum_t drop;
          base = ctl_lane_cmd.bank_clear[bank] ? '0 : sum_s5[bank][b];
          add  = ctl_lane_cmd.bank_add[bank] ? SUM_W'(dist_s4[b]) : '0;
          drop = ctl_lane_cmd.bank_drop[bank] ? SUM_W'(drop_s4[b]) : '0;
          sum_s5[bank][b] <= base + add - drop;
        end
      end
    end
  end

  // argmin, lowest index on ties
  sum_t [PHASES-1:0] pick_sum;
  sum_t [7:0] best_s6;
  logic [7:0][1:0] best_pos_s6;
  sum_t [1:0] best_s7;
  logic [1:0][3:0] best_pos_s7;
  logic [POS_W-1:0] pos_s8;
  logic [FIT_W-1:0] fit_s8;

  always_comb begin
    for (int b = 0; b < PHASES; b++) begin
      pick_sum[b] = sum_s5[ctl_lane_cmd.pick_bank][b];
      if (ctl_lane_cmd.pick_b16 && (b < PHASES / 4 || b >= 3 * PHASES / 4)) begin
        pick_sum[b] = '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.pick_en) begin
      for (int group = 0; group < 8; group++) begin
        sum_t pair_sum[2];
        logic pair_pos[2];
        for (int pair = 0; pair < 2; pair++) begin
          sum_t left;
          sum_t right;
          left = pick_sum[4*group+2*pair];
          right = pick_sum[4*group+2*pair+1];
          pair_pos[pair] = (right < left);
          pair_sum[pair] = pair_pos[pair] ? right : left;
        end
        if (pair_sum[1] < pair_sum[0]) begin
          best_s6[group] <= pair_sum[1];
          best_pos_s6[group] <= {1'b1, pair_pos[1]};
        end else begin
          best_s6[group] <= pair_sum[0];
          best_pos_s6[group] <= {1'b0, pair_pos[0]};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.merge_en) begin
      for (int half = 0; half < 2; half++) begin
        sum_t pair_sum[2];
        logic [2:0] pair_pos[2];
        for (int pair = 0; pair < 2; pair++) begin
          sum_t left;
          sum_t right;
          left  = best_s6[4*half+2*pair];
          right = best_s6[4*half+2*pair+1];
          if (right < left) begin
            pair_sum[pair] = right;
            pair_pos[pair] = {1'b1, best_pos_s6[4*half+2*pair+1]};
          end else begin
            pair_sum[pair] = left;
            pair_pos[pair] = {1'b0, best_pos_s6[4*half+2*pair]};
          end
        end
        if (pair_sum[1] < pair_sum[0]) begin
          best_s7[half] <= pair_sum[1];
          best_pos_s7[half] <= {1'b1, pair_pos[1]};
        end else begin
          best_s7[half] <= pair_sum[0];
          best_pos_s7[half] <= {1'b0, pair_pos[0]};
        end
      end
    end
  end

  // the least window sum goes along as the misfit of the winning phase
  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.win_en) begin
      logic [SUM_W-FIT_SHIFT-1:0] least;
      least  = (SUM_W - FIT_SHIFT)'(((best_s7[1] < best_s7[0]) ? best_s7[1] : best_s7[0]) >> FIT_SHIFT);
      pos_s8 <= (best_s7[1] < best_s7[0]) ? {1'b1, best_pos_s7[1]} : {1'b0, best_pos_s7[0]};
      fit_s8 <= (|least[SUM_W-FIT_SHIFT-1:FIT_W]) ? '1 : least[FIT_W-1:0];
    end
  end

  // variable delay up to the fixed output time
  logic [DELAY_MAX-1:0][POS_W-1:0] delay_line;
  logic [DELAY_MAX-1:0][FIT_W-1:0] fit_line;
  logic [POS_W-1:0] pos_delayed;
  logic [FIT_W-1:0] fit_delayed;

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.delay_en) begin
      delay_line <= {delay_line[DELAY_MAX-2:0], pos_s8};
      fit_line   <= {fit_line[DELAY_MAX-2:0], fit_s8};
    end
  end

  assign pos_delayed = (ctl_lane_cmd.delay_tap == '0) ? pos_s8 : delay_line[ctl_lane_cmd.delay_tap-1];
  assign fit_delayed = (ctl_lane_cmd.delay_tap == '0) ? fit_s8 : fit_line[ctl_lane_cmd.delay_tap-1];

  // unwrap in quarter turns
  logic [POS_W-1:0] pos_u;
  logic [FIT_W-1:0] fit_u;
  logic [1:0] turn_u;

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.unwrap_en) begin
      logic signed [POS_W:0] delta;
      logic signed [POS_W:0] limit;
      delta = signed'({1'b0, pos_delayed}) - signed'({1'b0, pos_u});
      limit = ctl_lane_cmd.unwrap_b16 ? (POS_W + 1)'(PHASES / 4) : (POS_W + 1)'(PHASES / 2);
      pos_u <= pos_delayed;
      fit_u <= fit_delayed;
      if (ctl_lane_cmd.unwrap_first || ctl_lane_cmd.unwrap_narrow) begin
        turn_u <= '0;
      end else if (delta > limit) begin
        turn_u <= turn_u - 2'd1;
      end else if (delta < -limit) begin
        turn_u <= turn_u + 2'd1;
      end
    end
  end

  // delayed p' and q'
  pq_t hold_rdata;
  pq_t pq_c;

  // The delay sits in a macro although it is below the flop limit, because 2 x LANES copies of
  // 1,536 flops and their read multiplexers cost more area than the macros.
  lds_ram_1r1w #(
      .DEPTH      (HOLD_DEPTH),
      .WIDTH      ($bits(pq_t)),
      .SMALL_MACRO(1'b1)
  ) u_hold (
      .clk  (clk),
      .we   (ctl_lane_cmd.hold_we),
      .waddr(ctl_lane_cmd.hold_waddr),
      .wdata(pq_s1),
      .re   (ctl_lane_cmd.hold_re),
      .raddr(ctl_lane_cmd.hold_raddr),
      .rdata(hold_rdata)
  );

  // coefficients of the winning phase
  logic [COEF_W-1:0] cos_c;
  logic signed [COEF_W:0] sin_c;
  logic [1:0] turn_c;
  logic [END_W-1:0] angle_c;
  logic [FIT_W-1:0] fit_c;

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.coef_en) begin
      logic [POS_W:0] odd;
      logic [INDEX_W:0] index;
      coef_t c;
      odd = pos_u[POS_W-1] ? {1'b0, pos_u[POS_W-2:0], 1'b1} : {1'b0, ~pos_u[POS_W-2:0], 1'b1};
      index = (INDEX_W + 1)'(odd) << ctl_lane_cmd.coef_shift;
      c = index[INDEX_W] ? coef_t'('0) : COEF_TABLE[index[INDEX_W-1:0]];
      cos_c <= c.cos_value;
      sin_c <= pos_u[POS_W-1] ? signed'({1'b0, c.sin_value}) : -signed'({1'b0, c.sin_value});
      turn_c <= turn_u;
      fit_c <= fit_u;
      angle_c <= (pos_u[POS_W-1] ? END_W'(index) : END_W'(0) - END_W'(index)) + {turn_u, 7'b0};
      pq_c <= hold_rdata;
    end
  end

  // output rotation
  pq_t uv_r;
  logic [1:0] turn_r;
  logic [END_W-1:0] angle_r;
  logic [FIT_W-1:0] fit_r;

  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.rotate_en) begin
      logic signed [PROD_W-1:0] cos_p_i;
      logic signed [PROD_W-1:0] cos_p_q;
      logic signed [PROD_W-1:0] cos_q_i;
      logic signed [PROD_W-1:0] cos_q_q;
      logic signed [PROD_W-1:0] sin_p_i;
      logic signed [PROD_W-1:0] sin_p_q;
      logic signed [PROD_W-1:0] sin_q_i;
      logic signed [PROD_W-1:0] sin_q_q;
      cos_p_i = PROD_W'(pq_c.p.i) * PROD_W'(signed'({1'b0, cos_c}));
      cos_p_q = PROD_W'(pq_c.p.q) * PROD_W'(signed'({1'b0, cos_c}));
      cos_q_i = PROD_W'(pq_c.q.i) * PROD_W'(signed'({1'b0, cos_c}));
      cos_q_q = PROD_W'(pq_c.q.q) * PROD_W'(signed'({1'b0, cos_c}));
      sin_p_i = PROD_W'(pq_c.p.i) * PROD_W'(sin_c);
      sin_p_q = PROD_W'(pq_c.p.q) * PROD_W'(sin_c);
      sin_q_i = PROD_W'(pq_c.q.i) * PROD_W'(sin_c);
      sin_q_q = PROD_W'(pq_c.q.q) * PROD_W'(sin_c);
      uv_r.p.i <= sat_pq(MAC_W'(cos_p_i) + MAC_W'(sin_q_i));
      uv_r.p.q <= sat_pq(MAC_W'(cos_p_q) + MAC_W'(sin_q_q));
      uv_r.q.i <= sat_pq(MAC_W'(cos_q_i) - MAC_W'(sin_p_i));
      uv_r.q.q <= sat_pq(MAC_W'(cos_q_q) - MAC_W'(sin_p_q));
      turn_r   <= turn_c;
      angle_r  <= angle_c;
      fit_r    <= fit_c;
    end
  end

  // quarter turn
  always_ff @(posedge clk) begin
    if (ctl_lane_cmd.turn_en) begin
      lane_slip_angle <= angle_r;
      lane_slip_fit   <= fit_r;
      case (turn_r)
        2'd1: begin
          lane_slip_pq.p <= uv_r.q;
          lane_slip_pq.q <= negate(uv_r.p);
        end
        2'd2: begin
          lane_slip_pq.p <= negate(uv_r.p);
          lane_slip_pq.q <= negate(uv_r.q);
        end
        2'd3: begin
          lane_slip_pq.p <= negate(uv_r.q);
          lane_slip_pq.q <= uv_r.p;
        end
        default: begin
          lane_slip_pq <= uv_r;
        end
      endcase
    end
  end

endmodule
