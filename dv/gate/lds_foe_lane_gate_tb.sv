`timescale 1ns / 10ps

module lds_foe_lane_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  iq_t [POLS-1:0] out_data;

  lds_foe_lane u_dut (
      .clk     (clk),
      .index   ('0),
      .in_data ('0),
      .out_data(out_data)
  );

  // The lane has no reset and no control output, so its de-rotated data must flush to known
  // values behind low inputs.
  lds_gate_check #(
      .NAME        ("lane_foe"),
      .FLUSH_W     ($bits(out_data)),
      .FLUSH_CYCLES(16)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed(out_data)
  );

endmodule
