`timescale 1ns / 10ps

module lds_demap_slice_gate_tb;
  import lds_pkg::*;
  import lds_back_pkg::*;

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

  // random bits on every input, with the format stepping through all three. Icarus does not
  // take a variable index into the packed arrays, so each input is filled as a flat vector.
  always @(negedge clk) begin
    logic [$bits(data)-1:0] data_bits;
    logic [$bits(scale_m)-1:0] scale_bits;
    case ($unsigned($random(seed)) % 3)
      0: fmt <= FMT_QPSK;
      1: fmt <= FMT_QAM16;
      default: fmt <= FMT_QAM64;
    endcase
    for (int index = 0; index < $bits(data); index++) begin
      data_bits[index] = $random(seed);
    end
    for (int index = 0; index < $bits(scale_m); index++) begin
      scale_bits[index] = $random(seed);
    end
    data <= data_bits;
    scale_m <= scale_bits;
    pilot <= $random(seed);
    erase <= $random(seed);
    scale_k <= $random(seed);
    scale_shift <= $random(seed);
  end

  lds_gate_check #(
      .NAME        ("lane_demap"),
      .FLUSH_W     ($bits(llr) + $bits(out_pilot) + $bits(out_erase) + $bits(clip) + $bits(evm_err) + $bits(evm_ref)),
      .FLUSH_CYCLES(32)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed({llr, out_pilot, out_erase, clip, evm_err, evm_ref})
  );

endmodule
