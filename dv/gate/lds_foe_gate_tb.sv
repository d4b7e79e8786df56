`timescale 1ns / 10ps

module lds_foe_gate_tb;
  import lds_pkg::*;

  logic clk;
  logic rst_n;
  nat_t nat;
  logic abandon;
  head_tap_t tap;
  logic signed [FREQ_W-1:0] correction;
  logic signed [FREQ_W-1:0] window;
  foe_stat_t stat;

  lds_foe u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fsync_foe_nat     ('0),
      .fsync_foe_hdr     ('0),
      .fsync_foe_abandon (1'b0),
      .fsync_foe_hit     (1'b0),
      .fsync_foe_locked  (1'b0),
      .foe_xin_nat       (nat),
      .foe_xin_hdr       (),
      .foe_xin_abandon   (abandon),
      .foe_pll_tap       (tap),
      .foe_pll_correction(correction),
      .foe_pll_window    (window),
      .foe_mon_stat      (stat)
  );

  // The header is loaded at a start of frame. The de-rotated data, the head pilots and the tap
  // phase have no reset and must flush behind low inputs through the lanes.
  lds_gate_check #(
      .NAME        ("foe"),
      .CONTROL_W   (3 + BEAT_W + 2 + LFSR_W + 1 + 3 + BEAT_W + LFSR_W + 2 * FREQ_W + $bits(stat)),
      .FLUSH_W     ($bits(nat.data) + PHASE_W + FREQ_W + $bits(tap.head)),
      .FLUSH_CYCLES(16)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .control({
        nat.valid,
        nat.sof,
        nat.eof,
        nat.beat,
        nat.sb_first,
        nat.sb_miss,
        nat.sb_lfsr,
        abandon,
        tap.valid,
        tap.sof,
        tap.sb_first,
        tap.beat,
        tap.sb_lfsr,
        correction,
        window,
        stat
      }),
      .flushed({nat.data, tap.phase, tap.freq, tap.head})
  );

endmodule
