module lds_headphase
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // sub-blocks are counted from sof, so the beat number is not needed
    input  head_tap_t                                           foe_pll_tap,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                xin_pll_next_buf,
    input  logic                                                xin_pll_accept,
    input  logic                                                start_buf,
    output logic      [       POLS-1:0][LANES-1:0][PHASE_W-1:0] head_phase,
    output logic      [SF_NUMBER_W-1:0]                         start_number,
    output sof_head_t                                           sof_head
);

  localparam int unsigned PILOT_BITS = 2 * POLS * HEAD_PILOTS;

  typedef struct packed {
    logic write;
    logic table_sel;
    logic [LANE_W-1:0] sub_block;
    logic [PHASE_W-1:0] phase;
    logic signed [FREQ_W-1:0] freq;
  } pilot_tag_t;

  typedef struct packed {
    logic write;
    logic table_sel;
    logic [LANE_W-1:0] sub_block;
    logic [HEAD_PILOTS-1:0][PHASE_W-1:0] offset;
  } product_tag_t;

  typedef struct packed {
    logic write;
    logic table_sel;
    logic [LANE_W-1:0] sub_block;
    logic [POLS-1:0][PHASE_W-1:0] offset;
  } head_tag_t;

  // r a* for one pilot, a given by the sign bits
  function automatic head_pair_t strip(input iq_t sample, input logic sign_i, input logic sign_q);
    logic signed [HEAD_PAIR_W-1:0] x;
    logic signed [HEAD_PAIR_W-1:0] y;
    head_pair_t result;
    x = HEAD_PAIR_W'(sample.i);
    y = HEAD_PAIR_W'(sample.q);
    result.re = (sign_i ? x : -x) + (sign_q ? y : -y);
    result.im = (sign_i ? y : -y) - (sign_q ? x : -x);
    return result;
  endfunction

  function automatic head_pair_t add_pair(input head_pair_t a, input head_pair_t b);
    head_pair_t result;
    result.re = a.re + b.re;
    result.im = a.im + b.im;
    return result;
  endfunction

  logic         [   PILOT_BITS:1]                  pilot_bits;
  logic                                            tap_head;
  logic                                            tap_sof;
  logic                                            table_sel_q;
  logic         [     LANE_W-1:0]                  sub_block_q;
  logic                                            counting_q;
  head_pair_t   [       POLS-1:0][HEAD_PILOTS-1:0] pilot_next;
  logic                                            pilot_valid_q;
  pilot_tag_t                                      pilot_tag_q;
  head_pair_t   [       POLS-1:0][HEAD_PILOTS-1:0] pilot_q;
  logic         [HEAD_PILOTS-1:0][    PHASE_W-1:0] offset_next;
  logic                                            product_valid_q;
  product_tag_t                                    product_tag_q;
  logic signed  [    HEAD_STEP_W-1:0]              step_next;
  head_pair_t   [       POLS-1:0][HEAD_PILOTS-1:0] product_pilot_q;
  logic         [       POLS-1:0][HEAD_PILOTS-1:1] agree;
  logic                                            pair_valid_q;
  head_tag_t                                       pair_tag_q;
  head_pair_t   [       POLS-1:0][            1:0] pair_q;
  head_tag_t                                       tag_pipe_q      [HEAD_CORDIC_LATENCY];
  logic         [       POLS-1:0]                  angle_valid;
  logic         [       POLS-1:0][    PHASE_W-1:0] angle;
  logic         [            1:0]                  table_bind_q;
  logic         [            1:0]                  table_bind_next;
  logic         [SF_NUMBER_W-1:0]                  number_q;
  logic         [SF_NUMBER_W-1:0]                  number_table_q  [                  2];

  assign tap_head = foe_pll_tap.valid && foe_pll_tap.sb_first;
  assign tap_sof  = tap_head && foe_pll_tap.sof;

  // pilot bits, 16 LFSR steps from the sub-block state
  always_comb begin
    logic [LFSR_W-1:0] state;
    state = foe_pll_tap.sb_lfsr;
    for (int unsigned n = 1; n <= PILOT_BITS; n++) begin
      state = lfsr_next(state);
      pilot_bits[n] = state[0];
    end
  end

  // sub-block count and table selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_sel_q <= 1'b0;
      sub_block_q <= '0;
      counting_q  <= 1'b0;
    end else if (tap_head) begin
      if (tap_sof) begin
        table_sel_q <= !table_sel_q;
        sub_block_q <= LANE_W'(1);
        counting_q  <= 1'b1;
      end else begin
        sub_block_q <= sub_block_q + LANE_W'(1);
        if (sub_block_q == LANE_W'(LANES - 1)) begin
          counting_q <= 1'b0;
        end
      end
    end
  end

  // strip the pilots
  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned pilot = 0; pilot < HEAD_PILOTS; pilot++) begin
        pilot_next[pol][pilot] = strip(foe_pll_tap.head[pol][pilot], pilot_bits[4*pilot+2*pol+1],
                                       pilot_bits[4*pilot+2*pol+2]);
      end
    end
  end

  // head offsets and pilot sums
  // The first-order turn and the test would not fit in one 2.5 ns cycle together with the products, so the pair
  // blocks register the products, and the offsets and pilot sums for every first pilot are formed beside the test.
  always_comb begin
    for (int unsigned first = 0; first < HEAD_PILOTS; first++) begin
      logic [PHASE_W-1:0] advance;
      advance = PHASE_W
          '(((FREQ_W + 3)'(pilot_tag_q.freq) * $signed(4'(first + 3)) + (FREQ_W + 3)'(1)) >>> 1);
      offset_next[first] = pilot_tag_q.phase + advance - INDEX_OFFSET;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_valid_q   <= 1'b0;
      product_valid_q <= 1'b0;
      pair_valid_q    <= 1'b0;
    end else begin
      pilot_valid_q   <= tap_head;
      product_valid_q <= pilot_valid_q;
      pair_valid_q    <= product_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_head) begin
      pilot_tag_q.write <= tap_sof || counting_q;
      pilot_tag_q.table_sel <= tap_sof ? !table_sel_q : table_sel_q;
      pilot_tag_q.sub_block <= tap_sof ? '0 : sub_block_q;
      pilot_tag_q.phase <= foe_pll_tap.phase;
      pilot_tag_q.freq <= foe_pll_tap.freq;
      pilot_q <= pilot_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pilot_valid_q) begin
      product_tag_q.write <= pilot_tag_q.write;
      product_tag_q.table_sel <= pilot_tag_q.table_sel;
      product_tag_q.sub_block <= pilot_tag_q.sub_block;
      product_tag_q.offset <= offset_next;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        product_pilot_q[pol][0] <= add_pair(pilot_q[pol][0], pilot_q[pol][1]);
        product_pilot_q[pol][1] <= pilot_q[pol][1];
        product_pilot_q[pol][2] <= add_pair(pilot_q[pol][2], pilot_q[pol][3]);
        product_pilot_q[pol][3] <= pilot_q[pol][3];
      end
    end
  end

  // pair products and pair test
  // Each pair is a block of its own, so that the layout can take its multipliers apart from the
  // rest of the head phase. The pair forms its product from the pilots of the tap and registers
  // its test result in the next cycle, so that no deep path leaves the block.
  assign step_next = HEAD_STEP_W'(foe_pll_tap.freq >>> HEAD_TURN_SHIFT);

  for (genvar pol = 0; pol < POLS; pol++) begin : g_test
    for (genvar pilot = 1; pilot < HEAD_PILOTS; pilot++) begin : g_pair
      lds_headphase_pair u_pair (
          .clk          (clk),
          .load         (tap_head),
          .previous     (foe_pll_tap.head[pol][pilot-1]),
          .current      (foe_pll_tap.head[pol][pilot]),
          .previous_sign(pilot_bits[4*(pilot-1)+2*pol+2-:2]),
          .current_sign (pilot_bits[4*pilot+2*pol+2-:2]),
          .step         (step_next),
          .test         (pilot_valid_q),
          .agree        (agree[pol][pilot])
      );
    end
  end

  // pilots from the last disagreeing one on, as the sums of pilots 0 and 1 and of pilots 2 and 3
  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      pair_tag_q.write <= product_tag_q.write;
      pair_tag_q.table_sel <= product_tag_q.table_sel;
      pair_tag_q.sub_block <= product_tag_q.sub_block;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        if (!agree[pol][3]) begin
          pair_tag_q.offset[pol] <= product_tag_q.offset[3];
          pair_q[pol][0] <= '0;
          pair_q[pol][1] <= product_pilot_q[pol][3];
        end else if (!agree[pol][2]) begin
          pair_tag_q.offset[pol] <= product_tag_q.offset[2];
          pair_q[pol][0] <= '0;
          pair_q[pol][1] <= product_pilot_q[pol][2];
        end else if (!agree[pol][1]) begin
          pair_tag_q.offset[pol] <= product_tag_q.offset[1];
          pair_q[pol][0] <= product_pilot_q[pol][1];
          pair_q[pol][1] <= product_pilot_q[pol][2];
        end else begin
          pair_tag_q.offset[pol] <= product_tag_q.offset[0];
          pair_q[pol][0] <= product_pilot_q[pol][0];
          pair_q[pol][1] <= product_pilot_q[pol][2];
        end
      end
    end
  end

  // angle of the pilot sum
  for (genvar pol = 0; pol < POLS; pol++) begin : g_angle
    logic signed [HEAD_SUM_W-1:0] sum_x;
    logic signed [HEAD_SUM_W-1:0] sum_y;

    assign sum_x = HEAD_SUM_W'(pair_q[pol][0].re) + HEAD_SUM_W'(pair_q[pol][1].re);
    assign sum_y = HEAD_SUM_W'(pair_q[pol][0].im) + HEAD_SUM_W'(pair_q[pol][1].im);

    lds_headphase_angle u_angle (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (pair_valid_q),
        .in_x     (sum_x),
        .in_y     (sum_y),
        .out_valid(angle_valid[pol]),
        .out_phase(angle[pol])
    );
  end

  always_ff @(posedge clk) begin
    if (pair_valid_q) begin
      tag_pipe_q[0] <= pair_tag_q;
    end
    for (int unsigned n = 1; n < HEAD_CORDIC_LATENCY; n++) begin
      tag_pipe_q[n] <= tag_pipe_q[n-1];
    end
  end

  // head tables, one slice per lane, written when the angle leaves the cordic
  logic head_write;
  logic [POLS-1:0][PHASE_W-1:0] head_write_phase;

  assign head_write = &angle_valid && tag_pipe_q[HEAD_CORDIC_LATENCY-1].write;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      head_write_phase[pol] = angle[pol] - tag_pipe_q[HEAD_CORDIC_LATENCY-1].offset[pol];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [1:0] write_table;
    logic [POLS-1:0][PHASE_W-1:0] lane_phase;

    always_comb begin
      for (int unsigned table_index = 0; table_index < 2; table_index++) begin
        write_table[table_index] = head_write &&
            tag_pipe_q[HEAD_CORDIC_LATENCY-1].sub_block == LANE_W'(lane) &&
            tag_pipe_q[HEAD_CORDIC_LATENCY-1].table_sel == 1'(table_index);
      end
    end

    lds_headphase_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .write_table    (write_table),
        .write_phase    (head_write_phase),
        .read_table_next(table_bind_next[start_buf]),
        .head_phase     (lane_phase)
    );

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign head_phase[pol][lane] = lane_phase[pol];
    end
  end

  // head phase of every sof, for the end check of the last sub-block before it
  logic sof_write;
  logic sof_valid_q;
  logic [POLS-1:0][END_W-1:0] sof_phase_q;

  assign sof_write = &angle_valid && tag_pipe_q[HEAD_CORDIC_LATENCY-1].write &&
      tag_pipe_q[HEAD_CORDIC_LATENCY-1].sub_block == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_valid_q <= 1'b0;
      sof_phase_q <= '0;
    end else begin
      sof_valid_q <= sof_write;
      if (sof_write) begin
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          /* verilator lint_off UNUSEDSIGNAL */
          // only the top bits are kept
          logic [PHASE_W-1:0] phase;
          /* verilator lint_on UNUSEDSIGNAL */
          phase = angle[pol] - tag_pipe_q[HEAD_CORDIC_LATENCY-1].offset[pol];
          sof_phase_q[pol] <= phase[PHASE_W-1-:END_W];
        end
      end
    end
  end

  assign sof_head.valid = sof_valid_q;
  assign sof_head.phase = sof_phase_q;

  // every sof tap is numbered, dropped and abandoned superframes included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_q <= '0;
      number_table_q[0] <= '0;
      number_table_q[1] <= '0;
    end else if (tap_sof) begin
      number_q <= number_q + SF_NUMBER_W'(1);
      number_table_q[!table_sel_q] <= number_q + SF_NUMBER_W'(1);
    end
  end

  assign start_number = number_table_q[table_bind_q[start_buf]];

  // bind an accepted buffer to the table of the latest sof
  // The lanes read the table bound to the buffer of the previous cycle, which is start_buf
  // registered, so each lane slice registers its own select from the next binding.
  always_comb begin
    table_bind_next = table_bind_q;
    if (xin_pll_accept) begin
      table_bind_next[xin_pll_next_buf] = tap_sof ? !table_sel_q : table_sel_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_bind_q <= 2'b10;
    end else begin
      table_bind_q <= table_bind_next;
    end
  end

endmodule
