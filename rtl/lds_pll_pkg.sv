package lds_pll_pkg;

  import lds_pkg::*;

  // lane word widths
  localparam int unsigned ERR_W = 18;
  localparam int unsigned FILT_W = ERR_W + 1;
  localparam int unsigned INTEG_W = 26;
  localparam int unsigned INTEG_FRAC = 8;
  localparam int unsigned RECIP_W = 10;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned PRE_W = C_W + IQ_W + 1;
  localparam int unsigned ROT_W = 2 * TRIG_W + 1;

  // table index offset, held in the lane phase register
  localparam logic [PHASE_W-1:0] INDEX_OFFSET = PHASE_W'(1 << (PHASE_W - TRIG_IDX_W - 1));

  // lanes that share one copy of the lane control and of C
  localparam int unsigned CONTROL_LANES = (LANES < 8) ? LANES : 8;
  localparam int unsigned CONTROL_COPIES = LANES / CONTROL_LANES;

  // head phase
  localparam int unsigned HEAD_SUM_W = IQ_W + 4;
  localparam int unsigned HEAD_PRODUCT_W = 2 * IQ_W + 2;

  // the pair test turns back (freq >>> 7) / 1304 radians, 2^20 / (2 pi 2^7) = 1303.8
  localparam int unsigned HEAD_TURN_SHIFT = 7;
  localparam int unsigned HEAD_TURN_GAIN = 1304;
  localparam int unsigned HEAD_PAIR_SHIFT = 10;
  localparam int unsigned HEAD_ITERATIONS = 12;
  localparam int unsigned HEAD_STAGE_ITERATIONS = 2;
  localparam int unsigned HEAD_CORDIC_LATENCY = 1 + (HEAD_ITERATIONS + HEAD_STAGE_ITERATIONS - 1) /
      HEAD_STAGE_ITERATIONS;
  localparam int unsigned HEAD_PAIR_W = HEAD_SUM_W - 1;
  localparam int unsigned HEAD_STEP_W = FREQ_W - HEAD_TURN_SHIFT;

  // stripped pilot, r a*
  typedef struct packed {
    logic signed [HEAD_PAIR_W-1:0] re;
    logic signed [HEAD_PAIR_W-1:0] im;
  } head_pair_t;

  // seed sample point before the end of a superframe
  localparam int unsigned SEED_LEAD = 16;
  localparam int unsigned SF_NUMBER_W = 8;

  // iq estimator
  localparam int unsigned BLOCK = 16;
  localparam int unsigned ERRV_W = PQ_W + 1;
  localparam int unsigned Y_W = 16;
  localparam int unsigned Y_FRAC = 5;
  localparam int unsigned GRAD_W = ERRV_W + Y_W;
  localparam int unsigned GSUM_W = GRAD_W + 5;
  localparam int unsigned STEP_W = C_W + 1;
  localparam int unsigned MU_OFFSET = 4;

  // statistics
  localparam int unsigned SQ_W = 2 * ERR_W;

  // lock detector, a count per segment of errors beyond the bound of the format
  localparam int unsigned LOCK_W = 6;

  // departure of a lane sample from the median of its lane group, the offset that erases at a first departure,
  // and the offset that restarts a lane
  localparam int unsigned DRIFT_GROUP = 16;
  localparam int unsigned DRIFT_BOUND = 196608;
  localparam int unsigned DRIFT_ERASE = 393216;
  localparam int unsigned DRIFT_RESTART = 131072;
  localparam int unsigned DRIFT_KI_MIN = 10;

  // per-stage configuration of the lane pipeline
  typedef struct packed {
    fmt_e fmt;
    logic s_half;
    p_sel_e p_sel;
    logic [3:0] kp;
    logic [3:0] ki;
    logic joint;
    logic [3:0] mu;
    logic [POLS-1:0] freeze;
    logic after_lock;
  } stage_cfg_t;

  // decimated lane sample for the iq estimator
  typedef struct packed {
    logic valid;
    logic [SYM_W-1:0] j;
    fmt_e fmt;
    logic [3:0] mu;
    logic freeze;
    cplx_t z;
    logic signed [LEVEL_W-1:0] level_i;
    logic signed [LEVEL_W-1:0] level_q;
  } iq_sample_t;

  // the lanes use a few fields of the superframe configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stage_cfg_t stage_cfg(input cfg_t cfg);
    stage_cfg_t result;
    result.fmt = cfg.fmt;
    result.s_half = cfg.s_half;
    result.p_sel = cfg.p_sel;
    result.kp = cfg.pll_kp;
    result.ki = cfg.pll_ki;
    result.joint = cfg.pll_joint;
    result.mu = cfg.iq_mu;
    result.freeze = cfg.iq_freeze;
    result.after_lock = 1'b0;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [ERR_W-1:0] lock_error_bound(input fmt_e fmt);
    return (fmt == FMT_QPSK) ? ERR_W'(81920) : ERR_W'(32768);
  endfunction

  // A turning lane keeps its errors nearly as small as a lane in lock in 64-QAM, and in 16-QAM at P of 32 and 64,
  // so the detector is off there.
  function automatic logic lock_enabled(input fmt_e fmt, input p_sel_e p_sel);
    return fmt == FMT_QPSK || (fmt == FMT_QAM16 && p_sel == PSEL_128);
  endfunction

  // Below KI 10 the samples of lanes in lock spread beyond the bounds (about 20 MHz rms at KI 9 against 10 MHz
  // at KI 10), so the check would restart and erase lanes in lock and is off there.
  function automatic logic drift_enabled(input fmt_e fmt, input logic [3:0] ki);
    return fmt != FMT_QPSK && ki >= 4'(DRIFT_KI_MIN);
  endfunction

  function automatic logic [LOCK_W-1:0] lock_count_limit(input fmt_e fmt, input p_sel_e p_sel);
    if (fmt == FMT_QPSK) begin
      case (p_sel)
        PSEL_64:  return LOCK_W'(14);
        PSEL_128: return LOCK_W'(24);
        default:  return LOCK_W'(9);
      endcase
    end
    return LOCK_W'(48);
  endfunction

  // A QPSK lane stays flagged from a flag of its count until two segments in a row count at most the
  // clear limit.
  function automatic logic lock_held(input fmt_e fmt);
    return fmt == FMT_QPSK;
  endfunction

  function automatic logic [LOCK_W-1:0] lock_clear_limit(input p_sel_e p_sel);
    case (p_sel)
      PSEL_64:  return LOCK_W'(8);
      PSEL_128: return LOCK_W'(16);
      default:  return LOCK_W'(3);
    endcase
  endfunction

  // odd decision level of one component, clamped to the format
  function automatic logic signed [LEVEL_W-1:0] slice_level(input logic signed [PQ_W-1:0] value,
                                                            input fmt_e fmt);
    logic signed [PQ_W-1:0] level;
    logic signed [PQ_W-1:0] limit;
    level = value >>> (grid_shift(fmt) + 1);
    limit = PQ_W'(1 << (bits_per_dim(fmt) - 1));
    if (level >= limit) begin
      level = limit - 1;
    end else if (level < -limit) begin
      level = -limit;
    end
    return LEVEL_W'(2 * level + 1);
  endfunction

endpackage
