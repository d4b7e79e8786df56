module lds_foe_product
  import lds_pkg::*;
  import lds_fsync_pkg::*;
(
    input  logic          clk,
    input  iq_t           later,
    input  iq_t           earlier,
    input  logic    [1:0] strip,
    output prod_f_t       term
);

  prod_f_t product_q;
  logic [1:0] strip_q;

  always_ff @(posedge clk) begin
    product_q <= full_product(later, earlier);
    strip_q   <= strip;
  end

  assign term = turn_full(product_q, strip_q);

endmodule
