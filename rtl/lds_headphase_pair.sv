module lds_headphase_pair
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input  logic                          clk,
    input  logic                          load,
    input  iq_t                           previous,
    input  iq_t                           current,
    input  logic [                   1:0] previous_sign,
    input  logic [                   1:0] current_sign,
    input  logic signed [HEAD_STEP_W-1:0] step,
    input  logic                          test,
    output logic                          agree
);

  localparam int unsigned TURN_W = HEAD_PRODUCT_W + HEAD_STEP_W + 1;
  localparam logic signed [TURN_W-1:0] TURN_GAIN = TURN_W'(HEAD_TURN_GAIN);

  typedef struct packed {
    logic signed [HEAD_PRODUCT_W-1:0] re;
    logic signed [HEAD_PRODUCT_W-1:0] im;
  } product_t;

  // Both pilots stripped and multiplied equal twice the raw product turned by the pilot signs
  // through a multiple of a quarter turn. The raw product and its negation are formed from the
  // samples beside the pilot sequence, which then only selects among them.
  function automatic product_t pair_product(input iq_t earlier, input iq_t later,
                                            input logic [1:0] earlier_sign,
                                            input logic [1:0] later_sign);
    logic signed [HEAD_PRODUCT_W-1:0] raw_re;
    logic signed [HEAD_PRODUCT_W-1:0] raw_im;
    logic signed [HEAD_PRODUCT_W-1:0] negated_re;
    logic signed [HEAD_PRODUCT_W-1:0] negated_im;
    product_t result;
    raw_re = HEAD_PRODUCT_W'(earlier.i) * HEAD_PRODUCT_W'(later.i) +
        HEAD_PRODUCT_W'(earlier.q) * HEAD_PRODUCT_W'(later.q);
    raw_im = HEAD_PRODUCT_W'(earlier.i) * HEAD_PRODUCT_W'(later.q) -
        HEAD_PRODUCT_W'(earlier.q) * HEAD_PRODUCT_W'(later.i);
    negated_re = -(HEAD_PRODUCT_W'(earlier.i) * HEAD_PRODUCT_W'(later.i)) -
        HEAD_PRODUCT_W'(earlier.q) * HEAD_PRODUCT_W'(later.q);
    negated_im = HEAD_PRODUCT_W'(earlier.q) * HEAD_PRODUCT_W'(later.i) -
        HEAD_PRODUCT_W'(earlier.i) * HEAD_PRODUCT_W'(later.q);
    unique case ({earlier_sign[0] ^ later_sign[0], earlier_sign[1] ^ later_sign[1],
                  earlier_sign[0] ^ earlier_sign[1]})
      3'b000, 3'b001: begin
        result.re = raw_re;
        result.im = raw_im;
      end
      3'b110, 3'b111: begin
        result.re = negated_re;
        result.im = negated_im;
      end
      3'b010, 3'b101: begin
        result.re = negated_im;
        result.im = raw_re;
      end
      default: begin
        result.re = raw_im;
        result.im = negated_re;
      end
    endcase
    result.re = result.re <<< 1;
    result.im = result.im <<< 1;
    return result;
  endfunction

  // a pilot pair agrees when the phase between the two, less the carrier advance of one symbol, lies within
  // atan(4), 76 degrees
  function automatic logic agrees(input product_t product,
                                  input logic signed [HEAD_STEP_W-1:0] turn);
    logic signed [TURN_W-1:0] real_sum;
    logic signed [TURN_W-1:0] imag_sum;
    logic signed [TURN_W-1:0] real_part;
    logic signed [TURN_W-1:0] imag_part;
    real_sum = TURN_GAIN * TURN_W'(product.re) + TURN_W'(turn) * TURN_W'(product.im);
    imag_sum = TURN_GAIN * TURN_W'(product.im) - TURN_W'(turn) * TURN_W'(product.re);
    real_part = real_sum >>> HEAD_PAIR_SHIFT;
    imag_part = imag_sum >>> HEAD_PAIR_SHIFT;

    // |imag| < 4 real as two sums beside each other, which cannot overflow after the shift, so
    // that no negation precedes the comparison
    return real_part > 0 && (real_part <<< 2) - imag_part > 0 && (real_part <<< 2) + imag_part > 0;
  endfunction

  product_t                      product_q;
  logic signed [HEAD_STEP_W-1:0] step_q;
  logic                          agree_q;

  // product in the cycle of the stripped pilots, test in the next
  always_ff @(posedge clk) begin
    if (load) begin
      product_q <= pair_product(previous, current, previous_sign, current_sign);
      step_q    <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (test) begin
      agree_q <= agrees(product_q, step_q);
    end
  end

  assign agree = agree_q;

endmodule
