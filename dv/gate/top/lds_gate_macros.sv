// wide enough for every macro word
function automatic logic [255:0] lds_gate_random();
  for (int chunk = 0; chunk < 8; chunk++) begin
    lds_gate_random[chunk*32+:32] = $urandom;
  end
endfunction

module lds_gate_ram_sp #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[WORDS];
  bit scramble = $test$plusargs("ram_hold_scramble");

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // with +ram_hold_scramble the output is only valid in the cycle after a read
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else if (scramble) begin
      rd_out <= WIDTH'(lds_gate_random());
    end
  end

endmodule

module lds_gate_ram_1r1w #(
    parameter  int unsigned WORDS  = 32,
    parameter  int unsigned WIDTH  = 46,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              wclk,
    input  logic              rclk,
    input  logic              wen_in,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[WORDS];
  bit scramble = $test$plusargs("ram_hold_scramble");

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the word written at the same edge returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else if (scramble) begin
      rdata_out <= WIDTH'(lds_gate_random());
    end
  end

endmodule
