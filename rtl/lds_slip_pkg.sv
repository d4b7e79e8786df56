// the unit testbenches set a smaller lane group, so that they run several command copies
`ifndef LDS_SLIP_CMD_GROUP
`define LDS_SLIP_CMD_GROUP 16
`endif
package lds_slip_pkg;

  import lds_pkg::*;

  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned CAND_W = PQ_W + 1;
  localparam int unsigned DIST_W = PQ_W + 2;
  localparam int unsigned VOTE_W = 3;
  localparam int unsigned HEAD_PASS = 3;
  localparam int unsigned WRITE_STAGE = 3;
  // a zero component must fail a qpsk pilot, or the zeros of a lost signal pass
  localparam int unsigned MARGIN_QPSK = 1;
  // the weak noise of a lost signal must fail a qpsk pilot as well, so its two sides must reach half the level
  localparam int unsigned SUM_QPSK = 32;
  localparam int unsigned MARGIN_QAM16 = 48;
  localparam int unsigned MARGIN_QAM64 = 64;
  localparam int unsigned GUARD_QPSK = 24;
  localparam int unsigned LOOSE_QAM64 = 48;

  // 64-QAM drift inside a segment: walk bounds in 1/512 turn, and the least ratio 27/20 of the mean
  // misfit of a segment to the mean of the reference lanes over the last superframe
  localparam int unsigned WALK_QAM64 = 64;
  localparam int unsigned WALK_QAM64_NARROW = 32;
  localparam int unsigned FIT_RATIO_NUM = 27;
  localparam int unsigned FIT_RATIO_DEN = 20;
  // least excess of the mean segment misfit over the reference mean, which decides below a mean of about 34
  localparam int unsigned FIT_FLOOR = 12;
  localparam int unsigned P_MAX = 128;
  localparam int unsigned FIT_SUM_W = $clog2(P_MAX * ((1 << FIT_W) - 1) + 1);
  localparam int unsigned REF_LANES = (LANES < 8) ? LANES : 8;
  // at every segment close the REF_DROP largest and smallest sums of the reference lanes are left out
  localparam int unsigned REF_DROP = (REF_LANES < 4) ? 0 : REF_LANES / 4;
  localparam int unsigned REF_KEEP = REF_LANES - 2 * REF_DROP;
  localparam int unsigned FIT_REF_W = $clog2(REF_KEEP * S_MAX * ((1 << FIT_W) - 1) + 1);
  // the reference scale 2^k, k = log2(REF_KEEP S / P), is at least 2^REF_SHIFT_MIN
  localparam int unsigned REF_SHIFT_MIN = $clog2(REF_KEEP) + $clog2(S_MAX / 2) - $clog2(P_MAX);
  localparam int unsigned FIT_BOUND_W = $clog2(
      FIT_RATIO_NUM * (2 ** FIT_REF_W) + 1
  ) - REF_SHIFT_MIN;

  // lanes per registered copy of the lane command
  localparam int unsigned CMD_GROUP = (LANES < `LDS_SLIP_CMD_GROUP) ? LANES : `LDS_SLIP_CMD_GROUP;
  localparam int unsigned CMD_GROUPS = LANES / CMD_GROUP;

  // commands from the shared control, each valid in the cycle it is used
  typedef struct packed {
    logic pilot;
    logic first;
    logic qam;
    logic qam64;
    logic [LEVEL_W-1:0] level;
    logic [LEVEL_W-1:0] margin;
    logic [SEG_W:0] segments;
    logic pick;
    logic head;
    logic head_first;
    logic head_end;
    logic body;
    logic body_last;
    logic [SEG_W-1:0] seg;
    logic last_write;
    logic end_check;
    logic drift_en;
    logic drift_open;
    logic narrow;
    logic fit_on;
    logic [POLS-1:0][FIT_BOUND_W-1:0] fit_bound;
  } slip_cmd_t;

endpackage
