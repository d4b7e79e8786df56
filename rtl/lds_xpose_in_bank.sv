module lds_xpose_in_bank
  import lds_pkg::*;
#(
    localparam int unsigned WIDTH  = 2 * $bits(iq_t),
    localparam int unsigned ADDR_W = $clog2(S_MAX),
    localparam int unsigned BUFS   = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         write_valid,
    input  logic                         write_buf,
    input  logic [ADDR_W-1:0]            write_addr,
    input  logic [ WIDTH-1:0]            write_data,
    input  logic                         read_valid,
    input  logic                         read_buf,
    input  logic [ADDR_W-1:0]            read_addr,
    output logic [  BUFS-1:0][WIDTH-1:0] read_data,
    output logic [  BUFS-1:0]            port_we,
    output logic [  BUFS-1:0]            port_re
);

  lds_xpose_bank #(
      .WIDTH(WIDTH)
  ) u_bank (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid),
      .write_buf  (write_buf),
      .write_addr (write_addr),
      .write_data (write_data),
      .read_valid (read_valid),
      .read_buf   (read_buf),
      .read_addr  (read_addr),
      .read_data  (read_data),
      .port_we    (port_we),
      .port_re    (port_re)
  );

endmodule
