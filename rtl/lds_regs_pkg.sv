package lds_regs_pkg;

  import lds_pkg::*;

  localparam int unsigned DATA_W = 32;
  localparam int unsigned WORD_ADDR_W = 10;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4C44_5331;

  // pages of 64 words
  localparam logic [3:0] PAGE_SHADOW = 4'd0;
  localparam logic [3:0] PAGE_CONTROL = 4'd1;
  localparam logic [3:0] PAGE_ACTIVE = 4'd2;

  // words of the shadow and active pages
  localparam logic [INDEX_W-1:0] WORD_ID = 6'd0;
  localparam logic [INDEX_W-1:0] WORD_BUILD = 6'd1;
  localparam logic [INDEX_W-1:0] WORD_FRAME = 6'd4;
  localparam logic [INDEX_W-1:0] WORD_SEED = 6'd5;
  localparam logic [INDEX_W-1:0] WORD_SYNC = 6'd6;
  localparam logic [INDEX_W-1:0] WORD_FOE = 6'd7;
  localparam logic [INDEX_W-1:0] WORD_PLL = 6'd8;
  localparam logic [INDEX_W-1:0] WORD_BPS = 6'd9;
  localparam logic [INDEX_W-1:0] WORD_IQ = 6'd10;
  localparam logic [INDEX_W-1:0] WORD_C_X0 = 6'd12;
  localparam logic [INDEX_W-1:0] WORD_C_X1 = 6'd13;
  localparam logic [INDEX_W-1:0] WORD_C_Y0 = 6'd14;
  localparam logic [INDEX_W-1:0] WORD_C_Y1 = 6'd15;
  localparam logic [INDEX_W-1:0] WORD_SKEW = 6'd16;
  localparam logic [INDEX_W-1:0] WORD_DEMAP = 6'd17;
  localparam logic [INDEX_W-1:0] WORD_TAP = 6'd32;
  localparam int unsigned TAP_WORDS = POLS * 2 * SKEW_TAPS / 2;

  // words of the control page
  localparam logic [INDEX_W-1:0] WORD_COMMIT = 6'd0;
  localparam logic [INDEX_W-1:0] WORD_STATUS = 6'd1;
  localparam logic [INDEX_W-1:0] WORD_IRQ_STATUS = 6'd2;
  localparam logic [INDEX_W-1:0] WORD_IRQ_ENABLE = 6'd3;
  localparam logic [INDEX_W-1:0] WORD_SNAPSHOT = 6'd4;
  localparam logic [INDEX_W-1:0] WORD_FOE_WORD = 6'd5;
  localparam logic [INDEX_W-1:0] WORD_C_READ = 6'd8;
  localparam logic [INDEX_W-1:0] WORD_TAP_READ = 6'd16;
  localparam logic [INDEX_W-1:0] WORD_COUNTER = 6'd32;
  localparam int unsigned C_WORDS = POLS * 2;

  // irq status bits
  localparam int unsigned IRQ_W = 11;
  localparam int unsigned EVENT_W = 10;
  localparam int unsigned IRQ_LOCK_GAINED = 0;
  localparam int unsigned IRQ_LOCK_LOST = 1;
  localparam int unsigned IRQ_SF_DROPPED = 2;
  localparam int unsigned IRQ_SF_ABANDONED = 3;
  localparam int unsigned IRQ_SLIP = 4;
  localparam int unsigned IRQ_PILOT_FAIL = 5;
  localparam int unsigned IRQ_FOE_RANGE = 6;
  localparam int unsigned IRQ_C_SAT = 7;
  localparam int unsigned IRQ_SKEW_SAT = 8;
  localparam int unsigned IRQ_LLR_CLIP = 9;
  localparam int unsigned IRQ_COMMIT = 10;

  // 32-bit counters, word index from 0x180
  localparam int unsigned COUNTERS = 20;
  localparam int unsigned INC_W = 16;
  localparam int unsigned CNT_SF_WRITTEN = 0;
  localparam int unsigned CNT_SF_DROPPED = 1;
  localparam int unsigned CNT_SF_ABANDONED = 2;
  localparam int unsigned CNT_SF_OUT = 3;
  localparam int unsigned CNT_LOCK_GAINED = 4;
  localparam int unsigned CNT_LOCK_LOST = 5;
  localparam int unsigned CNT_SB_MISS = 6;
  localparam int unsigned CNT_EVM_SF = 7;
  localparam int unsigned CNT_SLIPS_X = 8;
  localparam int unsigned CNT_SLIPS_Y = 9;
  localparam int unsigned CNT_PILOT_FAIL_X = 10;
  localparam int unsigned CNT_PILOT_FAIL_Y = 11;
  localparam int unsigned CNT_SEG_ERASED = 12;
  localparam int unsigned CNT_PILOT_BIT_ERR_X = 13;
  localparam int unsigned CNT_PILOT_BIT_ERR_Y = 14;
  localparam int unsigned CNT_LLR_CLIP = 15;
  localparam int unsigned CNT_C_SAT = 16;
  localparam int unsigned CNT_SKEW_SAT = 17;
  localparam int unsigned CNT_PLL_SYM_X = 18;
  localparam int unsigned CNT_PLL_SYM_Y = 19;

  // 48-bit accumulators, two words each after the counters
  localparam int unsigned ACCS = 6;
  localparam int unsigned ACC_PLL_ERR_X = 0;
  localparam int unsigned ACC_PLL_ERR_Y = 1;
  localparam int unsigned ACC_EVM_ERR_X = 2;
  localparam int unsigned ACC_EVM_ERR_Y = 3;
  localparam int unsigned ACC_EVM_REF_X = 4;
  localparam int unsigned ACC_EVM_REF_Y = 5;

endpackage
