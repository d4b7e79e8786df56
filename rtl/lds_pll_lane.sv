module lds_pll_lane
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  iq_t                       in_r,
    input  cmat_t                     in_c,
    input  logic                      load,
    input  logic        [PHASE_W-1:0] load_phase,
    input  logic signed [INTEG_W-1:0] load_integ,
    input  logic                      product_valid,
    input  logic                      table_valid,
    input  logic                      filter_use,
    input  logic        [        3:0] filter_kp,
    input  logic        [        3:0] filter_ki,
    input  logic                      filter_joint,
    input  logic                      rotate_valid,
    input  logic                      slice_valid,
    input  fmt_e                      slice_fmt,
    input  logic                      detect_valid,
    input  fmt_e                      detect_fmt,
    input  logic signed [  ERR_W-1:0] partner_err,
    input  logic                      lock_valid,
    input  logic                      lock_restart,
    input  logic                      lock_close,
    input  logic                      lock_parity,
    input  logic                      lock_enable,
    input  logic signed [  ERR_W-1:0] lock_bound,
    input  logic        [ LOCK_W-1:0] lock_limit,
    input  logic                      lock_hold,
    input  logic        [ LOCK_W-1:0] lock_clear,
    input  logic                      lock_back,
    input  logic                      lock_arm,
    input  logic                      lock_force,
    output pq_t                       lane_pq,
    output logic signed [  ERR_W-1:0] lane_err,
    output logic signed [INTEG_W-1:0] lane_integ,
    output logic        [  END_W-1:0] lane_phase,
    output logic        [        1:0] lane_lock,
    output logic                      lane_hit
);
  /*verilator no_inline_module*/

  localparam int unsigned ROT_FRAC = TRIG_FRAC;
  localparam int unsigned SHIFT_W = 5;

  function automatic logic signed [PQ_W-1:0] sat_pq(input logic signed [ROT_W-1:0] value);
    if (value > ROT_W'((1 << (PQ_W - 1)) - 1)) begin
      return PQ_W'((1 << (PQ_W - 1)) - 1);
    end else if (value < -ROT_W'(1 << (PQ_W - 1))) begin
      return PQ_W'(-(1 << (PQ_W - 1)));
    end
    return value[PQ_W-1:0];
  endfunction

  // detector gain t(a, b) = round(4096 a / (2 pi (a^2 + b^2)))
  function automatic logic signed [RECIP_W-1:0] recip(input logic signed [LEVEL_W-1:0] a,
                                                      input logic signed [LEVEL_W-1:0] b);
    logic [1:0] row;
    logic [1:0] col;
    logic [RECIP_W-2:0] magnitude;
    row = a[LEVEL_W-1] ? 2'(~a[2:1]) : a[2:1];
    col = b[LEVEL_W-1] ? 2'(~b[2:1]) : b[2:1];
    case ({
      row, col
    })
      4'h0: magnitude = 9'd326;
      4'h1: magnitude = 9'd65;
      4'h2: magnitude = 9'd25;
      4'h3: magnitude = 9'd13;
      4'h4: magnitude = 9'd196;
      4'h5: magnitude = 9'd109;
      4'h6: magnitude = 9'd58;
      4'h7: magnitude = 9'd34;
      4'h8: magnitude = 9'd125;
      4'h9: magnitude = 9'd96;
      4'ha: magnitude = 9'd65;
      4'hb: magnitude = 9'd44;
      4'hc: magnitude = 9'd91;
      4'hd: magnitude = 9'd79;
      4'he: magnitude = 9'd62;
      default: magnitude = 9'd47;
    endcase
    return a[LEVEL_W-1] ? -RECIP_W'(magnitude) : RECIP_W'(magnitude);
  endfunction

  typedef struct packed {
    logic signed [PRE_W-1:0] p_i;
    logic signed [PRE_W-1:0] p_q;
    logic signed [PRE_W-1:0] q_i;
    logic signed [PRE_W-1:0] q_q;
  } pre_sum_t;

  typedef struct packed {
    logic signed [ROT_W-1:0] z_i;
    logic signed [ROT_W-1:0] z_q;
    logic signed [ROT_W-1:0] w_i;
    logic signed [ROT_W-1:0] w_q;
  } rot_sum_t;

  iq_t                                  r_q;
  pre_sum_t                             pre_next;
  pre_sum_t                             pre_q;
  pq_t                                  pq_next;
  pq_t                                  pq_q;
  logic        [           PHASE_W-1:0] phase_q;
  logic signed [           INTEG_W-1:0] integ_q;
  logic signed [            TRIG_W-1:0] cos_value;
  logic signed [            TRIG_W-1:0] sin_value;
  rot_sum_t                             rot_next;
  rot_sum_t                             rot_q;
  pq_t                                  out_next;
  pq_t                                  out_q;
  logic signed [           LEVEL_W-1:0] level_i;
  logic signed [           LEVEL_W-1:0] level_q;
  logic signed [           RECIP_W-1:0] gain_u_q;
  logic signed [           RECIP_W-1:0] gain_v_q;
  logic signed [ERR_W+RECIP_W+PQ_W-1:0] cross_value;
  logic signed [ERR_W+RECIP_W+PQ_W-1:0] cross_shifted;
  logic signed [             ERR_W-1:0] err_q;
  logic signed [            FILT_W-1:0] filter_in;
  logic signed [           PHASE_W-1:0] prop_step;
  logic signed [           INTEG_W+1:0] integ_step;
  logic signed [           INTEG_W+1:0] integ_sum;
  logic        [           SHIFT_W-1:0] prop_shift;

  // The input register loads in every cycle and is read only under product_valid, so that
  // the input valid of lds_pll reaches no lane.
  always_ff @(posedge clk) begin
    r_q <= in_r;
  end

  // p = C r, q = C J r
  always_comb begin
    pre_next.p_i = PRE_W'($signed(in_c[0]) * r_q.i) + PRE_W'($signed(in_c[1]) * r_q.q) +
        PRE_W'(1 << (C_FRAC - 1));
    pre_next.p_q = PRE_W'($signed(in_c[2]) * r_q.i) + PRE_W'($signed(in_c[3]) * r_q.q) +
        PRE_W'(1 << (C_FRAC - 1));
    pre_next.q_i = PRE_W'($signed(in_c[1]) * r_q.i) - PRE_W'($signed(in_c[0]) * r_q.q) +
        PRE_W'(1 << (C_FRAC - 1));
    pre_next.q_q = PRE_W'($signed(in_c[3]) * r_q.i) - PRE_W'($signed(in_c[2]) * r_q.q) +
        PRE_W'(1 << (C_FRAC - 1));
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      pre_q <= pre_next;
    end
  end

  assign pq_next.p.i = sat_pq(ROT_W'(pre_q.p_i >>> C_FRAC));
  assign pq_next.p.q = sat_pq(ROT_W'(pre_q.p_q >>> C_FRAC));
  assign pq_next.q.i = sat_pq(ROT_W'(pre_q.q_i >>> C_FRAC));
  assign pq_next.q.q = sat_pq(ROT_W'(pre_q.q_q >>> C_FRAC));

  always_ff @(posedge clk) begin
    if (table_valid) begin
      pq_q <= pq_next;
    end
  end

  // phase_q holds theta + 512, so its top bits are the table index
  lds_sincos u_sincos (
      .clk      (clk),
      .index    (phase_q[PHASE_W-1-:TRIG_IDX_W]),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  // z = C R(-theta) r, w = C J R(-theta) r
  always_comb begin
    rot_next.z_i = ROT_W'(cos_value * pq_q.p.i) - ROT_W'(sin_value * pq_q.q.i) + ROT_W'(1 << (ROT_FRAC - 1));
    rot_next.z_q = ROT_W'(cos_value * pq_q.p.q) - ROT_W'(sin_value * pq_q.q.q) + ROT_W'(1 << (ROT_FRAC - 1));
    rot_next.w_i = ROT_W'(cos_value * pq_q.q.i) + ROT_W'(sin_value * pq_q.p.i) + ROT_W'(1 << (ROT_FRAC - 1));
    rot_next.w_q = ROT_W'(cos_value * pq_q.q.q) + ROT_W'(sin_value * pq_q.p.q) + ROT_W'(1 << (ROT_FRAC - 1));
  end

  always_ff @(posedge clk) begin
    if (rotate_valid) begin
      rot_q <= rot_next;
    end
  end

  // slicer and detector gains
  assign out_next.p.i = sat_pq(rot_q.z_i >>> ROT_FRAC);
  assign out_next.p.q = sat_pq(rot_q.z_q >>> ROT_FRAC);
  assign out_next.q.i = sat_pq(rot_q.w_i >>> ROT_FRAC);
  assign out_next.q.q = sat_pq(rot_q.w_q >>> ROT_FRAC);
  assign level_i = slice_level(out_next.p.i, slice_fmt);
  assign level_q = slice_level(out_next.p.q, slice_fmt);

  always_ff @(posedge clk) begin
    if (slice_valid) begin
      out_q <= out_next;
      gain_u_q <= recip(level_i, level_q);
      gain_v_q <= recip(level_q, level_i);
    end
  end

  // phase error
  assign cross_value = (ERR_W + RECIP_W + PQ_W)'(out_q.p.q * gain_u_q) - (ERR_W + RECIP_W + PQ_W)'(out_q.p.i * gain_v_q);
  assign cross_shifted = cross_value <<< (8 - grid_shift(detect_fmt));

  always_ff @(posedge clk) begin
    if (detect_valid) begin
      if (cross_shifted > (ERR_W + RECIP_W + PQ_W)'((1 << (ERR_W - 1)) - 1)) begin
        err_q <= ERR_W'((1 << (ERR_W - 1)) - 1);
      end else if (cross_shifted < -(ERR_W + RECIP_W + PQ_W)'(1 << (ERR_W - 1))) begin
        err_q <= ERR_W'(-(1 << (ERR_W - 1)));
      end else begin
        err_q <= cross_shifted[ERR_W-1:0];
      end
    end
  end

  // loop filter and phase accumulator
  always_comb begin
    if (!filter_use) begin
      filter_in = '0;
    end else if (filter_joint) begin
      filter_in = FILT_W'(err_q) + FILT_W'(partner_err);
    end else begin
      filter_in = FILT_W'(err_q) <<< 1;
    end
    prop_shift = SHIFT_W'(filter_kp) + SHIFT_W'(1);
    prop_step  = PHASE_W'(filter_in >>> prop_shift);
    if (filter_ki > 4'd7) begin
      integ_step = (INTEG_W + 2)'(filter_in >>> (filter_ki - 4'd7));
    end else begin
      integ_step = (INTEG_W + 2)'(filter_in) <<< (4'd7 - filter_ki);
    end
    integ_sum = (INTEG_W + 2)'(integ_q) + integ_step;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      phase_q <= load_phase;
      integ_q <= load_integ;
    end else if (table_valid) begin
      phase_q <= phase_q + PHASE_W'(integ_q >>> INTEG_FRAC) + prop_step;
      if (integ_sum > (INTEG_W + 2)'((1 << (INTEG_W - 1)) - 1)) begin
        integ_q <= INTEG_W'((1 << (INTEG_W - 1)) - 1);
      end else if (integ_sum < -(INTEG_W + 2)'(1 << (INTEG_W - 1))) begin
        integ_q <= INTEG_W'(-(1 << (INTEG_W - 1)));
      end else begin
        integ_q <= integ_sum[INTEG_W-1:0];
      end
    end
  end

  // lock detector
  logic              beyond;
  logic              hit;
  logic              calm;
  logic              settled;
  logic [LOCK_W-1:0] lock_count_q;
  logic [LOCK_W-1:0] lock_count_next;
  logic [       1:0] lock_q;
  logic              suspect_q;
  logic              quiet_q;
  logic              hit_q;

  assign beyond = (err_q > lock_bound) || (err_q < -lock_bound);

  always_comb begin
    lock_count_next = lock_restart ? '0 : lock_count_q;
    if (beyond && lock_count_next != '1) begin
      lock_count_next = lock_count_next + 1'b1;
    end
  end

  assign hit = lock_enable && (lock_count_next >= lock_limit);
  assign calm = lock_count_next <= lock_clear;
  assign settled = calm && quiet_q;

  // A flag of the count of segment s + 1 also sets the flag of segment s at P = 32, where lds_slip
  // reads that flag 5 cycles later. At longer P it has been read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_count_q <= '0;
      lock_q <= '0;
      suspect_q <= 1'b0;
      quiet_q <= 1'b0;
      hit_q <= 1'b0;
    end else begin
      if (lock_valid) begin
        lock_count_q <= lock_count_next;
      end
      if (lock_valid && lock_arm) begin
        suspect_q <= lock_hold;
        quiet_q   <= 1'b0;
      end else if (lock_valid && lock_close) begin
        suspect_q <= lock_hold && (hit || (suspect_q && !settled));
        quiet_q   <= calm;
      end
      if (lock_valid && lock_close) begin
        lock_q[lock_parity] <= hit || (lock_hold && suspect_q && !settled) || lock_force;
        hit_q <= hit;
        if (lock_back && hit) begin
          lock_q[!lock_parity] <= 1'b1;
        end
      end
    end
  end

  assign lane_pq = out_q;
  assign lane_err = err_q;
  assign lane_integ = integ_q;
  assign lane_phase = phase_q[PHASE_W-1-:END_W];
  assign lane_lock = lock_q;
  assign lane_hit = hit_q;

endmodule
