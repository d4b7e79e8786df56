`timescale 1ns / 10ps

module lds_fsync_chain_head_gate_tb;
  import lds_pkg::*;

  // Icarus does not parse the functions of lds_fsync_pkg, so its widths are repeated here. A
  // width that differs from the netlist port fails the run on the port warning.
  localparam int unsigned SUM_W = 15;
  localparam int unsigned HEAD_TOTAL_W = 15;
  localparam int unsigned HEAD_ENERGY_W = 13;
  localparam int unsigned B_MAX = S_MAX / LANES;

  logic clk;
  logic rst_n;
  logic [2*SUM_W+HEAD_TOTAL_W+HEAD_ENERGY_W-1:0] chain_out;

  // The chain has no reset, so its output is unknown until valid beats have filled its B_MAX + 1
  // stages. lds_fsync takes a hit only once its reset hunt age has passed them.
  lds_fsync_chain_head u_dut (
      .clk        (clk),
      .beat_valid (1'b1),
      .cfg_s_half (1'b0),
      .head_sum   ('0),
      .head_energy('0),
      .chain_out  (chain_out)
  );

  lds_gate_check #(
      .NAME        ("fsync_chain_head"),
      .FLUSH_W     ($bits(chain_out)),
      .FLUSH_CYCLES(B_MAX + 1)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed(chain_out)
  );

endmodule
