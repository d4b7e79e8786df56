package lds_fsync_pkg;

  import lds_pkg::*;

  // coarse symbols and their products
  localparam int unsigned COARSE_W = 5;
  localparam int unsigned COARSE_SHIFT = 4;
  localparam int unsigned PROD_W = 2 * COARSE_W + 1;
  localparam int unsigned ENERGY_W = 2 * COARSE_W;
  localparam int unsigned PAIR_ENERGY_W = ENERGY_W + 2;

  // hunt sums
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned ESUM_W = 16;
  localparam int unsigned MAG_W = SUM_W + 1;
  localparam int unsigned METRIC_W = 26;

  // A head below this energy fails the hunt, so a candidate that lies partly in all-zero input
  // cannot pass on the few products it has. It is 1/64 of a head at the QPSK pilot level.
  localparam int unsigned HEAD_FLOOR = 6;
  // A head with less than 1/10 of the energy of the four heads also fails, so a candidate that
  // lies partly in low-level noise cannot pass on the products of its one head of signal.
  localparam int unsigned HEAD_BALANCE = 10;
  localparam int unsigned HEAD_ENERGY_W = PAIR_ENERGY_W + 1;
  localparam int unsigned HEAD_TOTAL_W = HEAD_ENERGY_W + 2;

  // framing sizes
  localparam int unsigned B_MAX = S_MAX / LANES;
  localparam int unsigned P_MAX = 128;
  localparam int unsigned BODY_MAX = S_MAX / P_MIN - 1;
  localparam int unsigned STREAM_BITS = 4 * (HEAD_PILOTS - 1 + S_MAX / P_MIN);
  localparam int unsigned HEAD_BITS = 4 * HEAD_PILOTS;
  localparam int unsigned FIRST_BEAT = 12;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned BODY_SLOTS = (LANES > P_MIN) ? LANES / P_MIN : 1;

  // stages of the hunt candidate chain that add an in-body pilot of sub-block 0 for some lane and
  // pilot period. pilot j of period p of lane k is added at stage (k + j p) / LANES.
  function automatic logic body_stage(input int unsigned stage);
    for (int unsigned option = 0; option < 3; option++) begin
      for (int unsigned j = 1; j < S_MAX / (P_MIN << option); j++) begin
        if (j * (P_MIN << option) + LANES > stage * LANES &&
            j * (P_MIN << option) < (stage + 1) * LANES) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // place of a stage among the body stages before it
  function automatic int unsigned body_rank(input int unsigned stage);
    int unsigned rank;
    rank = 0;
    for (int unsigned earlier = 0; earlier < stage; earlier++) begin
      if (body_stage(earlier)) begin
        rank++;
      end
    end
    return rank;
  endfunction

  localparam int unsigned BODY_STAGES = body_rank(B_MAX + 1);

  // foe window sums
  localparam int unsigned FPROD_W = 2 * IQ_W + 1;
  localparam int unsigned FHEAD_W = FPROD_W + 2;
  localparam int unsigned FOE_PILOTS = HEAD_PILOTS + 1;
  localparam int unsigned FOE_BITS = 4 * FOE_PILOTS;
  // an acquisition with a large K spans up to four superframes, fewer than 4 LANES heads
  localparam int unsigned FHEADS_W = LANE_W + 2;
  localparam int unsigned FCOUNT_W = LANE_W + 4;
  localparam int unsigned FWEIGHT_W = FCOUNT_W + 1;
  localparam int unsigned FSUM_W = FPROD_W + LANE_W + 3;
  localparam int unsigned FFAR_W = FPROD_W + LANE_W + 2;
  localparam int unsigned FCOARSE_W = 2 * LANE_W + 29;
  localparam int unsigned FAGE_W = 17;
  localparam int unsigned FAGE_LIMIT = 1 << 16;
  localparam int signed FREQ_LIMIT = 40960;
  localparam int unsigned CLOSE_BEATS = 48;

  typedef logic signed [COARSE_W-1:0] coarse_t;

  typedef struct packed {
    coarse_t q;
    coarse_t i;
  } coarse_iq_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] q;
    logic signed [PROD_W-1:0] i;
  } prod_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] q;
    logic signed [SUM_W-1:0] i;
  } sum_t;

  // the two halves of a hunt candidate in the chain, the head terms and the in-body terms with
  // the energy of every term
  typedef struct packed {
    sum_t zh;
    logic [HEAD_TOTAL_W-1:0] eh;
    logic [HEAD_ENERGY_W-1:0] weakest;
  } hunt_head_t;

  typedef struct packed {
    sum_t w;
    logic [ESUM_W-1:0] e;
  } hunt_body_t;

  // candidate of the hunt
  typedef struct packed {
    sum_t zh;
    sum_t w;
    logic [ESUM_W-1:0] e;
    logic [HEAD_TOTAL_W-1:0] eh;
    logic [HEAD_ENERGY_W-1:0] weakest;
  } hunt_metric_t;

  typedef struct packed {
    logic signed [FPROD_W-1:0] q;
    logic signed [FPROD_W-1:0] i;
  } prod_f_t;

  typedef struct packed {
    logic signed [FHEAD_W-1:0] q;
    logic signed [FHEAD_W-1:0] i;
  } fhead_t;

  // parity of a pilot pair: both alike, even to odd, odd to even
  typedef enum logic [1:0] {
    CLASS_EQ = 2'd0,
    CLASS_A  = 2'd1,
    CLASS_B  = 2'd2
  } pair_class_e;

  // one beat's share of the frequency window, by parity class of its pilot pairs
  typedef struct packed {
    logic restart;
    logic close;
    logic head;
    logic far_valid;
    fhead_t [POLS-1:0] sum_eq;
    fhead_t [POLS-1:0] sum_a;
    fhead_t [POLS-1:0] sum_b;
    logic [POLS-1:0][1:0] count_a;
    logic [POLS-1:0][1:0] count_b;
    fhead_t [POLS-1:0] span;
    pair_class_e [POLS-1:0] span_class;
    fhead_t far_sum;
  } foe_beat_t;

  // window sums of one class and their weighted terms
  typedef struct packed {
    logic signed [FSUM_W-1:0] q;
    logic signed [FSUM_W-1:0] i;
  } window_sum_t;

  typedef struct packed {
    logic signed [FCOARSE_W-1:0] q;
    logic signed [FCOARSE_W-1:0] i;
  } coarse_sum_t;

  // closed window, weighted
  typedef struct packed {
    logic valid;
    logic signed [FCOARSE_W-1:0] coarse_i;
    logic signed [FCOARSE_W-1:0] coarse_q;
    logic signed [FCOARSE_W-1:0] span_i;
    logic signed [FCOARSE_W-1:0] span_q;
    logic signed [FFAR_W-1:0] far_i;
    logic signed [FFAR_W-1:0] far_q;
    logic [FHEADS_W-1:0] heads;
    logic [FHEADS_W-1:0] far_count;
  } foe_window_t;

  function automatic coarse_t coarse(input logic signed [IQ_W-1:0] value);
    logic signed [IQ_W-COARSE_SHIFT:0] rounded;
    rounded = (IQ_W - COARSE_SHIFT + 1)'((12'(value) + 12'sd8) >>> COARSE_SHIFT);
    if (rounded > (IQ_W - COARSE_SHIFT + 1)'(2 ** (COARSE_W - 1) - 1)) begin
      return coarse_t'(2 ** (COARSE_W - 1) - 1);
    end
    if (rounded < -(IQ_W - COARSE_SHIFT + 1)'(2 ** (COARSE_W - 1))) begin
      return coarse_t'(-(2 ** (COARSE_W - 1)));
    end
    return coarse_t'(rounded);
  endfunction

  function automatic coarse_iq_t coarse_iq(input iq_t value);
    coarse_iq_t result;
    result.i = coarse(value.i);
    result.q = coarse(value.q);
    return result;
  endfunction

  // later times conjugate of earlier
  function automatic prod_t lag_product(input coarse_iq_t later, input coarse_iq_t earlier);
    prod_t result;
    logic signed [PROD_W-1:0] later_i;
    logic signed [PROD_W-1:0] later_q;
    logic signed [PROD_W-1:0] earlier_i;
    logic signed [PROD_W-1:0] earlier_q;
    later_i   = PROD_W'(later.i);
    later_q   = PROD_W'(later.q);
    earlier_i = PROD_W'(earlier.i);
    earlier_q = PROD_W'(earlier.q);
    result.i  = later_i * earlier_i + later_q * earlier_q;
    result.q  = later_q * earlier_i - later_i * earlier_q;
    return result;
  endfunction

  function automatic logic [ENERGY_W-1:0] energy(input coarse_iq_t value);
    logic [COARSE_W-1:0] abs_i;
    logic [COARSE_W-1:0] abs_q;
    abs_i = value.i < 0 ? COARSE_W'(-value.i) : COARSE_W'(value.i);
    abs_q = value.q < 0 ? COARSE_W'(-value.q) : COARSE_W'(value.q);
    return ENERGY_W'(abs_i) * ENERGY_W'(abs_i) + ENERGY_W'(abs_q) * ENERGY_W'(abs_q);
  endfunction

  // full-precision head product for the frequency estimate
  function automatic prod_f_t full_product(input iq_t later, input iq_t earlier);
    prod_f_t result;
    logic signed [FPROD_W-1:0] later_i;
    logic signed [FPROD_W-1:0] later_q;
    logic signed [FPROD_W-1:0] earlier_i;
    logic signed [FPROD_W-1:0] earlier_q;
    later_i   = FPROD_W'(later.i);
    later_q   = FPROD_W'(later.q);
    earlier_i = FPROD_W'(earlier.i);
    earlier_q = FPROD_W'(earlier.q);
    result.i  = later_i * earlier_i + later_q * earlier_q;
    result.q  = later_q * earlier_i - later_i * earlier_q;
    return result;
  endfunction

  function automatic prod_f_t turn_full(input prod_f_t value, input logic [1:0] quarters);
    prod_f_t result;
    case (quarters)
      2'd0: result = value;
      2'd1: begin
        result.i = -value.q;
        result.q = value.i;
      end
      2'd2: begin
        result.i = -value.i;
        result.q = -value.q;
      end
      default: begin
        result.i = value.q;
        result.q = -value.i;
      end
    endcase
    return result;
  endfunction

  // |q| > 2 i, a stripped lag-1 product more than atan(2) from the positive real axis
  function automatic logic pair_apart(input prod_f_t value);
    logic signed [FPROD_W+1:0] above;
    logic signed [FPROD_W+1:0] below;
    above = (FPROD_W + 2)'(value.q) - ((FPROD_W + 2)'(value.i) <<< 1);
    below = (FPROD_W + 2)'(value.q) + ((FPROD_W + 2)'(value.i) <<< 1);
    return above > 0 || below < 0;
  endfunction

  // pilot quarter index from its I and Q bits
  function automatic logic [1:0] quarter(input logic bit_i, input logic bit_q);
    case ({
      bit_i, bit_q
    })
      2'b11:   return 2'd0;
      2'b01:   return 2'd1;
      2'b00:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // the wide turn truncates to the same bits as a narrow one, so the coarse products share it
  function automatic prod_t turn(input prod_t value, input logic [1:0] quarters);
    prod_f_t wide;
    wide = turn_full('{q: FPROD_W'(value.q), i: FPROD_W'(value.i)}, quarters);
    return '{q: PROD_W'(wide.q), i: PROD_W'(wide.i)};
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [SUM_W-1:0] value_i,
                                                 input logic signed [SUM_W-1:0] value_q);
    logic [SUM_W-1:0] abs_i;
    logic [SUM_W-1:0] abs_q;
    logic [SUM_W-1:0] larger;
    logic [SUM_W-1:0] smaller;
    abs_i   = value_i < 0 ? SUM_W'(-value_i) : SUM_W'(value_i);
    abs_q   = value_q < 0 ? SUM_W'(-value_q) : SUM_W'(value_q);
    larger  = abs_i > abs_q ? abs_i : abs_q;
    smaller = abs_i > abs_q ? abs_q : abs_i;
    return MAG_W'(larger) + MAG_W'((3 * (MAG_W + 2)'(smaller)) >> 3);
  endfunction

  // lfsr walks
  // Stop the walk after count bits so that the head and FOE slices build only their own steps.
  function automatic logic [STREAM_BITS-1:0] lfsr_stream(input logic [LFSR_W-1:0] state,
                                                         input int unsigned count = STREAM_BITS);
    logic [LFSR_W-1:0] next;
    logic [STREAM_BITS-1:0] bits;
    next = state;
    bits = '0;
    for (int unsigned step = 0; step < count; step++) begin
      next = lfsr_next(next);
      bits[step] = next[0];
    end
    return bits;
  endfunction

  function automatic logic [HEAD_BITS-1:0] head_bits(input logic [LFSR_W-1:0] state);
    return HEAD_BITS'(lfsr_stream(state, HEAD_BITS));
  endfunction

  // head pilots and the first in-body pilot
  function automatic logic [FOE_BITS-1:0] foe_bits(input logic [LFSR_W-1:0] state);
    return FOE_BITS'(lfsr_stream(state, FOE_BITS));
  endfunction

  function automatic logic [POLS-1:0][FOE_PILOTS-1:0][1:0] foe_quarters(
      input logic [FOE_BITS-1:0] bits);
    logic [POLS-1:0][FOE_PILOTS-1:0][1:0] result;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned n = 0; n < FOE_PILOTS; n++) begin
        result[pol][n] = quarter(bits[4*n+2*pol], bits[4*n+2*pol+1]);
      end
    end
    return result;
  endfunction

  // smallest head count of a window whose refined word is used, ceil(P^2 / G)
  function automatic logic [7:0] foe_gate_heads(input logic acquire, input fmt_e fmt,
                                                input p_sel_e p_sel);
    logic [2:0][7:0] heads;
    if (!acquire) begin
      heads = {8'd16, 8'd4, 8'd1};
    end else if (fmt == FMT_QPSK) begin
      heads = {8'd205, 8'd52, 8'd13};
    end else begin
      heads = {8'd26, 8'd7, 8'd2};
    end
    case (p_sel)
      PSEL_64:  return heads[1];
      PSEL_128: return heads[2];
      default:  return heads[0];
    endcase
  endfunction

  // quarter turns that strip the products of pilots n and n+1, index [pol][n]
  function automatic logic [POLS-1:0][HEAD_PILOTS-2:0][1:0] head_strip(
      input logic [HEAD_BITS-1:0] bits);
    logic [POLS-1:0][HEAD_PILOTS-2:0][1:0] result;
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned n = 0; n < HEAD_PILOTS - 1; n++) begin
        result[pol][n] = quarter(bits[4*n+2*pol], bits[4*n+2*pol+1]) -
            quarter(bits[4*n+4+2*pol], bits[4*n+5+2*pol]);
      end
    end
    return result;
  endfunction

  // steps from one sub-block start to the next
  function automatic int unsigned sb_steps(input logic s_half, input p_sel_e p_sel);
    int unsigned s_len_value;
    int unsigned p_len_value;
    s_len_value = s_half ? S_MAX / 2 : S_MAX;
    case (p_sel)
      PSEL_64:  p_len_value = 64;
      PSEL_128: p_len_value = 128;
      default:  p_len_value = 32;
    endcase
    return 4 * (HEAD_PILOTS - 1 + s_len_value / p_len_value);
  endfunction

  // jump over a constant number of sub-blocks
  function automatic logic [LFSR_W-1:0] sb_jump(input logic [LFSR_W-1:0] state, input logic s_half,
                                                input p_sel_e p_sel, input int unsigned count);
    case ({
      s_half, p_sel
    })
      {1'b0, PSEL_64} : return lfsr_advance(state, count * sb_steps(1'b0, PSEL_64));
      {1'b0, PSEL_128} : return lfsr_advance(state, count * sb_steps(1'b0, PSEL_128));
      {1'b1, PSEL_32} : return lfsr_advance(state, count * sb_steps(1'b1, PSEL_32));
      {1'b1, PSEL_64} : return lfsr_advance(state, count * sb_steps(1'b1, PSEL_64));
      {1'b1, PSEL_128} : return lfsr_advance(state, count * sb_steps(1'b1, PSEL_128));
      default: return lfsr_advance(state, count * sb_steps(1'b0, PSEL_32));
    endcase
  endfunction

endpackage
