// the layout build lays lds_demap out in slices of one slot, so that each slice fits the router
`ifndef LDS_DEMAP_SLOTS
`define LDS_DEMAP_SLOTS 4
`endif
package lds_back_pkg;

  import lds_pkg::*;

  // skew taps
  localparam int unsigned TAP_ACC_W = TAP_W + 8;
  localparam int unsigned TAP_ACC_FRAC = TAP_FRAC + 8;
  localparam int unsigned TAP_CENTRE = 3;
  localparam int unsigned PROD_W = PQ_W + TAP_W;
  localparam int unsigned PAIR_W = PROD_W + 1;
  localparam int unsigned FIR_SUM_W = PROD_W + 3;
  localparam int unsigned SKEW_LMS_DEPTH = 6;
  localparam int unsigned SKEW_SLOTS = 4;

  // demapper
  localparam int unsigned NOISE_MIN = 8;
  localparam int unsigned SCALE_W = 13;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SIGMA_MAX = 6;
  localparam int unsigned MULT_W = SCALE_W + 9;
  localparam int unsigned ERR_W = PQ_W + 1;
  localparam int unsigned SQ_W = 2 * ERR_W;
  localparam int unsigned LLR_MAX = 31;
  localparam int unsigned DEMAP_SLOTS = `LDS_DEMAP_SLOTS;
  localparam int unsigned DEMAP_DATA_DELAY = 8;
  localparam int unsigned DEMAP_LLR_STAGES = 5;

  function automatic logic signed [PQ_W-1:0] component(input cplx_t value, input int unsigned dim);
    return (dim == 0) ? value.i : value.q;
  endfunction

  function automatic logic [SQ_W:0] square(input logic signed [ERR_W-1:0] value);
    logic signed [SQ_W:0] wide;
    wide = (SQ_W + 1)'(value);
    return wide * wide;
  endfunction

  // slicer of the datapath chapter, per component
  function automatic logic signed [PQ_W-1:0] slice(input logic signed [PQ_W-1:0] value,
                                                   input fmt_e fmt);
    logic signed [PQ_W-1:0] level;
    logic signed [PQ_W-1:0] limit;
    int unsigned grid;
    grid  = grid_shift(fmt);
    limit = PQ_W'((1 << (bits_per_dim(fmt) - 1)));
    level = value >>> (grid + 1);
    if (level >= limit) begin
      level = limit - 1'b1;
    end else if (level < -limit) begin
      level = -limit;
    end
    return PQ_W'(((2 * level) + 1) <<< grid);
  endfunction

endpackage
