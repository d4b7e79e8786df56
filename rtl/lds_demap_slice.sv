module lds_demap_slice
  import lds_pkg::*;
  import lds_back_pkg::*;
(
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            in_valid,
    input  fmt_e                                                            in_fmt,
    input  logic  [DEMAP_SLOTS-1:0]                                         in_pilot,
    input  logic  [       POLS-1:0][DEMAP_SLOTS-1:0]                        in_erase,
    input  cplx_t [       POLS-1:0][DEMAP_SLOTS-1:0]                        in_data,
    input  logic  [       POLS-1:0][    SCALE_W-1:0]                        scale_k_next,
    input  logic  [       POLS-1:0][    SIGMA_MAX:1][MULT_W-1:0]            scale_m_next,
    input  logic  [       POLS-1:0][    SHIFT_W-1:0]                        scale_shift,
    input  logic                                                            blank_next,
    output logic  [       POLS-1:0][DEMAP_SLOTS-1:0][ LLR_N-1:0][LLR_W-1:0] out_llr,
    output logic  [DEMAP_SLOTS-1:0]                                         out_pilot,
    output logic  [       POLS-1:0][DEMAP_SLOTS-1:0]                        out_erase,
    output logic  [       POLS-1:0][DEMAP_SLOTS-1:0]                        out_clip,
    output logic  [       POLS-1:0][DEMAP_SLOTS-1:0][    SQ_W:0]            evm_err,
    output logic  [       POLS-1:0][DEMAP_SLOTS-1:0][    SQ_W:0]            evm_ref
);

  /*verilator no_inline_module*/

  localparam int unsigned DIMS = 2;
  localparam int unsigned DATA_DELAY = DEMAP_DATA_DELAY;
  localparam int unsigned OUT_STAGE = DEMAP_DATA_DELAY + DEMAP_LLR_STAGES;

  // valid chain, one copy per slice
  logic [OUT_STAGE-1:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[OUT_STAGE-2:1], in_valid};
    end
  end

  // data and slot flags
  // Stage 1 is loaded in every cycle and read only under its valid bit, so that the input valid
  // of the unit drives one flop per slice and no data enables.
  cplx_t [POLS-1:0][DEMAP_SLOTS-1:0] data_q[1:DATA_DELAY];
  fmt_e fmt_q[1:DATA_DELAY];
  logic [DEMAP_SLOTS-1:0] pilot_q[1:OUT_STAGE];
  logic [POLS-1:0][DEMAP_SLOTS-1:0] erase_q[1:OUT_STAGE];

  always_ff @(posedge clk) begin
    data_q[1]  <= in_data;
    fmt_q[1]   <= in_fmt;
    pilot_q[1] <= in_pilot;
    erase_q[1] <= in_erase;
    for (int unsigned stage = 2; stage <= DATA_DELAY; stage++) begin
      if (valid_q[stage-1]) begin
        data_q[stage] <= data_q[stage-1];
        fmt_q[stage]  <= fmt_q[stage-1];
      end
    end
    for (int unsigned stage = 2; stage <= OUT_STAGE; stage++) begin
      if (valid_q[stage-1]) begin
        pilot_q[stage] <= pilot_q[stage-1];
        erase_q[stage] <= erase_q[stage-1];
      end
    end
  end

  // scale and blanking copies, loaded from their next-cycle values
  logic [POLS-1:0][SCALE_W-1:0] scale_k_q;
  logic [POLS-1:0][SIGMA_MAX:1][MULT_W-1:0] scale_m_q;
  logic blank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_k_q <= '0;
      blank_q   <= 1'b0;
    end else begin
      scale_k_q <= scale_k_next;
      blank_q   <= blank_next;
    end
  end

  always_ff @(posedge clk) begin
    scale_m_q <= scale_m_next;
  end

  // llrs
  logic [POLS-1:0][DEMAP_SLOTS-1:0] llr_zero;
  logic [POLS-1:0][DEMAP_SLOTS-1:0][LLR_N-1:0][LLR_W-1:0] llr;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      llr_zero[pol] = pilot_q[DATA_DELAY] | erase_q[DATA_DELAY][pol];
    end
  end

  lds_demap_llr u_llr (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_q[DATA_DELAY]),
      .in_fmt     (fmt_q[DATA_DELAY]),
      .in_zero    (llr_zero),
      .in_data    (data_q[DATA_DELAY]),
      .scale_k    (scale_k_q),
      .scale_m    (scale_m_q),
      .scale_shift(scale_shift),
      .out_llr    (llr),
      .out_clip   (out_clip)
  );

  always_comb begin
    out_llr   = blank_q ? '0 : llr;
    out_pilot = pilot_q[OUT_STAGE];
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      out_erase[pol] = erase_q[OUT_STAGE][pol] | {DEMAP_SLOTS{blank_q}};
    end
  end

  // decisions and errors for the evm
  logic [POLS-1:0][DEMAP_SLOTS-1:0] slot_data_q;
  logic signed [ERR_W-1:0] slot_err_q[POLS][DEMAP_SLOTS][DIMS];
  logic signed [PQ_W-1:0] slot_ref_q[POLS][DEMAP_SLOTS][DIMS];

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned slot = 0; slot < DEMAP_SLOTS; slot++) begin
          slot_data_q[pol][slot] <= !pilot_q[1][slot] && !erase_q[1][pol][slot];
          for (int unsigned dim = 0; dim < DIMS; dim++) begin
            logic signed [PQ_W-1:0] z;
            logic signed [PQ_W-1:0] decision;
            z = component(data_q[1][pol][slot], dim);
            decision = slice(z, fmt_q[1]);
            slot_err_q[pol][slot][dim] <= ERR_W'(z) - ERR_W'(decision);
            slot_ref_q[pol][slot][dim] <= decision;
          end
        end
      end
    end
  end

  // squares
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned slot = 0; slot < DEMAP_SLOTS; slot++) begin
          if (slot_data_q[pol][slot]) begin
            evm_err[pol][slot] <= square(
                slot_err_q[pol][slot][0]
            ) + square(
                slot_err_q[pol][slot][1]
            );
            evm_ref[pol][slot] <= square(
                ERR_W'(slot_ref_q[pol][slot][0])
            ) + square(
                ERR_W'(slot_ref_q[pol][slot][1])
            );
          end else begin
            evm_err[pol][slot] <= '0;
            evm_ref[pol][slot] <= '0;
          end
        end
      end
    end
  end

endmodule
