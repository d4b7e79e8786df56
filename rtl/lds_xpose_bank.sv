module lds_xpose_bank
  import lds_pkg::*;
#(
    parameter  int unsigned WIDTH  = 40,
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

  logic [WIDTH-1:0] port_wdata_q;

  always_ff @(posedge clk) begin
    if (write_valid) begin
      port_wdata_q <= write_data;
    end
  end

  for (genvar buf_index = 0; buf_index < BUFS; buf_index++) begin : g_buf
    logic write_here;
    logic read_here;
    logic port_ce_q;
    logic port_we_q;
    logic [ADDR_W-1:0] port_addr_q;

    assign write_here = write_valid && (write_buf == 1'(buf_index));
    assign read_here  = read_valid && (read_buf == 1'(buf_index));

    // The two buffers keep their own port flops in blocks marked keep. Merged, one flop
    // drives the pins of both macros and the flops of other banks are merged the same way.
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_ce_q <= 1'b0;
        port_we_q <= 1'b0;
      end else begin
        port_ce_q <= write_here || read_here;
        port_we_q <= write_here;
      end
    end

    // writes ahead of reads
    (* keep *)
    always_ff @(posedge clk) begin
      if (write_here) begin
        port_addr_q <= write_addr;
      end else if (read_here) begin
        port_addr_q <= read_addr;
      end
    end

    lds_ram_sp #(
        .DEPTH(S_MAX),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .ce   (port_ce_q),
        .we   (port_we_q),
        .addr (port_addr_q),
        .wdata(port_wdata_q),
        .rdata(read_data[buf_index])
    );

    assign port_we[buf_index] = port_we_q;
    assign port_re[buf_index] = port_ce_q && !port_we_q;
  end

endmodule
