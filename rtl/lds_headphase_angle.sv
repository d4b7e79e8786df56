module lds_headphase_angle
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic signed [HEAD_SUM_W-1:0] in_x,
    input  logic signed [HEAD_SUM_W-1:0] in_y,
    output logic                         out_valid,
    output logic        [   PHASE_W-1:0] out_phase
);

  lds_cordic #(
      .IN_W            (HEAD_SUM_W),
      .ITERATIONS      (HEAD_ITERATIONS),
      .STAGE_ITERATIONS(HEAD_STAGE_ITERATIONS)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .out_valid(out_valid),
      .out_phase(out_phase)
  );

endmodule
