module lds_skew_slice
  import lds_pkg::*;
  import lds_back_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         issue_next,
    input  logic [POLS-1:0][1:0][SKEW_SLOTS+2*TAP_CENTRE-1:0][ PQ_W-1:0] window,
    input  logic [POLS-1:0][1:0][              SKEW_TAPS-1:0][TAP_W-1:0] taps_next,
    output logic [POLS-1:0][1:0][             SKEW_SLOTS-1:0][ PQ_W-1:0] out_y
);

  /*verilator no_inline_module*/

  localparam int unsigned DIMS = 2;
  localparam logic [TAP_ACC_W-1:0] CENTRE_ACC = TAP_ACC_W'(1 << TAP_ACC_FRAC);

  // Issue and taps are copied here from their next-cycle values, so that a unit net drives one
  // flop per slice and never the multiplier rows. The copies reset to the reset taps of the LMS.
  logic issue_q;
  logic [POLS-1:0][DIMS-1:0][SKEW_TAPS-1:0][TAP_W-1:0] taps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned dim = 0; dim < DIMS; dim++) begin
          for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
            taps_q[pol][dim][tap] <= (tap == TAP_CENTRE) ? CENTRE_ACC[TAP_ACC_W-1-:TAP_W] : '0;
          end
        end
      end
    end else begin
      issue_q <= issue_next;
      taps_q  <= taps_next;
    end
  end

  // filters
  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    for (genvar dim = 0; dim < DIMS; dim++) begin : g_dim
      lds_skew_fir u_fir (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (issue_q),
          .in_window(window[pol][dim]),
          .in_taps  (taps_q[pol][dim]),
          .out_y    (out_y[pol][dim])
      );
    end
  end

endmodule
