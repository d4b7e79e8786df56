module tb;
  import lds_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic in_valid;
  logic in_start;
  logic in_abandon;
  logic in_s_half;
  logic in_m_alt;
  p_sel_e in_p_sel;
  logic in_sb_miss;
  logic in_sb_first;
  logic [BEAT_W-1:0] in_beat;
  beat_t in_data;
  logic in_pick;
  logic [LANE_W-1:0] in_pick_slot;
  logic in_pick_pol;

  int start_pct = 60;
  int valid_pct = 80;
  int abandon_per_mille = 5;
  int change_pct = 20;
  int tracked = 0;
  int out_beats = 0;
  int accepted = 0;

  always #5 clk = ~clk;

  // the bounded proof's harness, run here with full-width data and its assertions as concurrent SVA
  lds_xpose_formal u_formal (
      .clk         (clk),
      .in_valid    (in_valid),
      .in_start    (in_start),
      .in_abandon  (in_abandon),
      .in_s_half   (in_s_half),
      .in_m_alt    (in_m_alt),
      .in_p_sel    (in_p_sel),
      .in_sb_miss  (in_sb_miss),
      .in_sb_first (in_sb_first),
      .in_beat     (in_beat),
      .in_data     (in_data),
      .in_pick     (in_pick),
      .in_pick_slot(in_pick_slot),
      .in_pick_pol (in_pick_pol)
  );

  always @(negedge clk) begin
    in_valid   = $urandom_range(99) < valid_pct;
    in_start   = $urandom_range(99) < start_pct;
    in_abandon = $urandom_range(999) < abandon_per_mille;
    if ($urandom_range(99) < change_pct) in_s_half = $urandom_range(1);
    if ($urandom_range(99) < change_pct / 2) in_m_alt = $urandom_range(1);
    in_p_sel = p_sel_e'($urandom_range(2));
    in_sb_miss = $urandom_range(9) == 0;
    in_sb_first = $urandom_range(1);
    in_beat = BEAT_W'($urandom);
    for (int lane = 0; lane < LANES; lane++) begin
      in_data.x[lane] = iq_t'($urandom);
      in_data.y[lane] = iq_t'($urandom);
    end
    in_pick = $urandom_range(3) == 0;
    in_pick_slot = LANE_W'($urandom);
    in_pick_pol = $urandom_range(1);
  end

  always @(posedge clk) begin
    if (u_formal.trk_due) tracked++;
    if (u_formal.out.valid) out_beats++;
    if (u_formal.xin_accept) accepted++;
  end

  initial begin
    void'($value$plusargs("start=%d", start_pct));
    void'($value$plusargs("valid=%d", valid_pct));
    void'($value$plusargs("abandon=%d", abandon_per_mille));
    void'($value$plusargs("change=%d", change_pct));
    in_s_half = 1'b0;
    in_m_alt  = 1'b0;
    repeat (CYCLES) @(posedge clk);
    $display("%0d superframes accepted, %0d output beats, %0d tracked symbols checked", accepted,
             out_beats, tracked);
    if (tracked < 100 || out_beats < 1000) begin
      $display("FAIL too little traffic reached the output");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
