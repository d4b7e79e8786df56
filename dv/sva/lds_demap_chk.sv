module lds_demap_chk
  import lds_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input out_t                              skew_demap_out,
    input sf_hdr_t                           skew_demap_hdr,
    input logic                              m_axis_tvalid,
    input logic    [2*LANES*LLR_N*LLR_W-1:0] m_axis_tdata,
    input logic    [          2*LANES*2-1:0] m_axis_tuser,
    input logic                              m_axis_tlast,
    input logic                              demap_mon_sf_out,
    input logic                              sof_in,
    input logic    [               POLS-1:0] scale_busy,
    input logic    [               POLS-1:0] scale_done,
    input logic    [               POLS-1:0] est_busy,
    input logic                              pilot_valid,
    input logic    [              LANES-1:0] pilot_flag
);

  localparam int unsigned SCALE_READY = 8;

  // superframe length and format at the output
  logic [BEAT_W:0] in_length_q;
  fmt_e in_fmt_q;
  logic [BEAT_W:0] out_length_q;
  fmt_e out_fmt_q;
  logic in_blank_q;
  logic out_blank_q;
  logic [BEAT_W:0] out_count_q;
  logic out_open_q;
  logic [SCALE_READY-1:0] sof_late_q;
  logic in_valid_q;
  logic [LANES-1:0] in_pilot_q;
  logic [BEAT_W:0] out_length;
  fmt_e out_fmt;
  logic out_blank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_length_q <= '0;
      in_fmt_q <= FMT_QPSK;
      out_length_q <= '0;
      out_fmt_q <= FMT_QPSK;
      in_blank_q <= 1'b0;
      out_blank_q <= 1'b0;
      out_count_q <= '0;
      out_open_q <= 1'b0;
      sof_late_q <= '0;
      in_valid_q <= 1'b0;
      in_pilot_q <= '0;
    end else begin
      sof_late_q <= {sof_late_q[SCALE_READY-2:0], sof_in};
      in_valid_q <= skew_demap_out.valid;
      in_pilot_q <= skew_demap_out.pilot;
      if (sof_in) begin
        in_length_q <= skew_demap_hdr.cfg.s_half ? (BEAT_W + 1)'(S_MAX / 2) : (BEAT_W + 1)'(S_MAX);
        in_fmt_q <= skew_demap_hdr.cfg.fmt;
        in_blank_q <= skew_demap_hdr.first_after_lock;
      end
      if (m_axis_tvalid) begin
        if (!out_open_q) begin
          out_length_q <= in_length_q;
          out_fmt_q <= in_fmt_q;
          out_blank_q <= in_blank_q;
        end
        out_open_q  <= !m_axis_tlast;
        out_count_q <= m_axis_tlast ? '0 : out_count_q + 1'b1;
      end
    end
  end

  assign out_length = out_open_q ? out_length_q : in_length_q;
  assign out_fmt = out_open_q ? out_fmt_q : in_fmt_q;
  assign out_blank = out_open_q ? out_blank_q : in_blank_q;

  // zero fields of pilot, erased and unused slots, and the symmetric range
  logic [2*LANES-1:0] slot_bad;

  always_comb begin
    int unsigned used;
    case (out_fmt)
      FMT_QAM16: used = 4;
      FMT_QAM64: used = 6;
      default:   used = 2;
    endcase
    for (int unsigned slot = 0; slot < 2 * LANES; slot++) begin
      logic [LLR_N*LLR_W-1:0] word;
      word = m_axis_tdata[LLR_N*LLR_W*slot+:LLR_N*LLR_W];
      slot_bad[slot] = 1'b0;
      if (m_axis_tuser[2*slot] || m_axis_tuser[2*slot+1]) begin
        slot_bad[slot] = word != '0;
      end
      for (int unsigned field = 0; field < LLR_N; field++) begin
        if (field >= used && word[LLR_W*field+:LLR_W] != '0) slot_bad[slot] = 1'b1;
        if (word[LLR_W*field+:LLR_W] == {1'b1, {(LLR_W - 1) {1'b0}}}) slot_bad[slot] = 1'b1;
      end
    end
  end

  llr_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> slot_bad == '0);
  last_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tlast |-> m_axis_tvalid);
  last_after_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> (m_axis_tlast == (out_count_q + 1'b1 == out_length)));
  first_after_lock_blank :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && out_blank |-> m_axis_tdata == '0 && (m_axis_tuser & {2 * LANES{2'b10}}) == {2 * LANES{2'b10}});
  sf_out_is_last :
  assert property (@(posedge clk) disable iff (!rst_n) demap_mon_sf_out == m_axis_tlast);

  // scale ready exactly when the first beat meets the multipliers
  scale_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) sof_late_q[SCALE_READY-1] |-> &scale_done);
  scale_only_then :
  assert property (@(posedge clk) disable iff (!rst_n) |scale_done |-> sof_late_q[SCALE_READY-1]);
  scale_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) sof_in |-> scale_busy == '0);
  estimate_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) sof_in |-> est_busy == '0);

  // pilot positions agree with the reference
  pilot_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid_q |-> pilot_valid && pilot_flag == in_pilot_q);

endmodule

bind lds_demap lds_demap_chk u_lds_demap_chk (.*);
