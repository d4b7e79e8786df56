module lds_demap_llr
  import lds_pkg::*;
  import lds_back_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     in_valid,
    input  fmt_e                                                     in_fmt,
    input  logic  [POLS-1:0][DEMAP_SLOTS-1:0]                        in_zero,
    input  cplx_t [POLS-1:0][DEMAP_SLOTS-1:0]                        in_data,
    input  logic  [POLS-1:0][    SCALE_W-1:0]                        scale_k,
    input  logic  [POLS-1:0][    SIGMA_MAX:1][MULT_W-1:0]            scale_m,
    input  logic  [POLS-1:0][    SHIFT_W-1:0]                        scale_shift,
    output logic  [POLS-1:0][DEMAP_SLOTS-1:0][ LLR_N-1:0][LLR_W-1:0] out_llr,
    output logic  [POLS-1:0][DEMAP_SLOTS-1:0]                        out_clip
);

  localparam int unsigned DIMS = 2;
  localparam int unsigned BITS = 3;
  localparam int unsigned P_W = PQ_W + SCALE_W;
  localparam int unsigned T_W = P_W + 1;
  localparam int unsigned Y_W = T_W + 2;
  localparam int unsigned V_W = 8;
  localparam logic signed [V_W:0] LIMIT = (V_W + 1)'(LLR_MAX);

  typedef struct packed {
    logic signed [3:0] delta;
    logic signed [3:0] sigma;
  } metric_t;

  // nearest levels of the two bit values, indexed by format, bit and the number of even grid
  // multiples at or below z. 16-QAM has no third bit, so its row repeats the second.
  // verilog_format: off
  localparam metric_t METRIC_TABLE[3][BITS][8] = '{
      '{
          '{'{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}},
          '{'{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}},
          '{'{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}}
      },
      '{
          '{'{-4'sd2, -4'sd1}, '{-4'sd2, -4'sd1}, '{-4'sd2, -4'sd1}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd2, 4'sd1}, '{-4'sd2, 4'sd1}, '{-4'sd2, 4'sd1}},
          '{'{-4'sd1, -4'sd2}, '{-4'sd1, -4'sd2}, '{-4'sd1, -4'sd2}, '{-4'sd1, -4'sd2}, '{4'sd1, 4'sd2}, '{4'sd1, 4'sd2}, '{4'sd1, 4'sd2}, '{4'sd1, 4'sd2}},
          '{'{-4'sd1, -4'sd2}, '{-4'sd1, -4'sd2}, '{-4'sd1, -4'sd2}, '{-4'sd1, -4'sd2}, '{4'sd1, 4'sd2}, '{4'sd1, 4'sd2}, '{4'sd1, 4'sd2}, '{4'sd1, 4'sd2}}
      },
      '{
          '{'{-4'sd4, -4'sd3}, '{-4'sd3, -4'sd2}, '{-4'sd2, -4'sd1}, '{-4'sd1, 4'sd0}, '{-4'sd1, 4'sd0}, '{-4'sd2, 4'sd1}, '{-4'sd3, 4'sd2}, '{-4'sd4, 4'sd3}},
          '{'{-4'sd2, -4'sd5}, '{-4'sd1, -4'sd4}, '{-4'sd1, -4'sd4}, '{-4'sd2, -4'sd3}, '{4'sd2, 4'sd3}, '{4'sd1, 4'sd4}, '{4'sd1, 4'sd4}, '{4'sd2, 4'sd5}},
          '{'{-4'sd1, -4'sd6}, '{-4'sd1, -4'sd6}, '{4'sd1, -4'sd2}, '{4'sd1, -4'sd2}, '{-4'sd1, 4'sd2}, '{-4'sd1, 4'sd2}, '{4'sd1, 4'sd6}, '{4'sd1, 4'sd6}}
      }
  };
  // verilog_format: on

  function automatic metric_t metric(input logic signed [PQ_W-1:0] z, input fmt_e fmt,
                                     input logic [1:0] index);
    logic [6:0] ge;
    int unsigned grid;
    logic [1:0] table_fmt;
    grid = grid_shift(fmt);
    for (int unsigned level = 0; level < 7; level++) begin
      ge[level] = z >= PQ_W'((2 * int'(level) - 6) <<< grid);
    end
    case (fmt)
      FMT_QPSK:  table_fmt = 0;
      FMT_QAM16: table_fmt = 1;
      default:   table_fmt = 2;
    endcase
    return METRIC_TABLE[table_fmt][index][$countones(ge)];
  endfunction

  logic [4:0] valid_q;
  fmt_e fmt_q[5];
  logic [POLS-1:0][DEMAP_SLOTS-1:0] zero_q[4];
  logic [POLS-1:0][SHIFT_W-1:0] shift_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      fmt_q[0]  <= in_fmt;
      zero_q[0] <= in_zero;
    end
    for (int unsigned stage = 1; stage < 5; stage++) begin
      if (valid_q[stage-1]) begin
        fmt_q[stage] <= fmt_q[stage-1];
      end
    end
    for (int unsigned stage = 1; stage < 4; stage++) begin
      if (valid_q[stage-1]) begin
        zero_q[stage] <= zero_q[stage-1];
      end
    end
    if (valid_q[0]) begin
      shift_q[0] <= scale_shift;
    end
    if (valid_q[1]) begin
      shift_q[1] <= shift_q[0];
    end
  end

  // scale and bit metrics
  logic signed [P_W-1:0] a_product_q[POLS][DEMAP_SLOTS][DIMS];
  metric_t a_metric_q[POLS][DEMAP_SLOTS][DIMS][BITS];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned slot = 0; slot < DEMAP_SLOTS; slot++) begin
          for (int unsigned dim = 0; dim < DIMS; dim++) begin
            logic signed [PQ_W-1:0] z;
            z = component(in_data[pol][slot], dim);
            a_product_q[pol][slot][dim] <= P_W'(z) * P_W'({1'b0, scale_k[pol]});
            for (int unsigned index = 0; index < BITS; index++) begin
              a_metric_q[pol][slot][dim][index] <= metric(z, in_fmt, 2'(index));
            end
          end
        end
      end
    end
  end

  // remove the level midpoint
  logic signed [T_W-1:0] b_term_q[POLS][DEMAP_SLOTS][DIMS][BITS];
  logic signed [3:0] b_delta_q[POLS][DEMAP_SLOTS][DIMS][BITS];

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned slot = 0; slot < DEMAP_SLOTS; slot++) begin
          for (int unsigned dim = 0; dim < DIMS; dim++) begin
            for (int unsigned index = 0; index < BITS; index++) begin
              metric_t m;
              logic signed [T_W-1:0] offset;
              m = a_metric_q[pol][slot][dim][index];
              offset = '0;
              for (int unsigned sigma = 1; sigma <= SIGMA_MAX; sigma++) begin
                if (m.sigma == 4'(sigma)) begin
                  offset = T_W'({1'b0, scale_m[pol][sigma]});
                end else if (m.sigma == -4'(sigma)) begin
                  offset = -T_W'({1'b0, scale_m[pol][sigma]});
                end
              end
              b_term_q[pol][slot][dim][index]  <= T_W'(a_product_q[pol][slot][dim]) - offset;
              b_delta_q[pol][slot][dim][index] <= m.delta;
            end
          end
        end
      end
    end
  end

  // level distance
  logic signed [Y_W-1:0] c_value_q[POLS][DEMAP_SLOTS][DIMS][BITS];

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned slot = 0; slot < DEMAP_SLOTS; slot++) begin
          for (int unsigned dim = 0; dim < DIMS; dim++) begin
            for (int unsigned index = 0; index < BITS; index++) begin
              logic signed [Y_W-1:0] term;
              logic signed [Y_W-1:0] scaled;
              logic signed [3:0] delta;
              term  = Y_W'(b_term_q[pol][slot][dim][index]);
              delta = b_delta_q[pol][slot][dim][index];
              case ((delta < 0) ? -delta : delta)
                4'sd2:   scaled = term <<< 1;
                4'sd3:   scaled = term + (term <<< 1);
                4'sd4:   scaled = term <<< 2;
                default: scaled = term;
              endcase
              c_value_q[pol][slot][dim][index] <= (delta < 0) ? -scaled : scaled;
            end
          end
        end
      end
    end
  end

  // shift to one fraction bit, saturated to a width that still shows clipping
  logic signed [V_W-1:0] d_value_q[POLS][DEMAP_SLOTS][DIMS][BITS];

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned slot = 0; slot < DEMAP_SLOTS; slot++) begin
          for (int unsigned dim = 0; dim < DIMS; dim++) begin
            for (int unsigned index = 0; index < BITS; index++) begin
              logic signed [Y_W-1:0] shifted;
              shifted = c_value_q[pol][slot][dim][index] >>> (shift_q[1][pol] - 1'b1);
              if (shifted > Y_W'(2 ** (V_W - 1) - 1)) begin
                d_value_q[pol][slot][dim][index] <= V_W'(2 ** (V_W - 1) - 1);
              end else if (shifted < -Y_W'(2 ** (V_W - 1))) begin
                d_value_q[pol][slot][dim][index] <= V_W'(-(2 ** (V_W - 1)));
              end else begin
                d_value_q[pol][slot][dim][index] <= V_W'(shifted);
              end
            end
          end
        end
      end
    end
  end

  // round, clip and place in the label fields
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned slot = 0; slot < DEMAP_SLOTS; slot++) begin
          logic clipped;
          clipped = 1'b0;
          for (int unsigned field = 0; field < LLR_N; field++) begin
            int unsigned bits;
            logic signed [V_W:0] rounded;
            logic used;
            bits = bits_per_dim(fmt_q[3]);
            used = 1'b0;
            rounded = '0;
            if (field < bits) begin
              rounded = ((V_W + 1)'(d_value_q[pol][slot][0][field]) + (V_W + 1)'(1)) >>> 1;
              used = 1'b1;
            end else if (field < 2 * bits) begin
              rounded = ((V_W + 1)'(d_value_q[pol][slot][1][field-bits]) + (V_W + 1)'(1)) >>> 1;
              used = 1'b1;
            end
            if (zero_q[3][pol][slot] || !used) begin
              out_llr[pol][slot][field] <= '0;
            end else if (rounded > LIMIT) begin
              out_llr[pol][slot][field] <= LLR_W'(LIMIT);
              clipped = 1'b1;
            end else if (rounded < -LIMIT) begin
              out_llr[pol][slot][field] <= LLR_W'(-LIMIT);
              clipped = 1'b1;
            end else begin
              out_llr[pol][slot][field] <= LLR_W'(rounded);
            end
          end
          out_clip[pol][slot] <= clipped;
        end
      end
    end
  end

endmodule
