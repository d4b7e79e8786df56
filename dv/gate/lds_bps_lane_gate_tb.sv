`timescale 1ns / 10ps

module lds_bps_lane_gate_tb;
  import lds_pkg::*;

  // Icarus does not parse the coefficient functions of lds_bps_pkg, so the lane command is
  // repeated here field for field. A width that differs from the netlist port fails the run on
  // the port warning.
  localparam int unsigned WINDOW_ROWS = 48;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned DELAY_MAX = 16;
  localparam int unsigned DELAY_TAP_W = 5;
  localparam int unsigned HOLD_W = 5;
  localparam int unsigned HOLD_AHEAD = 2;
  localparam int unsigned FIRST_PERIOD = 32;
  localparam int SYMBOL_MAX = 128;

  typedef struct packed {
    logic load_en;
    logic [1:0] load_shift;
    fmt_e load_fmt;
    logic load_narrow;
    logic test_en;
    logic err_en;
    logic dist_en;
    logic win_we;
    logic [ROW_W-1:0] win_waddr;
    logic win_re;
    logic [ROW_W-1:0] win_raddr;
    logic drop_en;
    logic [1:0] bank_en;
    logic [1:0] bank_clear;
    logic [1:0] bank_add;
    logic [1:0] bank_drop;
    logic pick_en;
    logic pick_bank;
    logic pick_b16;
    logic merge_en;
    logic win_en;
    logic delay_en;
    logic [DELAY_TAP_W-1:0] delay_tap;
    logic unwrap_en;
    logic unwrap_first;
    logic unwrap_narrow;
    logic unwrap_b16;
    logic coef_en;
    logic [1:0] coef_shift;
    logic rotate_en;
    logic turn_en;
    logic hold_we;
    logic [HOLD_W-1:0] hold_waddr;
    logic hold_re;
    logic [HOLD_W-1:0] hold_raddr;
  } command_t;

  logic clk;
  logic rst_n;
  int unsigned count;
  int seed;
  command_t command;
  pq_t symbol;
  pq_t lane_pq;
  logic [END_W-1:0] lane_angle;
  logic [FIT_W-1:0] lane_fit;

  lds_bps_lane u_dut (
      .clk            (clk),
      .ctl_lane_cmd   (command),
      .pll_lane_pq    (symbol),
      .lane_slip_pq   (lane_pq),
      .lane_slip_angle(lane_angle),
      .lane_slip_fit  (lane_fit)
  );

  // The lane has no reset and every stage moves only on its command enable. Every enable is
  // held high, each ram is written at a new row in every cycle and read at a row written
  // earlier, both banks are cleared in every cycle and the unwrap restarts every 32 cycles, so
  // the outputs must flush.
  //
  // The bank updates step through add only, drop only, both and neither. In the netlist the
  // next value of some sum bits reconverges on the old sum, and under a clear an unknown old
  // bit resolves in simulation for only one of the two new values. A fixed update would leave
  // those bits unknown although the clear sets them.
  initial begin
    count = 0;
    seed  = 1;
  end

  // random symbols inside the 16-QAM grid
  always @(negedge clk) begin
    count <= count + 1;
    symbol.p.i <= PQ_W'($random(seed) % SYMBOL_MAX);
    symbol.p.q <= PQ_W'($random(seed) % SYMBOL_MAX);
    symbol.q.i <= PQ_W'($random(seed) % SYMBOL_MAX);
    symbol.q.q <= PQ_W'($random(seed) % SYMBOL_MAX);
  end

  always_comb begin
    command = '0;
    command.load_en = 1'b1;
    command.load_shift = 2'd1;
    command.load_fmt = FMT_QAM16;
    command.test_en = 1'b1;
    command.err_en = 1'b1;
    command.dist_en = 1'b1;
    command.win_we = 1'b1;
    command.win_waddr = ROW_W'(count % WINDOW_ROWS);
    command.win_re = 1'b1;
    command.win_raddr = ROW_W'((count + WINDOW_ROWS / 2) % WINDOW_ROWS);
    command.drop_en = 1'b1;
    command.bank_en = '1;
    command.bank_clear = '1;
    command.bank_add = (count % 2 == 1) ? '1 : '0;
    command.bank_drop = ((count / 2) % 2 == 1) ? '1 : '0;
    command.pick_en = 1'b1;
    command.pick_bank = 1'(count);
    command.merge_en = 1'b1;
    command.win_en = 1'b1;
    command.delay_en = 1'b1;
    command.delay_tap = DELAY_TAP_W'(DELAY_MAX);
    command.unwrap_en = 1'b1;
    command.unwrap_first = (count % FIRST_PERIOD) == 0;
    command.coef_en = 1'b1;
    command.coef_shift = 2'd1;
    command.rotate_en = 1'b1;
    command.turn_en = 1'b1;
    command.hold_we = 1'b1;
    command.hold_waddr = HOLD_W'(count);
    command.hold_re = 1'b1;
    command.hold_raddr = HOLD_W'(count + HOLD_AHEAD);
  end

  lds_gate_check #(
      .NAME        ("lane_bps"),
      .FLUSH_W     ($bits(lane_pq) + END_W + FIT_W),
      .FLUSH_CYCLES(128)
  ) u_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(1'b0),
      .flushed({lane_pq, lane_angle, lane_fit})
  );

endmodule
