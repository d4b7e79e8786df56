module lds_ram_1r1w #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 64,
    parameter  bit          SMALL_MACRO = 1'b0,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

`ifdef LDS_RAM_BEHAVIOURAL
  localparam bit MACROS = 1'b0;
`elsif LDS_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS && (SMALL_MACRO || (DEPTH * WIDTH > 4096));

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end else begin : g_macro
    localparam int unsigned KIND = lds_ram_pkg::pick_macro(lds_ram_pkg::PORTS_1R1W, DEPTH, WIDTH);
    localparam int unsigned TILE_DEPTH = lds_ram_pkg::MACRO_TABLE[KIND].depth;
    localparam int unsigned TILE_WIDTH = lds_ram_pkg::MACRO_TABLE[KIND].width;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*TILE_WIDTH-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] row_rdata;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;

    assign wide_wdata = (COLS * TILE_WIDTH)'(wdata);
    assign tile_waddr = TILE_ADDR_W'(waddr);
    assign tile_raddr = TILE_ADDR_W'(raddr);

    if (ROWS > 1) begin : g_rows
      assign write_row = ROW_W'(waddr >> TILE_ADDR_W);
      assign read_row  = ROW_W'(raddr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we && (write_row == ROW_W'(row_index));
      assign row_re = re && (read_row == ROW_W'(row_index));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wide_wdata[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row_index][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          7: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_we),
                .ren_in   (row_re),
                .waddr_in (tile_waddr),
                .raddr_in (tile_raddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(tile_rdata)
            );
          end
          8: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_we),
                .ren_in   (row_re),
                .waddr_in (tile_waddr),
                .raddr_in (tile_raddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (row_we),
                .ren_in   (row_re),
                .waddr_in (tile_waddr),
                .raddr_in (tile_raddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // padding bits of the last tile column are never read
    logic [COLS*TILE_WIDTH-1:0] selected;
    /* verilator lint_on UNUSEDSIGNAL */

    assign selected = row_rdata[read_row_q];
    assign rdata = selected[WIDTH-1:0];
  end

endmodule
