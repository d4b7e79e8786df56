module lds_headphase_lane
  import lds_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [     1:0]              write_table,
    input  logic [POLS-1:0][PHASE_W-1:0] write_phase,
    input  logic                         read_table_next,
    output logic [POLS-1:0][PHASE_W-1:0] head_phase
);

  logic                              read_table_q;
  logic [1:0][POLS-1:0][PHASE_W-1:0] phase_q;

  // table in use, one copy per lane so that no select net spans the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_table_q <= 1'b0;
    end else begin
      read_table_q <= read_table_next;
    end
  end

  for (genvar table_index = 0; table_index < 2; table_index++) begin : g_table
    always_ff @(posedge clk) begin
      if (write_table[table_index]) begin
        phase_q[table_index] <= write_phase;
      end
    end
  end

  assign head_phase = phase_q[read_table_q];

endmodule
