`timescale 1ns / 10ps

module lds_xpose_side_gate_tb;
  import lds_pkg::*;

  localparam int unsigned CUT_W = SEG_W + 1;
  localparam int unsigned ROW_W = POLS * SEG_MAX * 3 + POLS * CUT_W;

  logic clk;
  logic rst_n;
  logic [SEG_W:0] count;
  logic [SEG_W-1:0] write_seg;
  logic [1:0][ROW_W-1:0] row;
  logic [1:0] clean;

  // The side table has no reset and nothing in it is known before a write. From the release of
  // reset every cycle writes one segment, alternating between the buffers, so both rows and
  // both clean flags must be known once every segment of each buffer has been written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + 1'b1;
    end
  end

  assign write_seg = count[SEG_W:1];

  lds_xpose_side u_dut (
      .clk        (clk),
      .write_valid(rst_n),
      .write_buf  (count[0]),
      .write_last (write_seg == SEG_W'(SEG_MAX - 1)),
      .write_seg  (write_seg),
      .write_turn ('0),
      .write_erase('0),
      .write_cut  ('0),
      .segments   ('0),
      .row        (row),
      .clean      (clean)
  );

  lds_gate_check #(
      .NAME        ("lane_xpose_side"),
      .FLUSH_W     ($bits(row) + 2),
      .FLUSH_CYCLES(2 * SEG_MAX)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed({row, clean})
  );

endmodule
