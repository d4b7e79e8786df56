module lds_foe_lane
  import lds_pkg::*;
(
    input  logic                  clk,
    input  logic [TRIG_IDX_W-1:0] index,
    input  iq_t  [      POLS-1:0] in_data,
    output iq_t  [      POLS-1:0] out_data
);
  /*verilator no_inline_module*/

  localparam int unsigned PROD_W = IQ_W + TRIG_W;
  localparam int unsigned ROT_W = PROD_W + 1;

  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [ROT_W-1:0] rotated_t;

  logic signed [TRIG_W-1:0] cos_value;
  logic signed [TRIG_W-1:0] sin_value;
  iq_t [POLS-1:0] data_q;
  product_t [POLS-1:0][3:0] product_q;
  rotated_t [POLS-1:0][1:0] rotated_q;

  lds_sincos u_sincos (
      .clk      (clk),
      .index    (index),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  always_ff @(posedge clk) begin
    data_q <= in_data;
  end

  // x cos, y sin, y cos, x sin
  always_ff @(posedge clk) begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      product_q[pol][0] <= PROD_W'(data_q[pol].i) * PROD_W'(cos_value);
      product_q[pol][1] <= PROD_W'(data_q[pol].q) * PROD_W'(sin_value);
      product_q[pol][2] <= PROD_W'(data_q[pol].q) * PROD_W'(cos_value);
      product_q[pol][3] <= PROD_W'(data_q[pol].i) * PROD_W'(sin_value);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      rotated_q[pol][0] <= ROT_W'(product_q[pol][0]) + ROT_W'(product_q[pol][1]) + ROT_W'(1 << (TRIG_FRAC - 1));
      rotated_q[pol][1] <= ROT_W'(product_q[pol][2]) - ROT_W'(product_q[pol][3]) + ROT_W'(1 << (TRIG_FRAC - 1));
    end
  end

  function automatic logic signed [IQ_W-1:0] saturate(input logic signed [ROT_W-1:0] value);
    logic signed [ROT_W-TRIG_FRAC-1:0] shifted;
    shifted = (ROT_W - TRIG_FRAC)'(value >>> TRIG_FRAC);
    if (shifted > (ROT_W - TRIG_FRAC)'(2 ** (IQ_W - 1) - 1)) begin
      return IQ_W'(2 ** (IQ_W - 1) - 1);
    end
    if (shifted < -(ROT_W - TRIG_FRAC)'(2 ** (IQ_W - 1))) begin
      return IQ_W'(-(2 ** (IQ_W - 1)));
    end
    return IQ_W'(shifted);
  endfunction

  always_ff @(posedge clk) begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      out_data[pol].i <= saturate(rotated_q[pol][0]);
      out_data[pol].q <= saturate(rotated_q[pol][1]);
    end
  end

endmodule
