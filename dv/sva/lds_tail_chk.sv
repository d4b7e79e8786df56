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

// the miss count of a superframe ends no later than the output stage of its first beat
module lds_miss_count_chk (
    input logic clk,
    input logic rst_n,
    input logic count_start,
    input logic count_done,
    input logic count_buf,
    input logic read_sof,
    input logic read_buf
);

  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (count_start || count_done) begin
      busy_q <= count_start;
    end
  end

  a_miss_count_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_sof && count_buf == read_buf && (count_start || (busy_q && !count_done))));

endmodule

bind lds_xpose_out lds_miss_count_chk u_miss_count_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .count_start(count_start_q),
    .count_done (count_done),
    .count_buf  (count_buf_q),
    .read_sof   (ctl_o4.valid && ctl_o4.sof),
    .read_buf   (ctl_o4.buf_id)
);
