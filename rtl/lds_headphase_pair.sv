module lds_headphase_pair
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input  logic                          clk,
    input  logic                          load,
    input  head_pair_t                    previous,
    input  head_pair_t                    current,
    input  logic signed [HEAD_STEP_W-1:0] step,
    output logic                          agree
);

  localparam int unsigned TURN_W = HEAD_PRODUCT_W + HEAD_STEP_W + 1;
  localparam logic signed [TURN_W-1:0] TURN_GAIN = TURN_W'(HEAD_TURN_GAIN);

  typedef struct packed {
    logic signed [HEAD_PRODUCT_W-1:0] re;
    logic signed [HEAD_PRODUCT_W-1:0] im;
  } product_t;

  // current times previous conjugate, which fits HEAD_PRODUCT_W because every stripped pilot lies within 2^IQ_W
  function automatic product_t pair_product(input head_pair_t earlier, input head_pair_t later);
    product_t result;
    result.re = HEAD_PRODUCT_W'(earlier.re) * HEAD_PRODUCT_W'(later.re) +
        HEAD_PRODUCT_W'(earlier.im) * HEAD_PRODUCT_W'(later.im);
    result.im = HEAD_PRODUCT_W'(earlier.re) * HEAD_PRODUCT_W'(later.im) -
        HEAD_PRODUCT_W'(earlier.im) * HEAD_PRODUCT_W'(later.re);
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
    logic signed [TURN_W-1:0] imag_magnitude;
    real_sum = TURN_GAIN * TURN_W'(product.re) + TURN_W'(turn) * TURN_W'(product.im);
    imag_sum = TURN_GAIN * TURN_W'(product.im) - TURN_W'(turn) * TURN_W'(product.re);
    real_part = real_sum >>> HEAD_PAIR_SHIFT;
    imag_part = imag_sum >>> HEAD_PAIR_SHIFT;
    imag_magnitude = imag_part[TURN_W-1] ? -imag_part : imag_part;
    return real_part > 0 && imag_magnitude < (real_part <<< 2);
  endfunction

  product_t                        product_q;
  logic signed [HEAD_STEP_W-1:0]   step_q;

  always_ff @(posedge clk) begin
    if (load) begin
      product_q <= pair_product(previous, current);
      step_q    <= step;
    end
  end

  assign agree = agrees(product_q, step_q);

endmodule
