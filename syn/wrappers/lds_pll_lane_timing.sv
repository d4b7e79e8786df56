module lds_pll_lane_timing
  import lds_pkg::*;
  import lds_pll_pkg::*;
(
    input  logic                      clk,
    input  logic                      in_valid,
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
    output pq_t                       lane_pq,
    output logic signed [  ERR_W-1:0] lane_err,
    output logic signed [ TRIG_W-1:0] lane_cos,
    output logic signed [ TRIG_W-1:0] lane_sin,
    output logic signed [INTEG_W-1:0] lane_integ
);

  // the array drives every lane input from a flop and loads every output into one
  typedef struct packed {
    logic in_valid;
    iq_t in_r;
    cmat_t in_c;
    logic load;
    logic [PHASE_W-1:0] load_phase;
    logic signed [INTEG_W-1:0] load_integ;
    logic product_valid;
    logic table_valid;
    logic filter_use;
    logic [3:0] filter_kp;
    logic [3:0] filter_ki;
    logic filter_joint;
    logic rotate_valid;
    logic slice_valid;
    fmt_e slice_fmt;
    logic detect_valid;
    fmt_e detect_fmt;
    logic signed [ERR_W-1:0] partner_err;
  } lane_in_t;

  typedef struct packed {
    pq_t lane_pq;
    logic signed [ERR_W-1:0] lane_err;
    logic signed [TRIG_W-1:0] lane_cos;
    logic signed [TRIG_W-1:0] lane_sin;
    logic signed [INTEG_W-1:0] lane_integ;
  } lane_out_t;

  lane_in_t  in_next;
  lane_in_t  in_q;
  lane_out_t out_next;
  lane_out_t out_q;

  assign in_next = '{
          in_valid: in_valid,
          in_r: in_r,
          in_c: in_c,
          load: load,
          load_phase: load_phase,
          load_integ: load_integ,
          product_valid: product_valid,
          table_valid: table_valid,
          filter_use: filter_use,
          filter_kp: filter_kp,
          filter_ki: filter_ki,
          filter_joint: filter_joint,
          rotate_valid: rotate_valid,
          slice_valid: slice_valid,
          slice_fmt: slice_fmt,
          detect_valid: detect_valid,
          detect_fmt: detect_fmt,
          partner_err: partner_err
      };

  always_ff @(posedge clk) begin
    in_q  <= in_next;
    out_q <= out_next;
  end

  lds_pll_lane u_lane (
      .clk          (clk),
      .in_valid     (in_q.in_valid),
      .in_r         (in_q.in_r),
      .in_c         (in_q.in_c),
      .load         (in_q.load),
      .load_phase   (in_q.load_phase),
      .load_integ   (in_q.load_integ),
      .product_valid(in_q.product_valid),
      .table_valid  (in_q.table_valid),
      .filter_use   (in_q.filter_use),
      .filter_kp    (in_q.filter_kp),
      .filter_ki    (in_q.filter_ki),
      .filter_joint (in_q.filter_joint),
      .rotate_valid (in_q.rotate_valid),
      .slice_valid  (in_q.slice_valid),
      .slice_fmt    (in_q.slice_fmt),
      .detect_valid (in_q.detect_valid),
      .detect_fmt   (in_q.detect_fmt),
      .partner_err  (in_q.partner_err),
      .lane_pq      (out_next.lane_pq),
      .lane_err     (out_next.lane_err),
      .lane_cos     (out_next.lane_cos),
      .lane_sin     (out_next.lane_sin),
      .lane_integ   (out_next.lane_integ)
  );

  assign lane_pq    = out_q.lane_pq;
  assign lane_err   = out_q.lane_err;
  assign lane_cos   = out_q.lane_cos;
  assign lane_sin   = out_q.lane_sin;
  assign lane_integ = out_q.lane_integ;

endmodule
