module lds_delay #(
    parameter int unsigned W = 1,
    parameter int unsigned DEPTH = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // a zero-depth delay is a wire
    input  logic         clk,
    input  logic         rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         in_valid,
    input  logic [W-1:0] in_data,
    output logic         out_valid,
    output logic [W-1:0] out_data
);

  if (DEPTH == 0) begin : g_wire
    assign out_valid = in_valid;
    assign out_data  = in_data;
  end else begin : g_stage
    logic [DEPTH-1:0] valid_q;
    logic [W-1:0] data_q[DEPTH];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= DEPTH'({valid_q, in_valid});
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid) begin
        data_q[0] <= in_data;
      end
      for (int unsigned stage = 1; stage < DEPTH; stage++) begin
        if (valid_q[stage-1]) begin
          data_q[stage] <= data_q[stage-1];
        end
      end
    end

    assign out_valid = valid_q[DEPTH-1];
    assign out_data  = data_q[DEPTH-1];
  end

endmodule
