module lds_skew
  import lds_pkg::*;
  import lds_back_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  out_t       xout_skew_out,
    input  sf_hdr_t    xout_skew_hdr,
    output out_t       skew_demap_out,
    output sf_hdr_t    skew_demap_hdr,
    output skew_stat_t skew_mon_stat
);

  localparam int unsigned DIMS = 2;
  localparam int unsigned EDGE = TAP_CENTRE;
  localparam int unsigned GROUPS = LANES / 8;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  localparam int unsigned SLICES = LANES / SKEW_SLOTS;

  if (LANES % 8 != 0) begin : g_lanes
    $error(
        "lds_skew adapts on one slot in every group of eight and needs LANES to be a multiple of 8"
    );
  end

  typedef logic [POLS-1:0][DIMS-1:0][LANES-1:0][PQ_W-1:0] rails_t;

  typedef struct packed {
    logic sof;
    logic eof;
    logic [BEAT_W-1:0] beat;
    logic [LANES-1:0] pilot;
    logic [POLS-1:0][LANES-1:0] erase;
  } flags_t;

  function automatic rails_t to_rails(input beat_cplx_t beat);
    rails_t rails;
    for (int unsigned slot = 0; slot < LANES; slot++) begin
      rails[0][0][slot] = beat.x[slot].i;
      rails[0][1][slot] = beat.x[slot].q;
      rails[1][0][slot] = beat.y[slot].i;
      rails[1][1][slot] = beat.y[slot].q;
    end
    return rails;
  endfunction

  // input register
  logic       in_valid_q;
  flags_t     in_q;
  beat_cplx_t in_data_q;
  sf_hdr_t    hdr_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= xout_skew_out.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xout_skew_out.valid) begin
      in_q <= '{
          sof: xout_skew_out.sof,
          eof: xout_skew_out.eof,
          beat: xout_skew_out.beat,
          pilot: xout_skew_out.pilot,
          erase: xout_skew_out.erase
      };
      in_data_q <= xout_skew_out.data;
    end
  end

  always_ff @(posedge clk) begin
    if (xout_skew_out.valid && xout_skew_out.sof) begin
      hdr_in_q <= xout_skew_hdr;
    end
  end

  // held beat and look-ahead
  logic held_q;
  flags_t cur_q;
  beat_cplx_t cur_data_q;
  logic [POLS-1:0][DIMS-1:0][EDGE-1:0][PQ_W-1:0] tail_q;
  fmt_e cur_fmt_q;
  logic cur_freeze_q;
  logic [3:0] cur_mu_q;
  logic take_sof;
  logic issue;
  logic issue_next;
  rails_t in_rails;
  rails_t cur_rails;

  assign in_rails = to_rails(in_data_q);
  assign cur_rails = to_rails(cur_data_q);
  assign take_sof = in_valid_q && in_q.sof;
  assign issue = held_q && (in_valid_q || cur_q.eof);
  assign issue_next = (in_valid_q || (held_q && !issue)) &&
      (xout_skew_out.valid || (in_valid_q ? in_q.eof : cur_q.eof));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (in_valid_q) begin
      held_q <= 1'b1;
    end else if (issue) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      cur_q <= in_q;
      cur_data_q <= in_data_q;
      for (int unsigned pol = 0; pol < POLS; pol++) begin
        for (int unsigned dim = 0; dim < DIMS; dim++) begin
          for (int unsigned slot = 0; slot < EDGE; slot++) begin
            tail_q[pol][dim][slot] <= cur_rails[pol][dim][LANES-EDGE+slot];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_sof) begin
      cur_fmt_q <= hdr_in_q.cfg.fmt;
      cur_freeze_q <= hdr_in_q.cfg.skew_freeze;
      cur_mu_q <= hdr_in_q.cfg.skew_mu;
    end
  end

  // filter windows, zero outside the superframe
  logic [POLS-1:0][DIMS-1:0][LANES+2*EDGE-1:0][PQ_W-1:0] window;

  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      for (int unsigned dim = 0; dim < DIMS; dim++) begin
        for (int unsigned slot = 0; slot < EDGE; slot++) begin
          window[pol][dim][slot] = cur_q.sof ? '0 : tail_q[pol][dim][slot];
          window[pol][dim][LANES+EDGE+slot] = cur_q.eof ? '0 : in_rails[pol][dim][slot];
        end
        for (int unsigned slot = 0; slot < LANES; slot++) begin
          window[pol][dim][EDGE+slot] = cur_rails[pol][dim][slot];
        end
      end
    end
  end

  // adapting slot of the issued beat
  logic [GROUP_W-1:0] group;
  logic [POLS-1:0][DIMS-1:0][SKEW_TAPS-1:0][PQ_W-1:0] lms_window;
  logic [POLS-1:0] lms_update;

  assign group = GROUP_W'(cur_q.beat % BEAT_W'(GROUPS));

  always_comb begin
    lms_window = '0;
    lms_update = '0;
    for (int unsigned candidate = 0; candidate < GROUPS; candidate++) begin
      if (group == GROUP_W'(candidate)) begin
        for (int unsigned pol = 0; pol < POLS; pol++) begin
          lms_update[pol] = !cur_q.erase[pol][8*candidate+4] && !cur_freeze_q;
          for (int unsigned dim = 0; dim < DIMS; dim++) begin
            for (int unsigned tap = 0; tap < SKEW_TAPS; tap++) begin
              lms_window[pol][dim][tap] = cur_rails[pol][dim][8*candidate+4+TAP_CENTRE-tap];
            end
          end
        end
      end
    end
  end

  // filters and adaptation
  logic discard;
  logic load;
  logic [POLS-1:0][DIMS-1:0][SKEW_TAPS-1:0][TAP_W-1:0] taps;
  logic [POLS-1:0][DIMS-1:0][SKEW_TAPS-1:0][TAP_W-1:0] taps_next;
  logic [POLS-1:0][DIMS-1:0] tap_sat;
  rails_t out_rails;

  assign discard = take_sof && (hdr_in_q.cfg.skew_freeze || hdr_in_q.cfg.skew_load);
  assign load = take_sof && hdr_in_q.cfg.skew_load;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    for (genvar dim = 0; dim < DIMS; dim++) begin : g_dim
      lds_skew_lms u_lms (
          .clk         (clk),
          .rst_n       (rst_n),
          .issue       (issue),
          .issue_update(lms_update[pol]),
          .issue_fmt   (cur_fmt_q),
          .issue_mu    (cur_mu_q),
          .issue_window(lms_window[pol][dim]),
          .discard     (discard),
          .load        (load),
          .load_taps   (hdr_in_q.cfg.skew_taps[pol][dim]),
          .taps        (taps[pol][dim]),
          .taps_next   (taps_next[pol][dim]),
          .sat         (tap_sat[pol][dim])
      );
    end
  end

  for (genvar slice_index = 0; slice_index < SLICES; slice_index++) begin : g_slice
    logic [POLS-1:0][DIMS-1:0][SKEW_SLOTS+2*EDGE-1:0][PQ_W-1:0] slice_window;
    logic [POLS-1:0][DIMS-1:0][SKEW_SLOTS-1:0][PQ_W-1:0] slice_y;

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      for (genvar dim = 0; dim < DIMS; dim++) begin : g_dim
        assign slice_window[pol][dim] = window[pol][dim][SKEW_SLOTS*slice_index+:SKEW_SLOTS+2*EDGE];
        assign out_rails[pol][dim][SKEW_SLOTS*slice_index+:SKEW_SLOTS] = slice_y[pol][dim];
      end
    end

    lds_skew_slice u_slice (
        .clk       (clk),
        .rst_n     (rst_n),
        .issue_next(issue_next),
        .window    (slice_window),
        .taps_next (taps_next),
        .out_y     (slice_y)
    );
  end

  // flags alongside the filter pipeline
  logic   s1_valid_q;
  logic   s2_valid_q;
  logic   s3_valid_q;
  flags_t s1_flags_q;
  flags_t s2_flags_q;
  flags_t s3_flags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_flags_q <= cur_q;
    end
    if (s1_valid_q) begin
      s2_flags_q <= s1_flags_q;
    end
    if (s2_valid_q) begin
      s3_flags_q <= s2_flags_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_flags_q.sof) begin
      skew_demap_hdr <= hdr_in_q;
    end
  end

  // output beat
  always_comb begin
    skew_demap_out.valid = s3_valid_q;
    skew_demap_out.beat  = s3_flags_q.beat;
    skew_demap_out.pilot = s3_flags_q.pilot;
    skew_demap_out.erase = s3_flags_q.erase;
    skew_demap_out.sof   = s3_valid_q && s3_flags_q.sof;
    skew_demap_out.eof   = s3_valid_q && s3_flags_q.eof;
    for (int unsigned slot = 0; slot < LANES; slot++) begin
      skew_demap_out.data.x[slot].i = out_rails[0][0][slot];
      skew_demap_out.data.x[slot].q = out_rails[0][1][slot];
      skew_demap_out.data.y[slot].i = out_rails[1][0][slot];
      skew_demap_out.data.y[slot].q = out_rails[1][1][slot];
    end
  end

  // monitor
  always_comb begin
    for (int unsigned pol = 0; pol < POLS; pol++) begin
      skew_mon_stat.sat[pol] = |tap_sat[pol];
      for (int unsigned dim = 0; dim < DIMS; dim++) begin
        skew_mon_stat.taps[pol][dim] = taps[pol][dim];
      end
    end
  end

endmodule
