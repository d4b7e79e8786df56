module lds_xpose_side
  import lds_pkg::*;
#(
    localparam int unsigned CUT_W = SEG_W + 1,
    localparam int unsigned ROW_W = POLS * SEG_MAX * 3 + POLS * CUT_W,
    localparam int unsigned BUFS  = 2
) (
    input  logic                        clk,
    input  logic                        write_valid,
    input  logic                        write_buf,
    input  logic                        write_last,
    input  logic [SEG_W-1:0]            write_seg,
    input  logic [ POLS-1:0][      1:0] write_turn,
    input  logic [ POLS-1:0]            write_erase,
    input  logic [ POLS-1:0][CUT_W-1:0] write_cut,
    input  logic [ BUFS-1:0][CUT_W-1:0] segments,
    output logic [ BUFS-1:0][ROW_W-1:0] row,
    output logic [ BUFS-1:0]            clean
);

  typedef struct packed {
    logic [POLS-1:0][SEG_MAX-1:0][1:0] turn;
    logic [POLS-1:0][SEG_MAX-1:0] erase;
    logic [POLS-1:0][CUT_W-1:0] cut;
  } side_row_t;

  for (genvar buf_index = 0; buf_index < BUFS; buf_index++) begin : g_buf
    logic write_here;
    logic dirty;
    side_row_t row_q;
    logic clean_q;

    assign write_here = write_valid && (write_buf == 1'(buf_index));

    always_ff @(posedge clk) begin
      if (write_here) begin
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          row_q.turn[pol][write_seg]  <= write_turn[pol];
          row_q.erase[pol][write_seg] <= write_erase[pol];
          if (write_last) begin
            row_q.cut[pol] <= write_cut[pol];
          end
        end
      end
    end

    // lane whose pilots all passed with one turn
    always_comb begin
      dirty = 1'b0;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        dirty |= write_erase[pol] || (write_last && write_cut[pol] < segments[buf_index]);
      end
    end

    always_ff @(posedge clk) begin
      if (write_here) begin
        clean_q <= (write_seg == '0 || clean_q) && !dirty;
      end
    end

    assign row[buf_index]   = row_q;
    assign clean[buf_index] = clean_q;
  end

endmodule
