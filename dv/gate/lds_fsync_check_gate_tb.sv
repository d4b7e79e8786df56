`timescale 1ns / 10ps

module lds_fsync_check_gate_tb;
  import lds_pkg::*;

  // the epoch width of lds_fsync_pkg, which Icarus does not parse
  localparam int unsigned EPOCH_W = 2;

  logic clk;
  logic rst_n;
  logic result_valid;
  logic [EPOCH_W-1:0] result_tag;
  logic result_match;

  // The valid and tag pipeline is reset. The match bit is not, and it is read only under the
  // valid bit, so it must be known once the seven stages have taken valid beats.
  lds_fsync_check u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (1'b1),
      .head_valid  (1'b0),
      .head_tag    ('0),
      .head        ('0),
      .head_lfsr   ('0),
      .check_thr   ('0),
      .result_valid(result_valid),
      .result_tag  (result_tag),
      .result_match(result_match)
  );

  lds_gate_check #(
      .NAME        ("fsync_check"),
      .CONTROL_W   (1 + EPOCH_W),
      .FLUSH_W     (1),
      .FLUSH_CYCLES(7)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({result_valid, result_tag}),
      .flushed(result_match)
  );

endmodule
