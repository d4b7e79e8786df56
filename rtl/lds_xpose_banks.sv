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

  logic [BUFS-1:0][LANES-1:0] port_ce_q;
  logic [BUFS-1:0][LANES-1:0] port_we_q;
  logic [BUFS-1:0][LANES-1:0][ADDR_W-1:0] port_addr_q;
  logic [LANES-1:0][WIDTH-1:0] port_wdata_q;

  // Every bank keeps its own enable and address flops, marked keep so that synthesis does
  // not merge the identical copies. Merged, one flop drives the macro pins of every bank
  // without a buffer and misses the macro setup at LANES = 128.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ce_q <= '0;
      port_we_q <= '0;
    end else begin
      for (int unsigned buf_index = 0; buf_index < BUFS; buf_index++) begin
        port_we_q[buf_index] <= {LANES{write_valid && (write_buf == 1'(buf_index))}};
        port_ce_q[buf_index] <= {LANES{(write_valid && (write_buf == 1'(buf_index))) ||
            (read_valid && (read_buf == 1'(buf_index)))}};
      end
    end
  end

  // writes ahead of reads
  (* keep *)
  always_ff @(posedge clk) begin
    for (int unsigned buf_index = 0; buf_index < BUFS; buf_index++) begin
      if (write_valid && (write_buf == 1'(buf_index))) begin
        port_addr_q[buf_index] <= write_addr;
      end else if (read_valid && (read_buf == 1'(buf_index))) begin
        port_addr_q[buf_index] <= read_addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      port_wdata_q <= write_data;
    end
  end

  for (genvar buf_index = 0; buf_index < BUFS; buf_index++) begin : g_buf
    for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
      lds_ram_sp #(
          .DEPTH(S_MAX),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (port_ce_q[buf_index][bank]),
          .we   (port_we_q[buf_index][bank]),
          .addr (port_addr_q[buf_index][bank]),
          .wdata(port_wdata_q[bank]),
          .rdata(read_data[buf_index][bank])
      );
    end
  end

  // bank 0 stands for every bank in the checker
  for (genvar buf_index = 0; buf_index < BUFS; buf_index++) begin : g_port
    assign port_we[buf_index] = port_we_q[buf_index][0];
    assign port_re[buf_index] = port_ce_q[buf_index][0] && !port_we_q[buf_index][0];
  end

endmodule
