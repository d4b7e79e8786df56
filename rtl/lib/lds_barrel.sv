module lds_barrel #(
    parameter int unsigned COUNT = 8,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned AMOUNT_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic [   COUNT-1:0][WIDTH-1:0] in_data,
    input  logic [AMOUNT_W-1:0]            in_amount,
    output logic [   COUNT-1:0][WIDTH-1:0] out_data
);

  // out_data[i] = in_data[(i + in_amount) mod COUNT], one 2:1 mux level per amount bit
  logic [AMOUNT_W:0][COUNT-1:0][WIDTH-1:0] level;

  assign level[0] = in_data;

  for (genvar bit_index = 0; bit_index < AMOUNT_W; bit_index++) begin : g_level
    for (genvar element = 0; element < COUNT; element++) begin : g_element
      localparam int unsigned FROM = (element + (1 << bit_index)) % COUNT;

      assign level[bit_index+1][element] = in_amount[bit_index] ? level[bit_index][FROM] : level[bit_index][element];
    end
  end

  assign out_data = level[AMOUNT_W];

endmodule
