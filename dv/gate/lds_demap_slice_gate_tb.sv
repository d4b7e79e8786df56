`timescale 1ns / 10ps

module lds_demap_slice_gate_tb;
  import lds_pkg::*;
  import lds_back_pkg::*;

  localparam int SYMBOL_MAX = 128;

  logic clk;
  logic rst_n;
  int seed;
  fmt_e fmt;
  logic [DEMAP_SLOTS-1:0] pilot;
  logic [POLS-1:0][DEMAP_SLOTS-1:0] erase;
  cplx_t [POLS-1:0][DEMAP_SLOTS-1:0] data;
  logic [POLS-1:0][SCALE_W-1:0] scale_k;
  logic [POLS-1:0][SIGMA_MAX:1][MULT_W-1:0] scale_m;
  logic [POLS-1:0][SHIFT_W-1:0] scale_shift;
  logic [POLS-1:0][DEMAP_SLOTS-1:0][LLR_N-1:0][LLR_W-1:0] llr;
  logic [DEMAP_SLOTS-1:0] out_pilot;
  logic [POLS-1:0][DEMAP_SLOTS-1:0] out_erase;
  logic [POLS-1:0][DEMAP_SLOTS-1:0] clip;
  logic [POLS-1:0][DEMAP_SLOTS-1:0][SQ_W:0] evm_err;
  logic [POLS-1:0][DEMAP_SLOTS-1:0][SQ_W:0] evm_ref;

  // The slice has no reset on its data path and no output that is read without the valid of
  // lds_demap. Its input valid is held high and every input changes in every cycle, so every
  // output must flush.
  lds_demap_slice u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (1'b1),
      .in_fmt      (fmt),
      .in_pilot    (pilot),
      .in_erase    (erase),
      .in_data     (data),
      .scale_k_next(scale_k),
      .scale_m_next(scale_m),
      .scale_shift (scale_shift),
      .blank_next  (1'b0),
      .out_llr     (llr),
      .out_pilot   (out_pilot),
      .out_erase   (out_erase),
      .out_clip    (clip),
      .evm_err     (evm_err),
      .evm_ref     (evm_ref)
  );

  initial begin
    seed = 1;
  end

  // random symbols, flags and scales, with the format stepping through all three
  always @(negedge clk) begin
    case ($unsigned($random(seed)) % 3)
      0: fmt <= FMT_QPSK;
      1: fmt <= FMT_QAM16;
      default: fmt <= FMT_QAM64;
    endcase
    for (int slot = 0; slot < DEMAP_SLOTS; slot++) begin
      pilot[slot] <= $random(seed) % 8 == 0;
      for (int pol = 0; pol < POLS; pol++) begin
        erase[pol][slot] <= $random(seed) % 8 == 0;
        data[pol][slot].i <= PQ_W'($random(seed) % SYMBOL_MAX);
        data[pol][slot].q <= PQ_W'($random(seed) % SYMBOL_MAX);
      end
    end
    for (int pol = 0; pol < POLS; pol++) begin
      scale_k[pol] <= SCALE_W'($random(seed));
      scale_shift[pol] <= SHIFT_W'($unsigned($random(seed)) % 16);
      for (int sigma = 1; sigma <= SIGMA_MAX; sigma++) begin
        scale_m[pol][sigma] <= MULT_W'($random(seed));
      end
    end
  end

  lds_gate_check #(
      .NAME        ("lane_demap"),
      .FLUSH_W     ($bits(llr) + DEMAP_SLOTS + 3 * POLS * DEMAP_SLOTS + $bits(evm_err) + $bits(evm_ref)),
      .FLUSH_CYCLES(32)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed({llr, out_pilot, out_erase, clip, evm_err, evm_ref})
  );

endmodule
