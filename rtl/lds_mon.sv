module lds_mon
  import lds_pkg::*;
  import lds_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // the state, the frequency word, update strobes and the noise variance have no counter
    input fsync_stat_t fsync_mon_stat,
    input foe_stat_t   foe_mon_stat,
    input xin_stat_t   xin_mon_stat,
    input pll_stat_t   pll_mon_stat,
    input iq_stat_t    iq_mon_stat,
    input slip_stat_t  slip_mon_stat,
    input xout_stat_t  xout_mon_stat,
    input skew_stat_t  skew_mon_stat,
    input demap_stat_t demap_mon_stat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        demap_mon_sf_out,

    input  logic               regs_mon_snapshot,
    input  logic [INDEX_W-1:0] regs_mon_word,
    output logic [EVENT_W-1:0] mon_regs_event,
    output logic [ DATA_W-1:0] mon_regs_rdata
);

  localparam logic [DATA_W-1:0] COUNT_MAX = '1;
  localparam logic [ACC_W-1:0] ACC_MAX = '1;

  function automatic logic [INC_W-1:0] widen(input logic [CNT_W-1:0] value);
    return INC_W'(value);
  endfunction

  function automatic logic [DATA_W-1:0] count_add(input logic [DATA_W-1:0] count,
                                                  input logic [INC_W-1:0] inc);
    logic [DATA_W:0] sum;
    sum = {1'b0, count} + (DATA_W + 1)'(inc);
    return sum[DATA_W] ? COUNT_MAX : sum[DATA_W-1:0];
  endfunction

  function automatic logic [ACC_W-1:0] acc_add(input logic [ACC_W-1:0] acc,
                                               input logic [ACC_W-1:0] inc);
    logic [ACC_W:0] sum;
    sum = {1'b0, acc} + {1'b0, inc};
    return sum[ACC_W] ? ACC_MAX : sum[ACC_W-1:0];
  endfunction

  // increments
  logic [COUNTERS-1:0][INC_W-1:0] count_inc;
  logic [    ACCS-1:0][ACC_W-1:0] acc_inc;
  logic [ EVENT_W-1:0]            event_now;

  always_comb begin
    count_inc = '0;
    count_inc[CNT_SF_WRITTEN] = INC_W'(xin_mon_stat.sf_written);
    count_inc[CNT_SF_DROPPED] = INC_W'(xin_mon_stat.sf_dropped);
    count_inc[CNT_SF_ABANDONED] = INC_W'(xin_mon_stat.sf_abandoned);
    count_inc[CNT_SF_OUT] = INC_W'(demap_mon_sf_out);
    count_inc[CNT_LOCK_GAINED] = INC_W'(fsync_mon_stat.lock_gained);
    count_inc[CNT_LOCK_LOST] = INC_W'(fsync_mon_stat.lock_lost);
    count_inc[CNT_SB_MISS] = INC_W'(fsync_mon_stat.sb_miss);
    count_inc[CNT_EVM_SF] = INC_W'(demap_mon_stat.sf_done);
    count_inc[CNT_SLIPS_X] = widen(slip_mon_stat.slips[0]);
    count_inc[CNT_SLIPS_Y] = widen(slip_mon_stat.slips[1]);
    count_inc[CNT_PILOT_FAIL_X] = widen(slip_mon_stat.pilot_fail[0]);
    count_inc[CNT_PILOT_FAIL_Y] = widen(slip_mon_stat.pilot_fail[1]);
    count_inc[CNT_SEG_ERASED] = widen(slip_mon_stat.seg_erased[0]) +
        widen(slip_mon_stat.seg_erased[1]) + INC_W'(xout_mon_stat.end_fail[0]) +
        INC_W'(xout_mon_stat.end_fail[1]);
    count_inc[CNT_PILOT_BIT_ERR_X] = widen(demap_mon_stat.pilot_bit_err[0]);
    count_inc[CNT_PILOT_BIT_ERR_Y] = widen(demap_mon_stat.pilot_bit_err[1]);
    count_inc[CNT_LLR_CLIP] = widen(demap_mon_stat.llr_clip[0]) + widen(demap_mon_stat.llr_clip[1]);
    count_inc[CNT_C_SAT] = INC_W'(iq_mon_stat.sat[0]) + INC_W'(iq_mon_stat.sat[1]);
    count_inc[CNT_SKEW_SAT] = INC_W'(skew_mon_stat.sat[0]) + INC_W'(skew_mon_stat.sat[1]);
    if (pll_mon_stat.valid) begin
      count_inc[CNT_PLL_SYM_X] = pll_mon_stat.count[0];
      count_inc[CNT_PLL_SYM_Y] = pll_mon_stat.count[1];
    end

    acc_inc = '0;
    if (pll_mon_stat.valid) begin
      acc_inc[ACC_PLL_ERR_X] = pll_mon_stat.err_sq[0];
      acc_inc[ACC_PLL_ERR_Y] = pll_mon_stat.err_sq[1];
    end
    acc_inc[ACC_EVM_ERR_X] = demap_mon_stat.evm_err[0];
    acc_inc[ACC_EVM_ERR_Y] = demap_mon_stat.evm_err[1];
    acc_inc[ACC_EVM_REF_X] = demap_mon_stat.evm_ref[0];
    acc_inc[ACC_EVM_REF_Y] = demap_mon_stat.evm_ref[1];

    event_now = '0;
    event_now[IRQ_LOCK_GAINED] = fsync_mon_stat.lock_gained;
    event_now[IRQ_LOCK_LOST] = fsync_mon_stat.lock_lost;
    event_now[IRQ_SF_DROPPED] = xin_mon_stat.sf_dropped;
    event_now[IRQ_SF_ABANDONED] = xin_mon_stat.sf_abandoned;
    event_now[IRQ_SLIP] = |slip_mon_stat.slips;
    event_now[IRQ_PILOT_FAIL] = |slip_mon_stat.pilot_fail;
    event_now[IRQ_FOE_RANGE] = foe_mon_stat.out_of_range;
    event_now[IRQ_C_SAT] = |iq_mon_stat.sat;
    event_now[IRQ_SKEW_SAT] = |skew_mon_stat.sat;
    event_now[IRQ_LLR_CLIP] = |demap_mon_stat.llr_clip;
  end

  // input stage
  logic [COUNTERS-1:0][INC_W-1:0] count_inc_q;
  logic [ACCS-1:0][ACC_W-1:0] acc_inc_q;
  logic [EVENT_W-1:0] event_q;
  logic snapshot_q;
  cmat_t [POLS-1:0] c_q;
  logic [POLS*2*SKEW_TAPS-1:0][TAP_W-1:0] taps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_inc_q <= '0;
      acc_inc_q <= '0;
      event_q <= '0;
      snapshot_q <= 1'b0;
      c_q <= '0;
      taps_q <= '0;
    end else begin
      count_inc_q <= count_inc;
      acc_inc_q <= acc_inc;
      event_q <= event_now;
      snapshot_q <= regs_mon_snapshot;
      c_q <= iq_mon_stat.c;
      taps_q <= skew_mon_stat.taps;
    end
  end

  assign mon_regs_event = event_q;

  // live counters and snapshots
  logic [COUNTERS-1:0][DATA_W-1:0] count_live_q;
  logic [COUNTERS-1:0][DATA_W-1:0] count_snap_q;
  logic [ACCS-1:0][ACC_W-1:0] acc_live_q;
  logic [ACCS-1:0][ACC_W-1:0] acc_snap_q;

  for (genvar index = 0; index < COUNTERS; index++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_live_q[index] <= '0;
      end else if (snapshot_q) begin
        count_live_q[index] <= DATA_W'(count_inc_q[index]);
      end else if (|count_inc_q[index]) begin
        count_live_q[index] <= count_add(count_live_q[index], count_inc_q[index]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_snap_q[index] <= '0;
      end else if (snapshot_q) begin
        count_snap_q[index] <= count_live_q[index];
      end
    end
  end

  for (genvar index = 0; index < ACCS; index++) begin : g_acc
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_live_q[index] <= '0;
      end else if (snapshot_q) begin
        acc_live_q[index] <= acc_inc_q[index];
      end else if (|acc_inc_q[index]) begin
        acc_live_q[index] <= acc_add(acc_live_q[index], acc_inc_q[index]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_snap_q[index] <= '0;
      end else if (snapshot_q) begin
        acc_snap_q[index] <= acc_live_q[index];
      end
    end
  end

  // read data
  // The words sit in a table indexed by the word address, so that the read on the path from
  // regs_mon_word to prdata is a balanced mux of six levels rather than a chain of compares.
  logic [2**INDEX_W-1:0][DATA_W-1:0] read_table;

  always_comb begin
    read_table = '0;
    for (int word = 0; word < C_WORDS; word++) begin
      read_table[WORD_C_READ+INDEX_W'(word)] = {c_q[word/2][2*(word%2)+1], c_q[word/2][2*(word%2)]};
    end
    for (int pair = 0; pair < TAP_WORDS; pair++) begin
      read_table[WORD_TAP_READ+INDEX_W'(pair)][TAP_W-1:0] = taps_q[2*pair];
      read_table[WORD_TAP_READ+INDEX_W'(pair)][16+:TAP_W] = taps_q[2*pair+1];
    end
    for (int index = 0; index < COUNTERS; index++) begin
      read_table[WORD_COUNTER+INDEX_W'(index)] = count_snap_q[index];
    end
    for (int index = 0; index < ACCS; index++) begin
      read_table[WORD_COUNTER+INDEX_W'(COUNTERS+2*index)] = acc_snap_q[index][DATA_W-1:0];
      read_table[WORD_COUNTER+INDEX_W'(COUNTERS+2*index+1)] =
          DATA_W'(acc_snap_q[index][ACC_W-1:DATA_W]);
    end
  end

  assign mon_regs_rdata = read_table[regs_mon_word];

endmodule
