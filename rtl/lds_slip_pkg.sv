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
  } slip_cmd_t;

endpackage
