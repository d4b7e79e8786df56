module lds_delay_line #(
    parameter int unsigned WIDTH     = 8,
    parameter int unsigned DEPTH     = 1,
    parameter int unsigned RAM_DEPTH = 16
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // only the RAM form uses the reset, and a zero-depth line is a wire
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (DEPTH == 0) begin : g_wire
    assign out_data = in_data;
  end else if (DEPTH <= RAM_DEPTH) begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] stage_q;

    always_ff @(posedge clk) begin
      if (enable) begin
        stage_q <= (DEPTH * WIDTH)'({stage_q, in_data});
      end
    end

    assign out_data = stage_q[DEPTH-1];
  end else begin : g_ram
    localparam int unsigned WORDS = DEPTH - 1;
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

    // the read data register is the last stage. a word is read in the same cycle as its slot is
    // rewritten, and the wrapper returns the old word, so WORDS + 1 enabled cycles pass in between.
    logic [ADDR_W-1:0] slot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q <= '0;
      end else if (enable) begin
        slot_q <= (slot_q == ADDR_W'(WORDS - 1)) ? '0 : slot_q + 1'b1;
      end
    end

    lds_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .we   (enable),
        .waddr(slot_q),
        .wdata(in_data),
        .re   (enable),
        .raddr(slot_q),
        .rdata(out_data)
    );
  end

endmodule
