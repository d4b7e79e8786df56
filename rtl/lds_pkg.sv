`ifndef LDS_LANES
`define LDS_LANES 128
`endif
`ifndef LDS_S_MAX
`define LDS_S_MAX 512
`endif

package lds_pkg;

  // build size
  localparam int unsigned LANES = `LDS_LANES;
  localparam int unsigned S_MAX = `LDS_S_MAX;
  localparam int unsigned POLS = 2;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned SYM_W = $clog2(S_MAX);
  localparam int unsigned BEAT_W = $clog2(S_MAX);
  localparam int unsigned CNT_W = $clog2(2 * LANES + 1);

  // framing
  localparam int unsigned HEAD_PILOTS = 4;
  localparam int unsigned P_MIN = 32;
  localparam int unsigned SEG_MAX = (S_MAX >= P_MIN) ? S_MAX / P_MIN : 1;
  localparam int unsigned SEG_W = (SEG_MAX > 1) ? $clog2(SEG_MAX) : 1;
  localparam int unsigned LFSR_W = 15;
  localparam int unsigned TAIL_DEPTH = 4;
  // heads of the next superframe that make the tail status
  localparam int unsigned TAIL_HEADS = 3;

  // word widths
  localparam int unsigned IQ_W = 10;
  localparam int unsigned PQ_W = 12;
  localparam int unsigned C_W = 16;
  localparam int unsigned C_FRAC = 14;
  localparam int unsigned PHASE_W = 20;
  localparam int unsigned END_W = 9;
  // BPS misfit per symbol, the least window sum with its low bits dropped, saturated
  localparam int unsigned FIT_W = 7;
  localparam int unsigned FIT_SHIFT = 3;
  localparam int unsigned FREQ_W = 18;
  localparam int unsigned TRIG_IDX_W = 10;
  localparam int unsigned TRIG_W = 12;
  localparam int unsigned TRIG_FRAC = 11;
  localparam int unsigned TAP_W = 12;
  localparam int unsigned TAP_FRAC = 10;
  localparam int unsigned SKEW_TAPS = 7;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned LLR_N = 6;
  localparam int unsigned NOISE_W = 16;
  localparam int unsigned ACC_W = 48;

  // formats
  typedef enum logic [1:0] {
    FMT_QPSK  = 2'd0,
    FMT_QAM16 = 2'd1,
    FMT_QAM64 = 2'd2
  } fmt_e;

  typedef enum logic [1:0] {
    PSEL_32  = 2'd0,
    PSEL_64  = 2'd1,
    PSEL_128 = 2'd2
  } p_sel_e;

  typedef enum logic [1:0] {
    SYNC_HUNT   = 2'd0,
    SYNC_VERIFY = 2'd1,
    SYNC_LOCK   = 2'd2
  } sync_state_e;

  // run-time configuration, one copy per superframe in flight
  typedef struct packed {
    fmt_e fmt;
    logic s_half;
    p_sel_e p_sel;
    logic [LFSR_W-1:0] seed;
    logic [3:0] sync_k;
    logic [3:0] sync_l;
    logic [7:0] hunt_thr;
    logic [7:0] check_thr;
    logic foe_track;
    logic [3:0] foe_shift;
    logic [3:0] pll_kp;
    logic [3:0] pll_ki;
    logic pll_joint;
    logic bps_b16;
    logic bps_narrow;
    logic [5:0] bps_m;
    logic [3:0] iq_mu;
    logic [POLS-1:0] iq_freeze;
    logic iq_load;
    logic [POLS-1:0][3:0][C_W-1:0] iq_c;
    logic [3:0] skew_mu;
    logic skew_freeze;
    logic skew_load;
    logic [POLS-1:0][1:0][SKEW_TAPS-1:0][TAP_W-1:0] skew_taps;
    logic [7:0] llr_scale;
    logic [NOISE_W-1:0] noise_default;
  } cfg_t;

  // symbols
  typedef struct packed {
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } iq_t;

  typedef iq_t [LANES-1:0] pol_iq_t;

  typedef struct packed {
    pol_iq_t y;
    pol_iq_t x;
  } beat_t;

  typedef struct packed {
    logic signed [PQ_W-1:0] q;
    logic signed [PQ_W-1:0] i;
  } cplx_t;

  typedef struct packed {
    cplx_t q;
    cplx_t p;
  } pq_t;

  typedef pq_t [LANES-1:0] pol_pq_t;

  typedef struct packed {
    pol_pq_t y;
    pol_pq_t x;
  } lanes_pq_t;

  typedef cplx_t [LANES-1:0] pol_cplx_t;

  typedef struct packed {
    pol_cplx_t y;
    pol_cplx_t x;
  } beat_cplx_t;

  // per-superframe header, valid with sof and held until the next sof
  typedef struct packed {
    cfg_t cfg;
    logic first_after_lock;
    logic signed [FREQ_W-1:0] foe_delta;
  } sf_hdr_t;

  // natural-order stream behind fsync and foe
  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic [BEAT_W-1:0] beat;
    logic sb_first;
    logic sb_miss;
    logic [LFSR_W-1:0] sb_lfsr;
    beat_t data;
  } nat_t;

  // raw head pilots and de-rotation phase, tapped at the foe input for the head-phase estimator
  typedef struct packed {
    logic valid;
    logic sof;
    logic sb_first;
    logic [BEAT_W-1:0] beat;
    logic [PHASE_W-1:0] phase;
    logic signed [FREQ_W-1:0] freq;
    iq_t [POLS-1:0][HEAD_PILOTS-1:0] head;
    logic [LFSR_W-1:0] sb_lfsr;
  } head_tap_t;

  // superframe tag held with each transposer buffer
  typedef struct packed {
    sf_hdr_t hdr;
    logic [LANES-1:0] sb_miss;
    logic [LANES-1:0][LFSR_W-1:0] sb_lfsr;
  } sf_tag_t;

  // lane-order control, common to every lane
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [SYM_W-1:0] j;
    logic buf_id;
  } lane_ctl_t;

  // side table write from lds_slip, the cut and the foreign pilots are valid with last
  typedef struct packed {
    logic valid;
    logic last;
    logic [SEG_W-1:0] seg;
    logic [POLS-1:0][LANES-1:0][1:0] turn;
    logic [POLS-1:0][LANES-1:0] erase;
    logic [POLS-1:0][LANES-1:0][SEG_W:0] cut;
    logic [POLS-1:0][LANES-1:0] foreign;
  } side_wr_t;

  // tail status of a written superframe, the head check that follows it
  typedef struct packed {
    logic valid;
    logic miss;
  } tail_t;

  // end check, phases in 1/512 turn, failing from 1/8 turn on either side and from 7/64 turn in 64-QAM
  localparam int unsigned END_LOW = 64;
  localparam int unsigned END_HIGH = 448;
  localparam int unsigned END_LOW_QAM64 = 56;
  localparam int unsigned END_HIGH_QAM64 = 456;

  function automatic logic end_check_fails(input logic [END_W-1:0] sum, input logic qam64);
    return qam64 ? sum >= END_W'(END_LOW_QAM64) && sum < END_W'(END_HIGH_QAM64) :
        sum >= END_W'(END_LOW) && sum < END_W'(END_HIGH);
  endfunction

  typedef logic [POLS-1:0][LANES-1:0][END_W-1:0] angles_t;
  typedef logic [POLS-1:0][LANES-1:0][FIT_W-1:0] fits_t;

  // lock flags of the PLL lanes, one for the even and one for the odd segments
  typedef logic [POLS-1:0][LANES-1:0][1:0] lock_flags_t;

  typedef struct packed {
    logic valid;
    logic [POLS-1:0][LANES-1:0] fail;
    logic [POLS-1:0][LANES-1:0] drift;
    logic [POLS-1:0][END_W-1:0] phase;
  } end_wr_t;

  typedef struct packed {
    logic valid;
    logic [POLS-1:0][END_W-1:0] phase;
  } sof_head_t;

  // natural-order corrected stream behind xpose_out and skew
  typedef struct packed {
    logic valid;
    logic sof;
    logic eof;
    logic [BEAT_W-1:0] beat;
    logic [LANES-1:0] pilot;
    logic [POLS-1:0][LANES-1:0] erase;
    beat_cplx_t data;
  } out_t;

  // C matrix of one polarization, row-major c00 c01 c10 c11
  typedef logic signed [3:0][C_W-1:0] cmat_t;

  // monitor inputs
  typedef struct packed {
    sync_state_e state;
    logic lock_gained;
    logic lock_lost;
    logic sb_miss;
    logic reacquired;
  } fsync_stat_t;

  typedef struct packed {
    logic signed [FREQ_W-1:0] word;
    logic out_of_range;
    logic update;
    logic checked;
    logic disagree;
    logic failed;
  } foe_stat_t;

  typedef struct packed {
    logic sf_written;
    logic sf_dropped;
    logic sf_abandoned;
  } xin_stat_t;

  typedef struct packed {
    logic valid;
    logic [POLS-1:0][ACC_W-1:0] err_sq;
    logic [POLS-1:0][15:0] count;
  } pll_stat_t;

  typedef struct packed {
    logic [POLS-1:0] sat;
    logic [POLS-1:0] update;
    cmat_t [POLS-1:0] c;
  } iq_stat_t;

  typedef struct packed {
    logic [POLS-1:0][CNT_W-1:0] slips;
    logic [POLS-1:0][CNT_W-1:0] pilot_fail;
    logic [POLS-1:0][CNT_W-1:0] seg_erased;
  } slip_stat_t;

  typedef struct packed {
    logic [POLS-1:0] end_fail;
  } xout_stat_t;

  typedef struct packed {
    logic [POLS-1:0] sat;
    logic [POLS-1:0][1:0][SKEW_TAPS-1:0][TAP_W-1:0] taps;
  } skew_stat_t;

  typedef struct packed {
    logic sf_done;
    logic [POLS-1:0][ACC_W-1:0] evm_err;
    logic [POLS-1:0][ACC_W-1:0] evm_ref;
    logic [POLS-1:0][CNT_W-1:0] pilot_bit_err;
    logic [POLS-1:0][CNT_W-1:0] llr_clip;
    logic [POLS-1:0][NOISE_W-1:0] noise_var;
  } demap_stat_t;

  // framing helpers
  function automatic int unsigned s_len(input logic s_half);
    return s_half ? S_MAX / 2 : S_MAX;
  endfunction

  function automatic int unsigned p_len(input p_sel_e p_sel);
    case (p_sel)
      PSEL_64: return 64;
      PSEL_128: return 128;
      default: return 32;
    endcase
  endfunction

  // grid unit as a power of two at the block input, and the pilot ring
  function automatic int unsigned grid_shift(input fmt_e fmt);
    case (fmt)
      FMT_QAM16: return 5;
      FMT_QAM64: return 4;
      default: return 6;
    endcase
  endfunction

  function automatic int unsigned outer_level(input fmt_e fmt);
    case (fmt)
      FMT_QAM16: return 3;
      FMT_QAM64: return 7;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned bits_per_dim(input fmt_e fmt);
    case (fmt)
      FMT_QAM16: return 2;
      FMT_QAM64: return 3;
      default: return 1;
    endcase
  endfunction

  // one step of x^15 + x^14 + 1
  function automatic logic [LFSR_W-1:0] lfsr_next(input logic [LFSR_W-1:0] state);
    return {state[LFSR_W-2:0], state[14] ^ state[13]};
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_advance(input logic [LFSR_W-1:0] state,
                                                     input int unsigned steps);
    logic [LFSR_W-1:0] next;
    next = state;
    for (int unsigned step = 0; step < steps; step++) begin
      next = lfsr_next(next);
    end
    return next;
  endfunction

endpackage
