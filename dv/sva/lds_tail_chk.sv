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

// a tail status without a miss is written after the head phase of its own sof, and no later one
module lds_tail_head_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic miss,
    input logic head_valid
);

  logic seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (push || head_valid) begin
      seen_q <= head_valid;
    end
  end

  a_tail_head_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && !miss && !(seen_q || head_valid)));

endmodule

bind lds_xpose_out lds_tail_head_chk u_tail_head_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (tail_push),
    .miss      (tail_delay_q[HEAD_DELAY-1].miss),
    .head_valid(pll_xout_head.valid)
);

// the miss count of a superframe ends no later than the output stage of its first beat, and a readout takes the
// count of its own superframe
module lds_miss_count_chk #(
    parameter int unsigned LIMIT = 2,
    parameter int unsigned SUM_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tag_write,
    input logic             side_last,
    input logic             write_buf,
    input logic             count_start,
    input logic             count_done,
    input logic             count_buf,
    input logic [SUM_W-1:0] count_sum,
    input logic             count_confirmed,
    input logic             read_sof,
    input logic             read_buf
);

  logic busy_q;
  logic last_buf_q;
  logic [1:0] counted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (count_start || count_done) begin
      busy_q <= count_start;
    end
  end

  // buffer of the last side write, and whether its superframe has been counted since its tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_buf_q <= 1'b0;
      counted_q  <= '0;
    end else begin
      if (side_last) begin
        last_buf_q <= write_buf;
      end
      for (int unsigned buf_index = 0; buf_index < 2; buf_index++) begin
        if (tag_write && write_buf == 1'(buf_index)) begin
          counted_q[buf_index] <= 1'b0;
        end else if (count_done && last_buf_q == 1'(buf_index)) begin
          counted_q[buf_index] <= 1'b1;
        end
      end
    end
  end

  a_miss_count_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_sof && count_buf == read_buf && (count_start || (busy_q && !count_done))));

  a_miss_count_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) !(count_done && count_buf != last_buf_q));

  a_miss_count_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_sof && !counted_q[read_buf] && !(count_done && last_buf_q == read_buf)));

  miss_count_at_limit: cover property (@(posedge clk) disable iff (!rst_n)
    count_done && count_sum >= SUM_W'(LIMIT));
  miss_count_one_short: cover property (@(posedge clk) disable iff (!rst_n)
    count_done && count_sum == SUM_W'(LIMIT - 1));
  miss_count_confirmed: cover property (@(posedge clk) disable iff (!rst_n) count_start && count_confirmed);

endmodule

bind lds_xpose_out lds_miss_count_chk #(
    .LIMIT(MISS_LIMIT),
    .SUM_W(MISS_W)
) u_miss_count_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tag_write      (lane_in && slip_xout_ctl.first),
    .side_last      (slip_xout_side.valid && slip_xout_side.last),
    .write_buf      (write_buf),
    .count_start    (count_start_q),
    .count_done     (count_done),
    .count_buf      (count_buf_q),
    .count_sum      (count_sum),
    .count_confirmed(|(held_q[count_buf_q].sb_miss & clean[count_buf_q]) &&
                     int'(held_q[count_buf_q].segments) >= int'(CONFIRM_SEGMENTS)),
    .read_sof       (ctl_o4.valid && ctl_o4.sof),
    .read_buf       (ctl_o4.buf_id)
);
