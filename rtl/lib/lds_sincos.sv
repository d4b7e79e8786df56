module lds_sincos
  import lds_pkg::*;
  import lds_sincos_table_pkg::*;
(
  input  logic                           clk,
  input  logic        [TRIG_IDX_W-1:0]   index,
  output logic signed [    TRIG_W-1:0]   cos_value,
  output logic signed [    TRIG_W-1:0]   sin_value
);

  localparam int unsigned QUARTER = 1 << (TRIG_IDX_W - 2);
  localparam int unsigned WIDE_W = TRIG_W + 2;

  function automatic logic signed [WIDE_W-1:0] cos_full(input logic [TRIG_IDX_W-1:0] angle);
    logic [TRIG_IDX_W-3:0] offset;
    logic [TRIG_IDX_W-2:0] mirror;
    logic signed [WIDE_W-1:0] direct;
    logic signed [WIDE_W-1:0] reflected;
    offset = angle[TRIG_IDX_W-3:0];
    mirror = (TRIG_IDX_W - 1)'(QUARTER) - {1'b0, offset};
    direct = WIDE_W'(signed'({1'b0, QUARTER_COS[{1'b0, offset}]}));
    reflected = WIDE_W'(signed'({1'b0, QUARTER_COS[mirror]}));
    case (angle[TRIG_IDX_W-1-:2])
      2'd0: return direct;
      2'd1: return -reflected;
      2'd2: return -direct;
      default: return reflected;
    endcase
  endfunction

  function automatic logic signed [TRIG_W-1:0] clamp(input logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(signed'({1'b0, {(TRIG_W - 1) {1'b1}}}))) begin
      return {1'b0, {(TRIG_W - 1) {1'b1}}};
    end
    return value[TRIG_W-1:0];
  endfunction

  logic [TRIG_IDX_W-1:0] sin_index;

  assign sin_index = index - TRIG_IDX_W'(QUARTER);

  // table stage
  always_ff @(posedge clk) begin
    cos_value <= clamp(cos_full(index));
    sin_value <= clamp(cos_full(sin_index));
  end

endmodule
