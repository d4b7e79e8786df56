// the unit testbenches set a smaller lane group, so that they run several command copies
`ifndef LDS_BPS_CMD_GROUP
`define LDS_BPS_CMD_GROUP 8
`endif
package lds_bps_pkg;

  import lds_pkg::*;

  localparam int unsigned PHASES = 32;
  localparam int unsigned SLOTS = PHASES / 2;
  localparam int unsigned POS_W = $clog2(PHASES);
  localparam int unsigned M_MAX = 48;
  localparam int unsigned HALF_W = 5;
  localparam int unsigned ROW_W = $clog2(M_MAX);
  localparam int unsigned COEF_W = 11;
  localparam int unsigned COEF_FRAC = 10;

  // test arithmetic, grid unit 2^TEST_FRAC
  localparam int unsigned TEST_FRAC = 4;
  localparam int unsigned TEST_W = 9;
  localparam int unsigned TEST_COEF_FRAC = 8;
  localparam int unsigned TEST_COEF_W = TEST_COEF_FRAC + 1;
  localparam int unsigned Z_W = TEST_W + 1;
  localparam int unsigned ERR_FRAC = 4;
  localparam int unsigned ERR_W = 5;
  localparam int unsigned DIST_FRAC = 4;
  localparam int unsigned DIST_W = 6;
  localparam int unsigned DIST_MAX = (1 << DIST_W) - 1;
  localparam int unsigned NARROW_DIST_MAX = (1 << (DIST_W - 1)) - 1;
  localparam int unsigned SUM_W = $clog2(M_MAX * DIST_MAX + 1);
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned DELAY_MAX = M_MAX / 2 - 8;
  localparam int unsigned DELAY_TAP_W = $clog2(DELAY_MAX + 1);
  localparam int unsigned HOLD_DEPTH = 32;
  localparam int unsigned HOLD_W = $clog2(HOLD_DEPTH);
  localparam int unsigned HOLD_AHEAD = 2;
  localparam int unsigned LATENCY = 35;

  // lanes per registered copy of the lane command
  localparam int unsigned CMD_GROUP = (LANES < `LDS_BPS_CMD_GROUP) ? LANES : `LDS_BPS_CMD_GROUP;
  localparam int unsigned CMD_GROUPS = LANES / CMD_GROUP;

  // stage of each step, in cycles after the input
  localparam int unsigned STAGE_TEST = 1;
  localparam int unsigned STAGE_ERR = 2;
  localparam int unsigned STAGE_DIST = 3;
  localparam int unsigned STAGE_SUM = 4;
  localparam int unsigned STAGE_UNWRAP = 31;
  localparam int unsigned STAGE_COEF = 32;
  localparam int unsigned STAGE_ROTATE = 33;
  localparam int unsigned STAGE_TURN = 34;

  typedef struct packed {
    logic [COEF_W-1:0] cos_value;
    logic [COEF_W-1:0] sin_value;
  } coef_t;

  // round(1024 cos(k pi/256)) and round(1024 sin(k pi/256))
  function automatic coef_t coef(input logic [INDEX_W-1:0] index);
    case (index)
      6'd0: return '{cos_value: 11'd1024, sin_value: 11'd0};
      6'd1: return '{cos_value: 11'd1024, sin_value: 11'd13};
      6'd2: return '{cos_value: 11'd1024, sin_value: 11'd25};
      6'd3: return '{cos_value: 11'd1023, sin_value: 11'd38};
      6'd4: return '{cos_value: 11'd1023, sin_value: 11'd50};
      6'd5: return '{cos_value: 11'd1022, sin_value: 11'd63};
      6'd6: return '{cos_value: 11'd1021, sin_value: 11'd75};
      6'd7: return '{cos_value: 11'd1020, sin_value: 11'd88};
      6'd8: return '{cos_value: 11'd1019, sin_value: 11'd100};
      6'd9: return '{cos_value: 11'd1018, sin_value: 11'd113};
      6'd10: return '{cos_value: 11'd1016, sin_value: 11'd125};
      6'd11: return '{cos_value: 11'd1015, sin_value: 11'd138};
      6'd12: return '{cos_value: 11'd1013, sin_value: 11'd150};
      6'd13: return '{cos_value: 11'd1011, sin_value: 11'd163};
      6'd14: return '{cos_value: 11'd1009, sin_value: 11'd175};
      6'd15: return '{cos_value: 11'd1007, sin_value: 11'd187};
      6'd16: return '{cos_value: 11'd1004, sin_value: 11'd200};
      6'd17: return '{cos_value: 11'd1002, sin_value: 11'd212};
      6'd18: return '{cos_value: 11'd999, sin_value: 11'd224};
      6'd19: return '{cos_value: 11'd996, sin_value: 11'd237};
      6'd20: return '{cos_value: 11'd993, sin_value: 11'd249};
      6'd21: return '{cos_value: 11'd990, sin_value: 11'd261};
      6'd22: return '{cos_value: 11'd987, sin_value: 11'd273};
      6'd23: return '{cos_value: 11'd983, sin_value: 11'd285};
      6'd24: return '{cos_value: 11'd980, sin_value: 11'd297};
      6'd25: return '{cos_value: 11'd976, sin_value: 11'd309};
      6'd26: return '{cos_value: 11'd972, sin_value: 11'd321};
      6'd27: return '{cos_value: 11'd968, sin_value: 11'd333};
      6'd28: return '{cos_value: 11'd964, sin_value: 11'd345};
      6'd29: return '{cos_value: 11'd960, sin_value: 11'd357};
      6'd30: return '{cos_value: 11'd955, sin_value: 11'd369};
      6'd31: return '{cos_value: 11'd951, sin_value: 11'd380};
      6'd32: return '{cos_value: 11'd946, sin_value: 11'd392};
      6'd33: return '{cos_value: 11'd941, sin_value: 11'd403};
      6'd34: return '{cos_value: 11'd936, sin_value: 11'd415};
      6'd35: return '{cos_value: 11'd931, sin_value: 11'd426};
      6'd36: return '{cos_value: 11'd926, sin_value: 11'd438};
      6'd37: return '{cos_value: 11'd920, sin_value: 11'd449};
      6'd38: return '{cos_value: 11'd915, sin_value: 11'd460};
      6'd39: return '{cos_value: 11'd909, sin_value: 11'd472};
      6'd40: return '{cos_value: 11'd903, sin_value: 11'd483};
      6'd41: return '{cos_value: 11'd897, sin_value: 11'd494};
      6'd42: return '{cos_value: 11'd891, sin_value: 11'd505};
      6'd43: return '{cos_value: 11'd885, sin_value: 11'd516};
      6'd44: return '{cos_value: 11'd878, sin_value: 11'd526};
      6'd45: return '{cos_value: 11'd872, sin_value: 11'd537};
      6'd46: return '{cos_value: 11'd865, sin_value: 11'd548};
      6'd47: return '{cos_value: 11'd858, sin_value: 11'd558};
      6'd48: return '{cos_value: 11'd851, sin_value: 11'd569};
      6'd49: return '{cos_value: 11'd844, sin_value: 11'd579};
      6'd50: return '{cos_value: 11'd837, sin_value: 11'd590};
      6'd51: return '{cos_value: 11'd830, sin_value: 11'd600};
      6'd52: return '{cos_value: 11'd822, sin_value: 11'd610};
      6'd53: return '{cos_value: 11'd815, sin_value: 11'd620};
      6'd54: return '{cos_value: 11'd807, sin_value: 11'd630};
      6'd55: return '{cos_value: 11'd799, sin_value: 11'd640};
      6'd56: return '{cos_value: 11'd792, sin_value: 11'd650};
      6'd57: return '{cos_value: 11'd784, sin_value: 11'd659};
      6'd58: return '{cos_value: 11'd775, sin_value: 11'd669};
      6'd59: return '{cos_value: 11'd767, sin_value: 11'd678};
      6'd60: return '{cos_value: 11'd759, sin_value: 11'd688};
      6'd61: return '{cos_value: 11'd750, sin_value: 11'd697};
      6'd62: return '{cos_value: 11'd742, sin_value: 11'd706};
      6'd63: return '{cos_value: 11'd733, sin_value: 11'd715};
      default: return '{cos_value: '0, sin_value: '0};
    endcase
  endfunction

  localparam int unsigned SHIFTS = 3;
  localparam int unsigned CSD_W = TEST_COEF_W + 1;

  typedef struct packed {
    logic [TEST_COEF_W-1:0] cos_value;
    logic [TEST_COEF_W-1:0] sin_value;
  } test_coef_t;

  // canonical signed digits, one position more than the value
  typedef struct packed {
    logic [CSD_W-1:0] plus;
    logic [CSD_W-1:0] minus;
  } csd_t;

  // nonzero digits only, lowest position first
  localparam int unsigned TERMS_MAX = (CSD_W + 1) / 2;
  localparam int unsigned TERM_POS_W = $clog2(CSD_W);

  typedef struct packed {
    logic [TERMS_MAX-1:0][TERM_POS_W-1:0] position;
    logic [TERMS_MAX-1:0] minus;
    logic [$clog2(TERMS_MAX+1)-1:0] count;
  } csd_terms_t;

  typedef struct packed {
    csd_terms_t cos_terms;
    csd_terms_t sin_terms;
  } coef_csd_t;

  typedef coef_csd_t [SLOTS-1:0] slot_csd_t;
  typedef coef_t [(1 << INDEX_W)-1:0] coef_table_t;

  // test coefficients are the table values rounded to TEST_COEF_FRAC fraction bits
  function automatic test_coef_t test_coef(input logic [INDEX_W-1:0] index);
    coef_t full;
    test_coef_t result;
    full = coef(index);
    result.cos_value = TEST_COEF_W'((COEF_W'(1 << (COEF_FRAC - TEST_COEF_FRAC - 1)) + full.cos_value)
                                    >> (COEF_FRAC - TEST_COEF_FRAC));
    result.sin_value = TEST_COEF_W'((COEF_W'(1 << (COEF_FRAC - TEST_COEF_FRAC - 1)) + full.sin_value)
                                    >> (COEF_FRAC - TEST_COEF_FRAC));
    return result;
  endfunction

  function automatic csd_t csd(input logic [TEST_COEF_W-1:0] value);
    csd_t digits;
    logic [CSD_W:0] rest;
    digits = '0;
    rest   = (CSD_W + 1)'(value);
    for (int position = 0; position < CSD_W; position++) begin
      if (rest[1:0] == 2'b11) begin
        digits.minus[position] = 1'b1;
        rest = rest + 1'b1;
      end else if (rest[0]) begin
        digits.plus[position] = 1'b1;
        rest = rest - 1'b1;
      end
      rest = rest >> 1;
    end
    return digits;
  endfunction

  function automatic csd_terms_t csd_terms(input logic [TEST_COEF_W-1:0] value);
    csd_t digits;
    csd_terms_t terms;
    digits = csd(value);
    terms  = '0;
    for (int position = 0; position < CSD_W; position++) begin
      if (digits.plus[position] || digits.minus[position]) begin
        terms.position[terms.count] = TERM_POS_W'(position);
        terms.minus[terms.count] = digits.minus[position];
        terms.count = terms.count + 1'b1;
      end
    end
    return terms;
  endfunction

  // slot i tests the magnitude (2 i + 1) 2^shift pi/256, zero where unused
  function automatic slot_csd_t [SHIFTS-1:0] slot_csd_table();
    slot_csd_t [SHIFTS-1:0] table_value;
    for (int unsigned shift = 0; shift < SHIFTS; shift++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        int unsigned index;
        test_coef_t  value;
        index = (2 * slot + 1) << shift;
        value = (index < (1 << INDEX_W)) ? test_coef(INDEX_W'(index)) : '0;
        table_value[shift][slot].cos_terms = csd_terms(value.cos_value);
        table_value[shift][slot].sin_terms = csd_terms(value.sin_value);
      end
    end
    return table_value;
  endfunction

  function automatic coef_table_t coef_table();
    coef_table_t table_value;
    for (int unsigned index = 0; index < (1 << INDEX_W); index++) begin
      table_value[index] = coef(INDEX_W'(index));
    end
    return table_value;
  endfunction

  localparam slot_csd_t [SHIFTS-1:0] SLOT_CSD = slot_csd_table();
  localparam coef_table_t COEF_TABLE = coef_table();

  function automatic logic [1:0] phase_shift(input logic b16, input logic narrow);
    return {1'b0, b16} + {1'b0, !narrow};
  endfunction

  // commands from the shared control, each valid in the cycle it is used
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
  } lane_cmd_t;

endpackage
