module lds_demap_scale
  import lds_pkg::*;
  import lds_back_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start,
    input  fmt_e                                        start_fmt,
    input  logic [        7:0]                          start_llr_scale,
    input  logic [NOISE_W-1:0]                          start_noise_default,
    input  logic                                        start_first_after_lock,
    input  logic [   POLS-1:0]                          est_valid,
    input  logic [   POLS-1:0][NOISE_W-1:0]             est,
    output logic [   POLS-1:0][NOISE_W-1:0]             noise_used,
    output logic [   POLS-1:0][SCALE_W-1:0]             scale_k_next,
    output logic [   POLS-1:0][SIGMA_MAX:1][MULT_W-1:0] scale_m_next,
    output logic [   POLS-1:0][SHIFT_W-1:0]             scale_shift,
    output logic [   POLS-1:0]                          scale_busy,
    output logic [   POLS-1:0]                          scale_done
);

  function automatic logic [3:0] top_one(input logic [NOISE_W-1:0] value);
    logic [3:0] index;
    index = '0;
    for (int unsigned bit_index = 0; bit_index < NOISE_W; bit_index++) begin
      if (value[bit_index]) index = 4'(bit_index);
    end
    return index;
  endfunction

  // noise variance in use, chosen at the sof beat
  logic [POLS-1:0][NOISE_W-1:0] noise_used_q;
  logic [POLS-1:0][NOISE_W-1:0] norm_den_q;
  logic [POLS-1:0][NOISE_W-1:0] norm_rem_q;
  logic [POLS-1:0][SHIFT_W-1:0] norm_shift_q;
  logic scale_start_q;
  fmt_e scale_fmt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_start_q <= 1'b0;
    end else begin
      scale_start_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      logic [7:0] scale;
      logic [2:0] scale_top;
      scale = start_llr_scale;
      scale_top = '0;
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        if (scale[bit_index]) scale_top = 3'(bit_index);
      end
      scale_fmt_q <= start_fmt;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        logic [NOISE_W-1:0] noise;
        logic [3:0] noise_top;
        if (est_valid[pol] && !start_first_after_lock) begin
          noise = est[pol];
        end else if (start_noise_default < NOISE_W'(NOISE_MIN)) begin
          noise = NOISE_W'(NOISE_MIN);
        end else begin
          noise = start_noise_default;
        end
        noise_top = top_one(noise);
        noise_used_q[pol] <= noise;
        norm_den_q[pol]   <= noise << (4'(NOISE_W - 1) - noise_top);
        norm_rem_q[pol]   <= NOISE_W'({scale << (3'd7 - scale_top), 6'd0});
        if (scale == '0) begin
          norm_shift_q[pol] <= SHIFT_W'(15);
        end else begin
          norm_shift_q[pol] <= SHIFT_W'(noise_top) - SHIFT_W'(scale_top) + SHIFT_W'(15);
        end
      end
    end
  end

  assign noise_used = noise_used_q;

  // scale per polarization
  // The llr slices keep their own copies of k and m, loaded from the next-cycle values every
  // cycle, so only those are output.
  logic [POLS-1:0][SIGMA_MAX:1][MULT_W-1:0] scale_m_q;
  logic [POLS-1:0][SHIFT_W-1:0] scale_shift_q;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_scale
    /* verilator lint_off UNUSEDSIGNAL */
    // the top quotient bit is always zero because l_n 2^7 < n_n
    logic [  SCALE_W:0] quotient;
    logic [  SCALE_W:0] quotient_next;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SCALE_W-1:0] scale_k;

    lds_recip #(
        .DEN_W(NOISE_W),
        .QUO_W(SCALE_W + 1)
    ) u_recip (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (scale_start_q),
        .start_rem    (norm_rem_q[pol]),
        .start_low    ('0),
        .start_den    (norm_den_q[pol]),
        .busy         (scale_busy[pol]),
        .done         (scale_done[pol]),
        .quotient     (quotient),
        .quotient_next(quotient_next)
    );

    assign scale_k = quotient[SCALE_W-1:0];
    assign scale_k_next[pol] = quotient_next[SCALE_W-1:0];

    always_comb begin
      scale_m_next[pol] = scale_m_q[pol];
      if (scale_done[pol]) begin
        for (int unsigned sigma = 1; sigma <= SIGMA_MAX; sigma++) begin
          scale_m_next[pol][sigma] = (MULT_W'(sigma) * MULT_W'(scale_k)) << grid_shift(scale_fmt_q);
        end
      end
    end

    always_ff @(posedge clk) begin
      scale_m_q[pol] <= scale_m_next[pol];
      if (scale_done[pol]) begin
        scale_shift_q[pol] <= norm_shift_q[pol] - SHIFT_W'(grid_shift(scale_fmt_q)) - SHIFT_W'(2);
      end
    end
  end

  assign scale_shift = scale_shift_q;

endmodule
