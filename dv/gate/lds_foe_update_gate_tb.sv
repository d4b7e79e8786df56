`timescale 1ns / 10ps

module lds_foe_update_gate_tb;
  import lds_pkg::*;

  // Icarus cannot read lds_fsync_pkg, so the widths are declared here
  localparam int unsigned FPROD_W = 2 * IQ_W + 1;
  localparam int unsigned FHEADS_W = LANE_W + 2;
  localparam int unsigned FFAR_W = FPROD_W + LANE_W + 2;
  localparam int unsigned FCOARSE_W = 2 * LANE_W + 29;
  localparam int unsigned FAGE_W = 17;
  localparam int unsigned WINDOW_W = 1 + 4 * FCOARSE_W + 2 * FFAR_W + 2 * FHEADS_W;

  logic clk;
  logic rst_n;
  logic result_valid;
  logic result_settled;
  logic [FAGE_W-1:0] result_age;
  logic result_refined;
  logic result_kept;
  logic result_checked;
  logic result_disagree;
  logic result_failed;
  logic result_far;

  lds_foe_update u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .window         (WINDOW_W'(0)),
      .cancel         (1'b0),
      .acquire        (1'b0),
      .track          (1'b0),
      .shift          (4'd0),
      .fmt            (2'd0),
      .p_sel          (2'd0),
      .word           (FREQ_W'(0)),
      .word_refined   (1'b0),
      .word_tracked   (1'b0),
      .confirm        (FREQ_W'(0)),
      .relock         (1'b0),
      .retry          (1'b0),
      .coarse_word    (PHASE_W'(0)),
      .settled        (1'b0),
      .age            (FAGE_W'(0)),
      .result_valid   (result_valid),
      .result_word    (),
      .result_target  (),
      .result_oor     (),
      .result_coarse  (),
      .result_settled (result_settled),
      .result_age     (result_age),
      .result_refined (result_refined),
      .result_kept    (result_kept),
      .result_checked (result_checked),
      .result_disagree(result_disagree),
      .result_failed  (result_failed),
      .result_far     (result_far)
  );

  // The words and the range flag come from the angles, which are loaded only when a window
  // closes. The gates and ages of the pipeline are written in every cycle from the inputs.
  lds_gate_check #(
      .NAME        ("foe_update"),
      .CONTROL_W   (1),
      .FLUSH_W     (7 + FAGE_W),
      .FLUSH_CYCLES(8)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .control(result_valid),
      .flushed({
        result_settled,
        result_age,
        result_refined,
        result_kept,
        result_checked,
        result_disagree,
        result_failed,
        result_far
      })
  );

endmodule
