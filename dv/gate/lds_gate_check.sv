`timescale 1ns / 10ps

module lds_gate_check #(
    parameter string NAME = "",
    parameter int unsigned CONTROL_W = 1,
    parameter int unsigned FLUSH_W = 1,
    parameter int unsigned FLUSH_CYCLES = 0
) (
    output logic                 clk,
    output logic                 rst_n,
    input  logic [CONTROL_W-1:0] control,
    input  logic [  FLUSH_W-1:0] flushed
);

  localparam realtime HALF_PERIOD = 1.25ns;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 8;

  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = !clk;
  end

  task automatic check(input string what, input logic unknown, input int unsigned cycle);
    if (unknown) begin
      $display("FAIL gate/%s %s unknown in cycle %0d after reset", NAME, what, cycle);
      errors++;
    end
  endtask

  // flops start unknown and every input but the clock and reset stays low. control outputs
  // must be known from the last cycle of reset on, and outputs without reset must be known
  // once FLUSH_CYCLES of low inputs have passed through them.
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD / 2);
    check("control", $isunknown(control), 0);

    // reset is released between clock edges
    rst_n = 1'b1;
    for (int unsigned cycle = 1; cycle <= FLUSH_CYCLES + CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(HALF_PERIOD / 2);
      check("control", $isunknown(control), cycle);
      if (cycle > FLUSH_CYCLES) begin
        check("flushed", $isunknown(flushed), cycle);
      end
    end

    if (errors == 0) begin
      $display("PASS gate/%s", NAME);
    end
    $finish;
  end

endmodule
