module lds_xpose_banks
  import lds_pkg::*;
#(
    parameter  int unsigned WIDTH  = 40,
    localparam int unsigned ADDR_W = $clog2(S_MAX),
    localparam int unsigned BUFS   = 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    write_valid,
    input  logic                                    write_buf,
    input  logic [LANES-1:0][ADDR_W-1:0]            write_addr,
    input  logic [LANES-1:0][ WIDTH-1:0]            write_data,
    input  logic                                    read_valid,
    input  logic                                    read_buf,
    input  logic [LANES-1:0][ADDR_W-1:0]            read_addr,
    output logic [ BUFS-1:0][ LANES-1:0][WIDTH-1:0] read_data,
    output logic [ BUFS-1:0]                        port_we,
    output logic [ BUFS-1:0]                        port_re
);

  /* verilator lint_off UNUSEDSIGNAL */
  // only bank 0 reaches the checker
  logic [LANES-1:0][BUFS-1:0] bank_we;
  logic [LANES-1:0][BUFS-1:0] bank_re;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][BUFS-1:0][WIDTH-1:0] bank_rdata;

  // Every bank is a slice of its own with its own port flops, so that no flop drives the
  // macro pins of more than one bank. Each width has its own slice for the abstracts.
  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    if (WIDTH == 2 * $bits(iq_t)) begin : g_in
      lds_xpose_in_bank u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .write_valid(write_valid),
          .write_buf  (write_buf),
          .write_addr (write_addr[bank]),
          .write_data (write_data[bank]),
          .read_valid (read_valid),
          .read_buf   (read_buf),
          .read_addr  (read_addr[bank]),
          .read_data  (bank_rdata[bank]),
          .port_we    (bank_we[bank]),
          .port_re    (bank_re[bank])
      );
    end else if (WIDTH == 2 * $bits(pq_t)) begin : g_out
      lds_xpose_out_bank u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .write_valid(write_valid),
          .write_buf  (write_buf),
          .write_addr (write_addr[bank]),
          .write_data (write_data[bank]),
          .read_valid (read_valid),
          .read_buf   (read_buf),
          .read_addr  (read_addr[bank]),
          .read_data  (bank_rdata[bank]),
          .port_we    (bank_we[bank]),
          .port_re    (bank_re[bank])
      );
    end else begin : g_other
      $error("no bank slice for a word of %0d bits", WIDTH);
    end

    for (genvar buf_index = 0; buf_index < BUFS; buf_index++) begin : g_buf
      assign read_data[buf_index][bank] = bank_rdata[bank][buf_index];
    end
  end

  // bank 0 stands for every bank in the checker
  assign port_we = bank_we[0];
  assign port_re = bank_re[0];

endmodule
