// Equalizer internal types and fixed-point widths
package tdr_eq_pkg;

  import tdr_pkg::*;

  // Taps
  localparam int OUTPUTS = 2;
  localparam int TAP_EXT_W = 8;
  localparam int MASTER_W = TAP_W + TAP_EXT_W;
  localparam int CENTRE_TAP = TAPS / 2;
  localparam int FILTER_XX = 0;
  localparam int FILTER_XY = 1;
  localparam int FILTER_YX = 2;
  localparam int FILTER_YY = 3;
  // Direct filters at reset: the nine-tap lowpass of the line pulse, DC gain 2.0
  localparam logic signed [TAPS-1:0][MASTER_W-1:0] INIT_DIRECT = {
    MASTER_W'(165590),
    -MASTER_W'(447541),
    -MASTER_W'(176316),
    MASTER_W'(1378849),
    MASTER_W'(2353137),
    MASTER_W'(1378849),
    -MASTER_W'(176316),
    -MASTER_W'(447541),
    MASTER_W'(165590)
  };
  // The same lowpass over sqrt(2), for the start rotated by 45 degrees
  localparam logic signed [TAPS-1:0][MASTER_W-1:0] INIT_ROTATED = {
    MASTER_W'(117090),
    -MASTER_W'(316459),
    -MASTER_W'(124674),
    MASTER_W'(974993),
    MASTER_W'(1663919),
    MASTER_W'(974993),
    -MASTER_W'(124674),
    -MASTER_W'(316459),
    MASTER_W'(117090)
  };

  // Filter arithmetic
  localparam int PRODUCT_W = SMP_W + TAP_W;
  localparam int FILTER_SUM_W = 32;
  localparam int OUT_SHIFT = 13;
  localparam int TAP_GROUP = 4;

  // Error and gradient arithmetic
  localparam int POWER_W = 2 * SYM_W;
  localparam int RADIUS_W = 16;
  localparam int DISTANCE_W = 16;
  localparam int ERROR_W = 16;
  localparam int ERROR_SHIFT = 12;
  localparam int GRAD_PRODUCT_W = ERROR_W + SMP_W;
  localparam int GRAD_W = GRAD_PRODUCT_W + 1;
  localparam int ACC_W = 44;
  localparam int DELTA_W = MASTER_W + 1;
  localparam int SHIFT_W = 5;
  localparam int CFG_SHIFT_W = 4;
  localparam int BLOCK_W = 15;

  // Radius-directed rings of 16-QAM, as |y|^2 / 4 at the symbol scale
  localparam int RING_INNER = 6554;
  localparam int RING_MIDDLE = 32768;
  localparam int RING_OUTER = 58982;
  localparam int RING_EDGE_LOW = 19661;
  localparam int RING_EDGE_HIGH = 45875;

  // CMA radius of the 16-QAM formats, E|y|^4 / E|y|^2 over 4
  localparam int RADIUS_QAM = 43254;

  // Ring distances of 16-QAM count three times in the convergence sample
  localparam int RING_WEIGHT = 3;

  // Decision-directed 16-QAM levels b and 3b, the threshold 2b and the gain
  localparam int DD_INNER = 114;
  localparam int DD_OUTER = 343;
  localparam int DD_EDGE = 229;
  localparam int DD_SHIFT = 4;

  // Pair rules of PM-2-PPM-QPSK: slot-pair energy over 8 and the run that
  // toggles the followed pair phase
  localparam int PAIR_TARGET = 32768;
  localparam int PAIR_ENERGY_SHIFT = 3;
  localparam int PAIR_ERROR_SHIFT = 11;
  localparam int PAIR_RUN = 16;
  localparam int PAIR_RUN_W = $clog2(PAIR_RUN);
  localparam int LANE_COST_W = DISTANCE_W + 2;
  localparam int PAIR_COST_W = LANE_COST_W + 2;

  // PS-CMA: basis energy over 16 and the error shift
  localparam int PS_TARGET = 32768;
  localparam int PS_ENERGY_SHIFT = 4;
  localparam int PS_ERROR_SHIFT = 12;
  localparam int PS_COEF_W = ROTATE_COEF_W;
  localparam int PS_COEF_FRAC = ROTATE_COEF_FRAC;

  // Singularity guard and convergence filter
  localparam int DET_W = 2 * TAP_W + 2;
  localparam int DET_SHIFT = 13;
  localparam int DET_LIMIT = 4096;
  localparam int SINGULAR_RUN = 8;
  localparam int FILTERED_W = 16;
  localparam int FILTER_SHIFT = 6;

  // Generation of one output, switched by its own tracker
  typedef struct packed {
    format_e format;
    eq_cfg_t cfg;
  } eq_gen_t;

  typedef enum logic [2:0] {
    RULE_NONE  = 3'd0,
    RULE_CMA   = 3'd1,
    RULE_RDE   = 3'd2,
    RULE_DD    = 3'd3,
    RULE_PAIR  = 3'd4,
    RULE_POWER = 3'd5,
    RULE_PSCMA = 3'd6
  } eq_rule_e;

  typedef smp_t [TAPS-1:0] regressor_t;

  typedef struct packed {
    logic signed [MASTER_W-1:0] re;
    logic signed [MASTER_W-1:0] im;
  } master_tap_t;

  typedef master_tap_t [FILTERS-1:0][TAPS-1:0] master_set_t;

  typedef struct packed {
    logic signed [GRAD_W-1:0] re;
    logic signed [GRAD_W-1:0] im;
  } grad_t;

  typedef grad_t [FILTERS-1:0][TAPS-1:0] grad_set_t;

  // Gradient summed over the update lanes of a beat, at most 4
  localparam int BEAT_GRAD_W = GRAD_W + 2;

  typedef struct packed {
    logic signed [BEAT_GRAD_W-1:0] re;
    logic signed [BEAT_GRAD_W-1:0] im;
  } beat_grad_t;

  typedef beat_grad_t [FILTERS-1:0][TAPS-1:0] beat_grad_set_t;

  // Rule and flag of one update lane, chosen at the input
  typedef struct packed {
    eq_rule_e rule_x;
    eq_rule_e rule_y;
    logic [RADIUS_W-1:0] radius_x;
    logic [RADIUS_W-1:0] radius_y;
    logic qam_x;
    logic qam_y;
    logic first_x;
    logic first_y;
    logic count;
    logic lead;
    logic flag;
  } eq_lane_meta_t;

  // One update lane of a history row
  typedef struct packed {
    regressor_t regressor_x;
    regressor_t regressor_y;
    sym_t out_x;
    sym_t out_y;
    sym_t prev_x;
    sym_t next_x;
    sym_t prev_y;
    sym_t next_y;
    regressor_t lead_regressor_x;
    regressor_t lead_regressor_y;
    sym_t lead_out;
    eq_lane_meta_t meta;
  } eq_lane_row_t;

  localparam master_tap_t MASTER_ZERO = '{re: '0, im: '0};

  function automatic master_set_t initial_taps();
    master_set_t taps;
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < TAPS; j++) begin
        taps[f][j] = MASTER_ZERO;
      end
    end
    for (int j = 0; j < TAPS; j++) begin
      taps[FILTER_XX][j] = '{re: INIT_DIRECT[j], im: '0};
      taps[FILTER_YY][j] = '{re: INIT_DIRECT[j], im: '0};
    end
    return taps;
  endfunction

  // Rotated by 45 degrees: output 0 starts as (x + y) / sqrt(2) and output 1
  // as (y - x) / sqrt(2) on the linear set, as (x + jy) / sqrt(2) and
  // (y + jx) / sqrt(2) on the circular one
  function automatic master_set_t rotated_taps(logic circular);
    master_set_t taps;
    for (int j = 0; j < TAPS; j++) begin
      taps[FILTER_XX][j] = '{re: INIT_ROTATED[j], im: '0};
      taps[FILTER_YY][j] = '{re: INIT_ROTATED[j], im: '0};
      if (circular) begin
        taps[FILTER_XY][j] = '{re: '0, im: INIT_ROTATED[j]};
        taps[FILTER_YX][j] = '{re: '0, im: INIT_ROTATED[j]};
      end else begin
        taps[FILTER_XY][j] = '{re: INIT_ROTATED[j], im: '0};
        taps[FILTER_YX][j] = '{re: -INIT_ROTATED[j], im: '0};
      end
    end
    return taps;
  endfunction

  function automatic master_set_t start_taps(eq_start_e start);
    unique case (start)
      START_LINEAR: return rotated_taps(1'b0);
      START_CIRCULAR: return rotated_taps(1'b1);
      default: return initial_taps();
    endcase
  endfunction

  function automatic logic is_pair_rule(eq_rule_e rule);
    return (rule == RULE_PAIR) || (rule == RULE_POWER);
  endfunction

  function automatic tap_set_t filter_taps(master_set_t master);
    tap_set_t taps;
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < TAPS; j++) begin
        taps[f][j].re = master[f][j].re[MASTER_W-1-:TAP_W];
        taps[f][j].im = master[f][j].im[MASTER_W-1-:TAP_W];
      end
    end
    return taps;
  endfunction

  // Negation that maps the most negative value to the most positive
  function automatic logic signed [MASTER_W-1:0] negate_master(logic signed [MASTER_W-1:0] value);
    if (value == {1'b1, {(MASTER_W - 1) {1'b0}}}) begin
      return {1'b0, {(MASTER_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

endpackage
