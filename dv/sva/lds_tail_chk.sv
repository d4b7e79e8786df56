module lds_tail_chk #(
    parameter int unsigned DEPTH = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       pop,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  a_tail_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && !pop && count == DEPTH));

  a_tail_empty_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && count == '0));

  a_tail_count :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

endmodule

// one pending tail status per written superframe
bind lds_xpose_in lds_tail_chk #(
    .DEPTH(1)
) u_tail_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (complete),
    .pop  (tail_issue),
    .count(tail_pend_q)
);

bind lds_xpose_out lds_tail_chk #(
    .DEPTH(lds_pkg::TAIL_DEPTH)
) u_tail_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (tail_push),
    .pop  (tail_pop),
    .count(tail_count_q)
);

// a tail status without a miss is written with the head phase of its own sof
module lds_tail_head_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic miss,
    input logic head_valid
);

  a_tail_head_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && !miss && !head_valid));

endmodule

bind lds_xpose_out lds_tail_head_chk u_tail_head_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (tail_push),
    .miss      (tail_delay_q[HEAD_DELAY-1].miss),
    .head_valid(pll_xout_head.valid)
);
