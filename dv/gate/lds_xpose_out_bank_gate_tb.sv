`timescale 1ns / 10ps

module lds_xpose_out_bank_gate_tb;

  logic clk;
  logic rst_n;
  logic [1:0] port_we;
  logic [1:0] port_re;

  lds_xpose_out_bank u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(1'b0),
      .write_buf  (1'b0),
      .write_addr ('0),
      .write_data ('0),
      .read_valid (1'b0),
      .read_buf   (1'b0),
      .read_addr  ('0),
      .read_data  (),
      .port_we    (port_we),
      .port_re    (port_re)
  );

  // read_data comes from the macros, which hold nothing before a write
  lds_gate_check #(
      .NAME     ("lane_xpose_out"),
      .CONTROL_W(4)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control({port_we, port_re}),
      .flushed(1'b0)
  );

endmodule
