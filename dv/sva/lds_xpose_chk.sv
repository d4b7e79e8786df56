module lds_xpose_chk
  import lds_pkg::*;
#(
    parameter int unsigned WRITE_DELAY = 2,
    parameter int unsigned READ_DELAY = 1,
    parameter bit SIDE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic fill_done,
    input logic fill_buf,
    input logic read_start,
    input logic read_last,
    input logic read_buf,
    input logic read_s_half,
    input p_sel_e read_p_sel,
    input logic [1:0] port_we,
    input logic [1:0] port_re,
    input logic side_valid,
    input logic side_buf,
    input logic [SEG_W-1:0] side_seg,
    input logic side_clear,
    input logic side_clear_buf,
    input logic load_carried,
    input logic head_forgiven
);

  localparam int unsigned BUFS = 2;

  // events moved to the RAM port cycle
  logic [WRITE_DELAY:0] done_d;
  logic [WRITE_DELAY:0] done_buf_d;
  logic [READ_DELAY:0] start_d;
  logic [READ_DELAY:0] last_d;
  logic [READ_DELAY:0] read_buf_d;
  logic [READ_DELAY:0][SEG_MAX-1:0] need_d;
  logic [SEG_MAX-1:0] need;

  logic done_port;
  logic start_port;
  logic last_port;
  logic done_port_buf;
  logic read_port_buf;

  logic [BUFS-1:0] owned_q;
  logic [BUFS-1:0] started_q;
  logic run_q;
  logic [BUFS-1:0][SEG_MAX-1:0] side_mask_q;

  // segments of the superframe being read
  always_comb begin
    int unsigned segments;
    case (read_p_sel)
      PSEL_64:  segments = s_len(read_s_half) >> 6;
      PSEL_128: segments = s_len(read_s_half) >> 7;
      default:  segments = s_len(read_s_half) >> 5;
    endcase
    for (int unsigned seg = 0; seg < SEG_MAX; seg++) begin
      need[seg] = (seg < segments) || (seg == 0);
    end
  end

  assign done_d[0] = fill_done;
  assign done_buf_d[0] = fill_buf;
  assign start_d[0] = read_start;
  assign last_d[0] = read_last;
  assign read_buf_d[0] = read_buf;
  assign need_d[0] = need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_d[WRITE_DELAY:1] <= '0;
      done_buf_d[WRITE_DELAY:1] <= '0;
      start_d[READ_DELAY:1] <= '0;
      last_d[READ_DELAY:1] <= '0;
      read_buf_d[READ_DELAY:1] <= '0;
      need_d[READ_DELAY:1] <= '0;
    end else begin
      done_d[WRITE_DELAY:1] <= done_d[WRITE_DELAY-1:0];
      done_buf_d[WRITE_DELAY:1] <= done_buf_d[WRITE_DELAY-1:0];
      start_d[READ_DELAY:1] <= start_d[READ_DELAY-1:0];
      last_d[READ_DELAY:1] <= last_d[READ_DELAY-1:0];
      read_buf_d[READ_DELAY:1] <= read_buf_d[READ_DELAY-1:0];
      need_d[READ_DELAY:1] <= need_d[READ_DELAY-1:0];
    end
  end

  assign done_port = done_d[WRITE_DELAY];
  assign done_port_buf = done_buf_d[WRITE_DELAY];
  assign start_port = start_d[READ_DELAY];
  assign last_port = last_d[READ_DELAY];
  assign read_port_buf = read_buf_d[READ_DELAY];

  // ownership by the reader, from the last write landing to the last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      started_q <= '0;
      run_q <= 1'b0;
    end else begin
      for (int unsigned buf_index = 0; buf_index < BUFS; buf_index++) begin
        if (done_port && done_port_buf == 1'(buf_index)) begin
          owned_q[buf_index] <= 1'b1;
        end else if (last_port && read_port_buf == 1'(buf_index)) begin
          owned_q[buf_index] <= 1'b0;
        end
        if (start_port && read_port_buf == 1'(buf_index)) begin
          started_q[buf_index] <= 1'b1;
        end else if (last_port && read_port_buf == 1'(buf_index)) begin
          started_q[buf_index] <= 1'b0;
        end
      end
      if (read_start) begin
        run_q <= 1'b1;
      end else if (read_last) begin
        run_q <= 1'b0;
      end
    end
  end

  // side table segments written since the lanes started the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_mask_q <= '0;
    end else begin
      for (int unsigned buf_index = 0; buf_index < BUFS; buf_index++) begin
        logic [SEG_MAX-1:0] mask;
        mask = (side_clear && side_clear_buf == 1'(buf_index)) ? '0 : side_mask_q[buf_index];
        if (side_valid && side_buf == 1'(buf_index)) begin
          mask[side_seg] = 1'b1;
        end
        side_mask_q[buf_index] <= mask;
      end
    end
  end

  a_run_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_start && run_q && !read_last));

  for (genvar buf_index = 0; buf_index < BUFS; buf_index++) begin : g_buf
    logic done_here;
    logic start_here;
    logic last_here;

    assign done_here  = done_port && (done_port_buf == 1'(buf_index));
    assign start_here = start_port && (read_port_buf == 1'(buf_index));
    assign last_here  = last_port && (read_port_buf == 1'(buf_index));

    a_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n) !(port_we[buf_index] && owned_q[buf_index]));

    a_read_unowned :
    assert property (@(posedge clk) disable iff (!rst_n) !(port_re[buf_index] && !owned_q[buf_index]));

    a_read_outside_run :
    assert property (@(posedge clk) disable iff (!rst_n) !(port_re[buf_index] && !started_q[buf_index] && !start_here));

    a_done_owned :
    assert property (@(posedge clk) disable iff (!rst_n) !(done_here && owned_q[buf_index]));

    a_start_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(start_here && (!owned_q[buf_index] || started_q[buf_index])));

    a_start_on_time :
    assert property (@(posedge clk) disable iff (!rst_n) !(owned_q[buf_index] && !started_q[buf_index] && !start_here));

    if (SIDE) begin : g_side
      // the side table is read in the port cycle, so a write with the last read is still in time
      a_side_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(side_valid && side_buf == 1'(buf_index) && owned_q[buf_index] && !last_here));

      a_side_complete :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(start_here && ((side_mask_q[buf_index] & need_d[READ_DELAY]) != need_d[READ_DELAY])));
    end
  end

  // one instance sees each, the other ties it low
  load_carried_past_drop: cover property (@(posedge clk) disable iff (!rst_n) load_carried);
  head_miss_forgiven: cover property (@(posedge clk) disable iff (!rst_n) head_forgiven);

endmodule

bind lds_xpose_in lds_xpose_chk #(
    .WRITE_DELAY(2),
    .READ_DELAY (1),
    .SIDE       (1'b0)
) u_xpose_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fill_done     (complete),
    .fill_buf      (write_buf),
    .read_start    (rd_act_q && rd_j_q == '0),
    .read_last     (rd_last),
    .read_buf      (rd_buf_q),
    .read_s_half   (rd_s_half_q),
    .read_p_sel    (lds_pkg::PSEL_32),
    .port_we       (bank_we),
    .port_re       (bank_re),
    .side_valid    (1'b0),
    .side_buf      (1'b0),
    .side_seg      ('0),
    .side_clear    (1'b0),
    .side_clear_buf(1'b0),
    .load_carried  (sof_in && !accept && (iq_load_held || skew_load_held ||
        foe_xin_hdr.cfg.iq_load || foe_xin_hdr.cfg.skew_load)),
    .head_forgiven (1'b0)
);

bind lds_xpose_out lds_xpose_chk #(
    .WRITE_DELAY(1),
    .READ_DELAY (1),
    .SIDE       (1'b1)
) u_xpose_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fill_done     (lane_in && slip_xout_ctl.last),
    .fill_buf      (write_buf),
    .read_start    (ro_act_q && ro_beat_q == '0),
    .read_last     (ro_last),
    .read_buf      (ro_buf_q),
    .read_s_half   (ro_s_half_q),
    .read_p_sel    (held_q[ro_buf_q].hdr.cfg.p_sel),
    .port_we       (bank_we),
    .port_re       (bank_re),
    .side_valid    (slip_xout_side.valid),
    .side_buf      (write_buf),
    .side_seg      (slip_xout_side.seg),
    .side_clear    (lane_in && slip_xout_ctl.first),
    .side_clear_buf(write_buf),
    .load_carried  (1'b0),
    .head_forgiven (ctl_o1.valid && |(held_q[ctl_o1.buf_id].sb_miss & ~head_erase_o1))
);
