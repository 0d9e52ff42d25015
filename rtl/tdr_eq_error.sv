// Error and gradient terms of one update lane
//
// From a history row we form the modulus error d of both outputs against the
// CMA radius or the nearest 16-QAM ring and the error e = y * d. One stage
// later the PPM rules give d from the energy of the slot pair, on both pair
// phases, or from the slot power decided within the pair. In parallel the
// decision-directed error is formed in the carrier frame given by the
// returned phase and rotated back, and the PS-CMA error of the aligned pair
// in its polarization-switched basis. The rule picks one, and the gradient
// e * conj(r) of all 36 taps leaves 10 clocks after the phases of the row,
// which come a clock after the row itself.
module tdr_eq_error
  import tdr_pkg::*;
  import tdr_eq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  eq_lane_row_t                   row_i,
    input  phase_t       [    OUTPUTS-1:0] phase_i,
    input  logic                           swap_i,
    input  logic                           phase_valid_i,
    input  phase_t                         psi_i,
    output grad_set_t                      grad_o,
    output logic         [ DISTANCE_W-1:0] sample_o,
    output logic                           sample_valid_o,
    output logic         [LANE_COST_W-1:0] cost_followed_o,
    output logic         [LANE_COST_W-1:0] cost_other_o,
    output logic                           count_o
);

  `include "tdr_assert.svh"

  localparam int ERROR_ALIGN = 2;
  localparam int TAP_GROUPS = 3;
  localparam int GROUP_TAPS = TAPS / TAP_GROUPS;
  localparam int REGRESSOR_ALIGN = 5;
  localparam int SAMPLE_ALIGN = 3;
  localparam int BASIS_W = SYM_W + 2;
  localparam int TURN_W = SYM_W + PS_COEF_W;
  localparam int TURN_SUM_W = TURN_W + 2;
  localparam logic signed [TURN_SUM_W-1:0] TURN_HALF = 1 << (PS_COEF_FRAC - 1);
  localparam int BASIS_POWER_W = 2 * BASIS_W;
  localparam int BASIS_MODULUS_W = BASIS_POWER_W + 1 - PS_ENERGY_SHIFT;
  localparam int BASIS_DIFFERENCE_W = BASIS_MODULUS_W + 3;
  localparam int BASIS_PRODUCT_W = BASIS_W + DISTANCE_W;
  localparam int BASIS_SUM_W = BASIS_PRODUCT_W + 1;
  localparam int WEIGHTED_W = DISTANCE_W + 3;
  localparam logic [WEIGHTED_W-1:0] SAMPLE_MAX = (1 << DISTANCE_W) - 1;
  localparam int RULE_ALIGN = 5;
  localparam int ERROR_PRODUCT_W = SYM_W + DISTANCE_W;
  localparam int MODULUS_SHIFT = 2;
  localparam logic [MODULUS_SHIFT-1:0] MODULUS_CEIL = '1;
  localparam logic [PAIR_ENERGY_SHIFT-1:0] PAIR_CEIL = '1;
  localparam int ENERGY_SUM_W = POWER_W + 2;
  localparam int CLAMP_W = 32;
  localparam logic signed [DISTANCE_W-1:0] DISTANCE_MAX = (1 << (DISTANCE_W - 1)) - 1;
  localparam logic signed [DISTANCE_W-1:0] DISTANCE_MIN = -(1 << (DISTANCE_W - 1));
  localparam logic signed [ERROR_W-1:0] ERROR_MAX = (1 << (ERROR_W - 1)) - 1;
  localparam logic signed [ERROR_W-1:0] ERROR_MIN = -(1 << (ERROR_W - 1));

  localparam int PAIR_PRODUCT_W = SYM_W + DISTANCE_W;

  typedef struct packed {
    logic [POWER_W-1:0] re;
    logic [POWER_W-1:0] im;
  } square_t;

  // Aligned pair in the polarization-switched basis
  typedef struct packed {
    logic signed [BASIS_W-1:0] re;
    logic signed [BASIS_W-1:0] im;
  } basis_t;

  typedef struct packed {
    logic [BASIS_POWER_W-1:0] re;
    logic [BASIS_POWER_W-1:0] im;
  } basis_square_t;

  // Products of one symbol with cos and sin of psi
  typedef struct packed {
    logic signed [TURN_W-1:0] re_cos;
    logic signed [TURN_W-1:0] im_sin;
    logic signed [TURN_W-1:0] im_cos;
    logic signed [TURN_W-1:0] re_sin;
  } turn_t;

  // The same, widened to the basis sums
  typedef struct packed {
    logic signed [TURN_SUM_W-1:0] re_cos;
    logic signed [TURN_SUM_W-1:0] im_sin;
    logic signed [TURN_SUM_W-1:0] im_cos;
    logic signed [TURN_SUM_W-1:0] re_sin;
  } turn_sum_t;

  typedef struct packed {
    logic signed [BASIS_PRODUCT_W-1:0] re;
    logic signed [BASIS_PRODUCT_W-1:0] im;
  } basis_product_t;

  // Slot powers of the update lane and its two neighbours
  typedef struct packed {
    logic [POWER_W-1:0] own;
    logic [POWER_W-1:0] prev;
    logic [POWER_W-1:0] next;
  } slot_power_t;

  typedef struct packed {
    logic signed [ERROR_W-1:0] re;
    logic signed [ERROR_W-1:0] im;
  } error_t;

  typedef struct packed {
    logic signed [GRAD_PRODUCT_W-1:0] rr;
    logic signed [GRAD_PRODUCT_W-1:0] ii;
    logic signed [GRAD_PRODUCT_W-1:0] ir;
    logic signed [GRAD_PRODUCT_W-1:0] ri;
  } product_t;

  function automatic logic [POWER_W-1:0] square(logic signed [SYM_W-1:0] value);
    logic signed [POWER_W-1:0] wide;
    wide = POWER_W'(value);
    return POWER_W'(wide * wide);
  endfunction

  // Saturation is decided from the top bits of the wide result, so that it
  // adds no carry chain behind the sum that forms it
  function automatic logic signed [DISTANCE_W-1:0] clamp_distance(logic signed [CLAMP_W-1:0] value);
    logic [CLAMP_W-DISTANCE_W:0] top;
    top = value[CLAMP_W-1:DISTANCE_W-1];
    if (top == '0 || top == '1) begin
      return value[DISTANCE_W-1:0];
    end
    return value[CLAMP_W-1] ? DISTANCE_MIN : DISTANCE_MAX;
  endfunction

  function automatic logic signed [ERROR_W-1:0] clamp_error(logic signed [CLAMP_W-1:0] value);
    logic [CLAMP_W-ERROR_W:0] top;
    top = value[CLAMP_W-1:ERROR_W-1];
    if (top == '0 || top == '1) begin
      return value[ERROR_W-1:0];
    end
    return value[CLAMP_W-1] ? ERROR_MIN : ERROR_MAX;
  endfunction

  // sat_16(target - ((re^2 + im^2) >> 2)) as one three-operand sum, because
  // target - floor(s / 4) equals floor((4 * target + 3 - s) / 4)
  function automatic logic signed [DISTANCE_W-1:0] modulus_distance(logic [RADIUS_W:0] target,
                                                                    square_t square_in);
    logic signed [ENERGY_SUM_W-1:0] wide;
    wide = ENERGY_SUM_W'({target, MODULUS_CEIL}) - ENERGY_SUM_W'(square_in.re)
        - ENERGY_SUM_W'(square_in.im);
    return clamp_distance(CLAMP_W'(wide >>> MODULUS_SHIFT));
  endfunction

  // (re^2 + im^2) >> 2 < edge, from the sign of one three-operand sum
  function automatic logic below_edge(square_t square_in, logic [RADIUS_W:0] edge_in);
    logic signed [ENERGY_SUM_W-1:0] wide;
    wide = ENERGY_SUM_W'(square_in.re) + ENERGY_SUM_W'(square_in.im)
        - (ENERGY_SUM_W'(edge_in) << MODULUS_SHIFT);
    return wide[ENERGY_SUM_W-1];
  endfunction

  // sat_16(target - ((first + second) >> 3)), formed the same way
  function automatic logic signed [DISTANCE_W-1:0] energy_distance(
      logic [RADIUS_W:0] target, logic [POWER_W-1:0] first, logic [POWER_W-1:0] second);
    logic signed [ENERGY_SUM_W-1:0] wide;
    wide = ENERGY_SUM_W'({target, PAIR_CEIL}) - ENERGY_SUM_W'(first) - ENERGY_SUM_W'(second);
    return clamp_distance(CLAMP_W'(wide >>> PAIR_ENERGY_SHIFT));
  endfunction

  // Distance from the nearest 16-QAM level. The four differences are formed
  // beside the level compares. Each stays within +-1705, so none needs a
  // clamp to the symbol width.
  function automatic logic signed [SYM_W-1:0] level_error(logic signed [SYM_W-1:0] value);
    logic signed [SYM_W-1:0] to_outer;
    logic signed [SYM_W-1:0] to_inner;
    logic signed [SYM_W-1:0] to_minus_inner;
    logic signed [SYM_W-1:0] to_minus_outer;
    to_outer = SYM_W'(DD_OUTER) - value;
    to_inner = SYM_W'(DD_INNER) - value;
    to_minus_inner = -SYM_W'(DD_INNER) - value;
    to_minus_outer = -SYM_W'(DD_OUTER) - value;
    if (value >= SYM_W'(DD_EDGE)) begin
      return to_outer;
    end else if (value >= 0) begin
      return to_inner;
    end else if (value > -SYM_W'(DD_EDGE)) begin
      return to_minus_inner;
    end
    return to_minus_outer;
  endfunction

  function automatic logic signed [ERROR_W-1:0] scale(logic signed [SYM_W-1:0] value,
                                                      logic signed [DISTANCE_W-1:0] distance_in);
    logic signed [ERROR_PRODUCT_W-1:0] product;
    product = ERROR_PRODUCT_W'(value) * ERROR_PRODUCT_W'(distance_in);
    return ERROR_W'(product >>> ERROR_SHIFT);
  endfunction

  function automatic logic [DISTANCE_W:0] magnitude(logic signed [DISTANCE_W-1:0] value);
    logic signed [DISTANCE_W:0] wide;
    wide = (DISTANCE_W + 1)'(value);
    return (wide < 0) ? -wide : wide;
  endfunction

  // Ones' complement of a negative value, which falls short of its magnitude
  // by the sign bit
  function automatic logic [DISTANCE_W-1:0] flip(logic signed [DISTANCE_W-1:0] value);
    return value ^ {DISTANCE_W{value[DISTANCE_W-1]}};
  endfunction

  // Convergence weight of one output, in the same 16-bit range for every
  // format. The weighted ring distance is one sum of the flipped ring times
  // the weight and the weight for a negative ring.
  function automatic logic [DISTANCE_W-1:0] weight(logic signed [DISTANCE_W-1:0] distance_in,
                                                   logic signed [DISTANCE_W-1:0] ring, logic qam);
    logic [WEIGHTED_W-1:0] weighted;
    if (!qam) begin
      return DISTANCE_W'(magnitude(distance_in));
    end
    weighted = WEIGHTED_W'(flip(ring)) * WEIGHTED_W'(RING_WEIGHT) +
        (ring[DISTANCE_W-1] ? WEIGHTED_W'(RING_WEIGHT) : '0);
    return (weighted[WEIGHTED_W-1:DISTANCE_W] != '0) ? SAMPLE_MAX[DISTANCE_W-1:0]
        : weighted[DISTANCE_W-1:0];
  endfunction

  // |first| + |second| as one sum
  function automatic logic [LANE_COST_W-1:0] magnitude_sum(logic signed [DISTANCE_W-1:0] first,
                                                           logic signed [DISTANCE_W-1:0] second);
    return LANE_COST_W'(flip(first)) + LANE_COST_W'(flip(second)) +
        LANE_COST_W'(first[DISTANCE_W-1]) + LANE_COST_W'(second[DISTANCE_W-1]);
  endfunction

  function automatic logic signed [ERROR_W-1:0] pair_scale(
      logic signed [SYM_W-1:0] value, logic signed [DISTANCE_W-1:0] distance_in);
    logic signed [PAIR_PRODUCT_W-1:0] product;
    product = PAIR_PRODUCT_W'(value) * PAIR_PRODUCT_W'(distance_in);
    return clamp_error(CLAMP_W'(product >>> PAIR_ERROR_SHIFT));
  endfunction

  function automatic turn_t turn_products(sym_t value, logic signed [PS_COEF_W-1:0] cos_in,
                                          logic signed [PS_COEF_W-1:0] sin_in);
    turn_t turn;
    turn.re_cos = TURN_W'(value.re) * TURN_W'(cos_in);
    turn.im_sin = TURN_W'(value.im) * TURN_W'(sin_in);
    turn.im_cos = TURN_W'(value.im) * TURN_W'(cos_in);
    turn.re_sin = TURN_W'(value.re) * TURN_W'(sin_in);
    return turn;
  endfunction

  function automatic turn_sum_t widen_turn(turn_t turn);
    turn_sum_t wide;
    wide.re_cos = TURN_SUM_W'(turn.re_cos);
    wide.im_sin = TURN_SUM_W'(turn.im_sin);
    wide.im_cos = TURN_SUM_W'(turn.im_cos);
    wide.re_sin = TURN_SUM_W'(turn.re_sin);
    return wide;
  endfunction

  function automatic logic signed [TURN_SUM_W-1:0] basis_scale(logic signed [SYM_W-1:0] own);
    return TURN_SUM_W'(own) <<< PS_COEF_FRAC;
  endfunction

  // (sum + 8192) >>> 14, where the caller forms the sum of the scaled own
  // component and both turn products, each added or taken
  function automatic logic signed [BASIS_W-1:0] basis_round(logic signed [TURN_SUM_W-1:0] sum);
    return BASIS_W'((sum + TURN_HALF) >>> PS_COEF_FRAC);
  endfunction

  function automatic logic [BASIS_POWER_W-1:0] basis_square(logic signed [BASIS_W-1:0] value);
    logic signed [BASIS_POWER_W-1:0] wide;
    wide = BASIS_POWER_W'(value);
    return BASIS_POWER_W'(wide * wide);
  endfunction

  // 32768 - own - 2 * other, clamped
  function automatic logic signed [DISTANCE_W-1:0] basis_distance(
      logic [BASIS_MODULUS_W-1:0] own, logic [BASIS_MODULUS_W-1:0] other);
    logic signed [BASIS_DIFFERENCE_W-1:0] difference;
    difference = BASIS_DIFFERENCE_W'(PS_TARGET) - $signed(BASIS_DIFFERENCE_W'(own)) -
        $signed(BASIS_DIFFERENCE_W'(other) <<< 1);
    return clamp_distance(CLAMP_W'(difference));
  endfunction

  function automatic logic signed [ERROR_W-1:0] basis_error(logic signed [BASIS_SUM_W-1:0] sum);
    return clamp_error(CLAMP_W'(sum >>> PS_ERROR_SHIFT));
  endfunction

  function automatic product_t gradient_product(error_t error, smp_t sample);
    product_t product;
    product.rr = GRAD_PRODUCT_W'(error.re) * GRAD_PRODUCT_W'(sample.re);
    product.ii = GRAD_PRODUCT_W'(error.im) * GRAD_PRODUCT_W'(sample.im);
    product.ir = GRAD_PRODUCT_W'(error.im) * GRAD_PRODUCT_W'(sample.re);
    product.ri = GRAD_PRODUCT_W'(error.re) * GRAD_PRODUCT_W'(sample.im);
    return product;
  endfunction

  eq_lane_row_t row_in_q;
  eq_lane_row_t row_q;
  square_t [OUTPUTS-1:0] square_q;
  square_t [OUTPUTS-1:0] prev_square_q;
  square_t [OUTPUTS-1:0] next_square_q;
  logic phase_valid_q;
  sym_t [OUTPUTS-1:0] out;
  eq_rule_e [OUTPUTS-1:0] rule;
  logic [OUTPUTS-1:0][RADIUS_W-1:0] radius;
  logic [OUTPUTS-1:0] first;

  sym_t [OUTPUTS-1:0] out_q;
  regressor_t [OUTPUTS-1:0] regressor_q;
  logic signed [OUTPUTS-1:0][DISTANCE_W-1:0] distance_q;
  logic signed [OUTPUTS-1:0][DISTANCE_W-1:0] ring_q;
  logic [OUTPUTS-1:0] qam_q;
  logic [OUTPUTS-1:0] active_q;
  logic [OUTPUTS-1:0] decided_q;
  slot_power_t [OUTPUTS-1:0] power_q;
  logic [OUTPUTS-1:0] first_q;
  logic [OUTPUTS-1:0] pair_q;
  logic [OUTPUTS-1:0] power_rule_q;
  logic count_q;

  error_t [OUTPUTS-1:0] modulus_error_q;
  sym_t [OUTPUTS-1:0] out_late_q;
  logic signed [OUTPUTS-1:0][DISTANCE_W-1:0] distance_late_q;
  logic signed [OUTPUTS-1:0][DISTANCE_W-1:0] ring_late_q;
  logic [OUTPUTS-1:0] qam_late_q;
  logic active_late_q;
  logic signed [OUTPUTS-1:0][DISTANCE_W-1:0] followed_q;
  logic signed [OUTPUTS-1:0][DISTANCE_W-1:0] other_q;
  logic signed [OUTPUTS-1:0][DISTANCE_W-1:0] slot_q;
  logic [OUTPUTS-1:0] pair_late_q;
  logic [OUTPUTS-1:0] power_rule_late_q;
  logic count_late_q;

  error_t [OUTPUTS-1:0] modulus_error_hold_q;
  error_t [OUTPUTS-1:0] pair_error_q;
  logic [OUTPUTS-1:0] pair_hold_q;
  logic [OUTPUTS-1:0][DISTANCE_W-1:0] weight_q;
  logic weight_valid_q;
  logic [LANE_COST_W-1:0] cost_followed_q;
  logic [LANE_COST_W-1:0] cost_other_q;
  logic cost_count_q;

  error_t [OUTPUTS-1:0] rule_error_q;
  logic [OUTPUTS-1:0][DISTANCE_W-1:0] weight_hold_q;
  logic weight_hold_valid_q;
  logic [OUTPUTS-1:0][DISTANCE_W-1:0] final_weight_q;
  logic final_weight_valid_q;
  logic [DISTANCE_W-1:0] sample_q;
  logic sample_valid_q;

  // PS-CMA stages: basis components, their squares and moduli, distances,
  // products and the errors of the leading and the lagging output
  localparam int PS_STAGES = 6;
  localparam int BASIS_STAGES = 3;
  localparam int TURNS = 2;
  phase_t psi_q;
  logic signed [PS_COEF_W-1:0] cos_d;
  logic signed [PS_COEF_W-1:0] sin_d;
  logic signed [PS_COEF_W-1:0] cos_q;
  logic signed [PS_COEF_W-1:0] sin_q;
  turn_t lag_turn_q;
  turn_t lead_turn_q;
  basis_t [TURNS-1:0][BASIS_STAGES-1:0] u_q;
  basis_t [TURNS-1:0][BASIS_STAGES-1:0] v_q;
  basis_t [TURNS-1:0][BASIS_STAGES-1:0] lag_u_q;
  basis_t [TURNS-1:0][BASIS_STAGES-1:0] lag_v_q;
  basis_t chosen_u_q;
  basis_t chosen_v_q;
  basis_t chosen_lag_u_q;
  basis_t chosen_lag_v_q;
  logic [PS_STAGES-1:0][OUTPUTS-1:0] pscma_q;
  logic [PS_STAGES-1:0] lead_q;
  basis_square_t [TURNS-1:0] square_u_q;
  basis_square_t [TURNS-1:0] square_v_q;
  logic [TURNS-1:0][BASIS_MODULUS_W-1:0] modulus_u_q;
  logic [TURNS-1:0][BASIS_MODULUS_W-1:0] modulus_v_q;
  logic signed [DISTANCE_W-1:0] distance_u_q;
  logic signed [DISTANCE_W-1:0] distance_v_q;
  logic stronger_u_q;
  basis_product_t product_u_q;
  basis_product_t product_v_q;
  basis_product_t lag_product_u_q;
  basis_product_t lag_product_v_q;
  error_t lead_error_q;
  error_t lag_error_q;
  regressor_t [OUTPUTS-1:0] lead_regressor_q;
  regressor_t [OUTPUTS-1:0] lead_regressor_late;

  phase_t [OUTPUTS-1:0] phase_q;
  phase_t [OUTPUTS-1:0] back_phase;
  sym_t [OUTPUTS-1:0] sent_q;
  sym_t [OUTPUTS-1:0] carrier;
  sym_t [OUTPUTS-1:0] sent_error;
  logic swap_late;
  sym_t [OUTPUTS-1:0] carrier_error_q;
  sym_t [OUTPUTS-1:0] line_error;

  error_t [OUTPUTS-1:0] modulus_error_late;
  regressor_t [OUTPUTS-1:0] regressor_late;
  logic [OUTPUTS-1:0] active_late;
  logic [OUTPUTS-1:0] decided_late;

  // The error is copied per filter and per group of taps, and the regressors
  // per output, to keep the load on each flop of the product stage low. The
  // error copies are equal, so an attribute keeps them apart.
  error_t [FILTERS-1:0] error_d;
  (* keep *) error_t [TAP_GROUPS-1:0][FILTERS-1:0] error_q;
  regressor_t [OUTPUTS-1:0][OUTPUTS-1:0] regressor_late_q;
  product_t [FILTERS-1:0][TAPS-1:0] product_q;
  grad_set_t grad_q;

  // The row comes straight from the history a clock early and is registered
  // before any arithmetic, like the phases that meet it
  always_ff @(posedge clk_i) begin
    row_in_q <= row_i;
  end

  // Squares
  always_ff @(posedge clk_i) begin
    row_q <= row_in_q;
    square_q[0].re <= square(row_in_q.out_x.re);
    square_q[0].im <= square(row_in_q.out_x.im);
    square_q[1].re <= square(row_in_q.out_y.re);
    square_q[1].im <= square(row_in_q.out_y.im);
    prev_square_q[0].re <= square(row_in_q.prev_x.re);
    prev_square_q[0].im <= square(row_in_q.prev_x.im);
    prev_square_q[1].re <= square(row_in_q.prev_y.re);
    prev_square_q[1].im <= square(row_in_q.prev_y.im);
    next_square_q[0].re <= square(row_in_q.next_x.re);
    next_square_q[0].im <= square(row_in_q.next_x.im);
    next_square_q[1].re <= square(row_in_q.next_y.re);
    next_square_q[1].im <= square(row_in_q.next_y.im);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_valid_q <= 1'b0;
    end else begin
      phase_valid_q <= phase_valid_i;
    end
  end

  assign out[0] = row_q.out_x;
  assign out[1] = row_q.out_y;
  assign rule[0] = row_q.meta.rule_x;
  assign rule[1] = row_q.meta.rule_y;
  assign radius[0] = row_q.meta.radius_x;
  assign radius[1] = row_q.meta.radius_y;
  assign first[0] = row_q.meta.first_x;
  assign first[1] = row_q.meta.first_y;

  // Modulus error. Every target and both ring edges meet the two squares in
  // a sum of their own, so the sums, their clamps and the ring pick run side
  // by side behind one carry chain.
  always_ff @(posedge clk_i) begin
    out_q <= out;
    regressor_q[0] <= row_q.regressor_x;
    regressor_q[1] <= row_q.regressor_y;
    for (int o = 0; o < OUTPUTS; o++) begin
      logic signed [DISTANCE_W-1:0] to_radius;
      logic signed [DISTANCE_W-1:0] to_inner;
      logic signed [DISTANCE_W-1:0] to_middle;
      logic signed [DISTANCE_W-1:0] to_outer;
      logic signed [DISTANCE_W-1:0] to_ring;
      to_radius = modulus_distance({1'b0, radius[o]}, square_q[o]);
      to_inner  = modulus_distance((RADIUS_W + 1)'(RING_INNER), square_q[o]);
      to_middle = modulus_distance((RADIUS_W + 1)'(RING_MIDDLE), square_q[o]);
      to_outer  = modulus_distance((RADIUS_W + 1)'(RING_OUTER), square_q[o]);
      if (below_edge(square_q[o], (RADIUS_W + 1)'(RING_EDGE_LOW))) begin
        to_ring = to_inner;
      end else if (below_edge(square_q[o], (RADIUS_W + 1)'(RING_EDGE_HIGH))) begin
        to_ring = to_middle;
      end else begin
        to_ring = to_outer;
      end
      distance_q[o] <= (rule[o] == RULE_CMA || rule[o] == RULE_NONE) ? to_radius : to_ring;
      ring_q[o] <= to_ring;
      power_q[o].own <= square_q[o].re + square_q[o].im;
      power_q[o].prev <= prev_square_q[o].re + prev_square_q[o].im;
      power_q[o].next <= next_square_q[o].re + next_square_q[o].im;
      first_q[o] <= first[o];
      pair_q[o] <= is_pair_rule(rule[o]);
      power_rule_q[o] <= (rule[o] == RULE_POWER);
    end
    qam_q[0] <= row_q.meta.qam_x;
    qam_q[1] <= row_q.meta.qam_y;
    count_q  <= row_q.meta.count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= '0;
      decided_q <= '0;
    end else begin
      for (int o = 0; o < OUTPUTS; o++) begin
        active_q[o] <= row_q.meta.flag && (rule[o] != RULE_NONE)
            && (rule[o] != RULE_DD || phase_valid_q);
        decided_q[o] <= (rule[o] == RULE_DD);
      end
    end
  end

  // Modulus error, and the pair energy on both pair phases with the slot
  // power decided against the followed partner. Both slot distances are
  // formed beside the power compare, which only picks one.
  always_ff @(posedge clk_i) begin
    for (int o = 0; o < OUTPUTS; o++) begin
      logic [POWER_W-1:0] partner;
      logic [POWER_W-1:0] other;
      logic powered;
      logic signed [DISTANCE_W-1:0] slot_on;
      logic signed [DISTANCE_W-1:0] slot_off;
      partner = first_q[o] ? power_q[o].next : power_q[o].prev;
      other   = first_q[o] ? power_q[o].prev : power_q[o].next;
      powered = power_q[o].own >= partner;
      modulus_error_q[o].re <= scale(out_q[o].re, distance_q[o]);
      modulus_error_q[o].im <= scale(out_q[o].im, distance_q[o]);
      followed_q[o] <= energy_distance((RADIUS_W + 1)'(PAIR_TARGET), power_q[o].own, partner);
      other_q[o] <= energy_distance((RADIUS_W + 1)'(PAIR_TARGET), power_q[o].own, other);
      slot_on  = energy_distance((RADIUS_W + 1)'(PAIR_TARGET), power_q[o].own, '0);
      slot_off = energy_distance('0, power_q[o].own, '0);
      slot_q[o] <= powered ? slot_on : slot_off;
    end
    out_late_q <= out_q;
    distance_late_q <= distance_q;
    ring_late_q <= ring_q;
    qam_late_q <= qam_q;
    pair_late_q <= pair_q;
    power_rule_late_q <= power_rule_q;
    count_late_q <= count_q;
  end

  // Pair error, phase costs and convergence weights
  always_ff @(posedge clk_i) begin
    for (int o = 0; o < OUTPUTS; o++) begin
      logic signed [DISTANCE_W-1:0] pair_distance_in;
      pair_distance_in = power_rule_late_q[o] ? slot_q[o] : followed_q[o];
      pair_error_q[o].re <= pair_scale(out_late_q[o].re, pair_distance_in);
      pair_error_q[o].im <= pair_scale(out_late_q[o].im, pair_distance_in);
      weight_q[o] <= pair_late_q[o] ? DISTANCE_W'(magnitude(
          followed_q[o]
      )) : weight(
          distance_late_q[o], ring_late_q[o], qam_late_q[o]
      );
    end
    modulus_error_hold_q <= modulus_error_q;
    pair_hold_q <= pair_late_q;
    cost_followed_q <= magnitude_sum(followed_q[0], followed_q[1]);
    cost_other_q <= magnitude_sum(other_q[0], other_q[1]);
    cost_count_q <= count_late_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_late_q <= 1'b0;
      weight_valid_q <= 1'b0;
      weight_hold_valid_q <= 1'b0;
      final_weight_valid_q <= 1'b0;
      sample_valid_q <= 1'b0;
    end else begin
      active_late_q <= active_q[0];
      weight_valid_q <= active_late_q;
      weight_hold_valid_q <= weight_valid_q;
      final_weight_valid_q <= weight_hold_valid_q;
      sample_valid_q <= final_weight_valid_q;
    end
  end

  assign cost_followed_o = cost_followed_q;
  assign cost_other_o = cost_other_q;
  assign count_o = cost_count_q;

  // Convergence sample and the error of the rule
  always_ff @(posedge clk_i) begin
    for (int o = 0; o < OUTPUTS; o++) begin
      rule_error_q[o] <= pair_hold_q[o] ? pair_error_q[o] : modulus_error_hold_q[o];
    end
    weight_hold_q <= weight_q;
    for (int o = 0; o < OUTPUTS; o++) begin
      final_weight_q[o] <= pscma_q[3][o] ?
          DISTANCE_W'(magnitude(stronger_u_q ? distance_u_q : distance_v_q)) : weight_hold_q[o];
    end
    sample_q <= DISTANCE_W'(((DISTANCE_W + 1)'(final_weight_q[0])
        + (DISTANCE_W + 1)'(final_weight_q[1])) >> 1);
  end

  // psi of the row two clocks earlier: registered, then looked up
  tdr_rotate_coef u_coef (
      .phase_i(psi_q),
      .cos_o  (cos_d),
      .sin_o  (sin_d)
  );

  always_ff @(posedge clk_i) begin
    psi_q <= psi_i;
    cos_q <= cos_d;
    sin_q <= sin_d;
  end

  // PS-CMA on the aligned pair: a is the leading output D symbols back and b
  // the lagging output of the row. b turned by -psi joins a in a's frame, and
  // a turned by +psi joins b in b's frame, each with one rounding.
  always_ff @(posedge clk_i) begin
    sym_t lead_in;
    sym_t lag_in;
    lead_in = row_in_q.lead_out;
    lag_in  = row_in_q.meta.lead ? row_in_q.out_x : row_in_q.out_y;
    lag_turn_q  <= turn_products(lag_in, cos_q, sin_q);
    lead_turn_q <= turn_products(lead_in, cos_q, sin_q);
  end

  // Basis on psi and on psi plus a quarter turn, which takes b by -j and a
  // by +j. cpe's fourth-power phase follows any turn the taps give y, so the
  // taps cannot take up a wrong quarter turn, and every row picks the
  // hypothesis whose weaker component is weaker.
  always_ff @(posedge clk_i) begin
    sym_t lead;
    sym_t lag;
    turn_sum_t lag_turn;
    turn_sum_t lead_turn;
    lead = row_q.lead_out;
    lag = row_q.meta.lead ? row_q.out_x : row_q.out_y;
    lag_turn = widen_turn(lag_turn_q);
    lead_turn = widen_turn(lead_turn_q);

    // psi: b turned by -psi is (re_cos + im_sin, im_cos - re_sin), a turned
    // by +psi is (re_cos - im_sin, im_cos + re_sin)
    u_q[0][0].re <= basis_round(basis_scale(lead.re) + lag_turn.re_cos + lag_turn.im_sin);
    u_q[0][0].im <= basis_round(basis_scale(lead.im) + lag_turn.im_cos - lag_turn.re_sin);
    v_q[0][0].re <= basis_round(basis_scale(lead.re) - lag_turn.re_cos - lag_turn.im_sin);
    v_q[0][0].im <= basis_round(basis_scale(lead.im) - lag_turn.im_cos + lag_turn.re_sin);
    lag_u_q[0][0].re <= basis_round(basis_scale(lag.re) + lead_turn.re_cos - lead_turn.im_sin);
    lag_u_q[0][0].im <= basis_round(basis_scale(lag.im) + lead_turn.im_cos + lead_turn.re_sin);
    lag_v_q[0][0].re <= basis_round(lead_turn.re_cos - lead_turn.im_sin - basis_scale(lag.re));
    lag_v_q[0][0].im <= basis_round(lead_turn.im_cos + lead_turn.re_sin - basis_scale(lag.im));

    // psi plus a quarter turn
    u_q[1][0].re <= basis_round(basis_scale(lead.re) + lag_turn.im_cos - lag_turn.re_sin);
    u_q[1][0].im <= basis_round(basis_scale(lead.im) - lag_turn.re_cos - lag_turn.im_sin);
    v_q[1][0].re <= basis_round(basis_scale(lead.re) - lag_turn.im_cos + lag_turn.re_sin);
    v_q[1][0].im <= basis_round(basis_scale(lead.im) + lag_turn.re_cos + lag_turn.im_sin);
    lag_u_q[1][0].re <= basis_round(basis_scale(lag.re) - lead_turn.im_cos - lead_turn.re_sin);
    lag_u_q[1][0].im <= basis_round(basis_scale(lag.im) + lead_turn.re_cos - lead_turn.im_sin);
    lag_v_q[1][0].re <= basis_round(-basis_scale(lag.re) - lead_turn.im_cos - lead_turn.re_sin);
    lag_v_q[1][0].im <= basis_round(lead_turn.re_cos - lead_turn.im_sin - basis_scale(lag.im));

    pscma_q[0][0] <= (rule[0] == RULE_PSCMA);
    pscma_q[0][1] <= (rule[1] == RULE_PSCMA);
    lead_q[0] <= row_q.meta.lead;
    for (int t = 0; t < TURNS; t++) begin
      for (int i = 1; i < BASIS_STAGES; i++) begin
        u_q[t][i] <= u_q[t][i-1];
        v_q[t][i] <= v_q[t][i-1];
        lag_u_q[t][i] <= lag_u_q[t][i-1];
        lag_v_q[t][i] <= lag_v_q[t][i-1];
      end
    end
    for (int i = 1; i < PS_STAGES; i++) begin
      pscma_q[i] <= pscma_q[i-1];
      lead_q[i]  <= lead_q[i-1];
    end
    lead_regressor_q[0] <= row_q.lead_regressor_x;
    lead_regressor_q[1] <= row_q.lead_regressor_y;
  end

  // Energies of both hypotheses
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < TURNS; t++) begin
      square_u_q[t].re <= basis_square(u_q[t][0].re);
      square_u_q[t].im <= basis_square(u_q[t][0].im);
      square_v_q[t].re <= basis_square(v_q[t][0].re);
      square_v_q[t].im <= basis_square(v_q[t][0].im);
      modulus_u_q[t] <= BASIS_MODULUS_W'(((BASIS_POWER_W + 1)'(square_u_q[t].re)
          + (BASIS_POWER_W + 1)'(square_u_q[t].im)) >> PS_ENERGY_SHIFT);
      modulus_v_q[t] <= BASIS_MODULUS_W'(((BASIS_POWER_W + 1)'(square_v_q[t].re)
          + (BASIS_POWER_W + 1)'(square_v_q[t].im)) >> PS_ENERGY_SHIFT);
    end
  end

  // Hypothesis choice. The distances of both hypotheses are formed while the
  // choice is made, so that the choice only drives the final select. The
  // weaker component of the quarter turn is weaker exactly when one of its two
  // moduli is below both moduli of psi, which takes four compares side by side
  // in place of a compare behind a minimum.
  always_ff @(posedge clk_i) begin
    logic signed [TURNS-1:0][DISTANCE_W-1:0] turn_distance_u;
    logic signed [TURNS-1:0][DISTANCE_W-1:0] turn_distance_v;
    logic [TURNS-1:0] turn_stronger_u;
    logic turn;
    for (int t = 0; t < TURNS; t++) begin
      turn_distance_u[t] = basis_distance(modulus_u_q[t], modulus_v_q[t]);
      turn_distance_v[t] = basis_distance(modulus_v_q[t], modulus_u_q[t]);
      turn_stronger_u[t] = modulus_u_q[t] >= modulus_v_q[t];
    end
    turn = ((modulus_u_q[1] < modulus_u_q[0]) && (modulus_u_q[1] < modulus_v_q[0]))
        || ((modulus_v_q[1] < modulus_u_q[0]) && (modulus_v_q[1] < modulus_v_q[0]));
    distance_u_q <= turn_distance_u[turn];
    distance_v_q <= turn_distance_v[turn];
    stronger_u_q <= turn_stronger_u[turn];
    chosen_u_q <= u_q[turn][BASIS_STAGES-1];
    chosen_v_q <= v_q[turn][BASIS_STAGES-1];
    chosen_lag_u_q <= lag_u_q[turn][BASIS_STAGES-1];
    chosen_lag_v_q <= lag_v_q[turn][BASIS_STAGES-1];
  end

  // Errors of the leading and the lagging output
  always_ff @(posedge clk_i) begin
    product_u_q.re <= BASIS_PRODUCT_W'(chosen_u_q.re) * BASIS_PRODUCT_W'(distance_u_q);
    product_u_q.im <= BASIS_PRODUCT_W'(chosen_u_q.im) * BASIS_PRODUCT_W'(distance_u_q);
    product_v_q.re <= BASIS_PRODUCT_W'(chosen_v_q.re) * BASIS_PRODUCT_W'(distance_v_q);
    product_v_q.im <= BASIS_PRODUCT_W'(chosen_v_q.im) * BASIS_PRODUCT_W'(distance_v_q);
    lag_product_u_q.re <= BASIS_PRODUCT_W'(chosen_lag_u_q.re) * BASIS_PRODUCT_W'(distance_u_q);
    lag_product_u_q.im <= BASIS_PRODUCT_W'(chosen_lag_u_q.im) * BASIS_PRODUCT_W'(distance_u_q);
    lag_product_v_q.re <= BASIS_PRODUCT_W'(chosen_lag_v_q.re) * BASIS_PRODUCT_W'(distance_v_q);
    lag_product_v_q.im <= BASIS_PRODUCT_W'(chosen_lag_v_q.im) * BASIS_PRODUCT_W'(distance_v_q);

    lead_error_q.re <= basis_error(BASIS_SUM_W'(product_u_q.re) + BASIS_SUM_W'(product_v_q.re));
    lead_error_q.im <= basis_error(BASIS_SUM_W'(product_u_q.im) + BASIS_SUM_W'(product_v_q.im));
    lag_error_q.re <= basis_error(
        BASIS_SUM_W'(lag_product_u_q.re) - BASIS_SUM_W'(lag_product_v_q.re)
    );
    lag_error_q.im <= basis_error(
        BASIS_SUM_W'(lag_product_u_q.im) - BASIS_SUM_W'(lag_product_v_q.im)
    );
  end

  // Decision-directed error: derotate, decide, rotate the difference back.
  // The phases enter in transmitted order and are registered straight from
  // the port, and the symbols are swapped to meet them, so neither the
  // assignment nor the port delay reaches the table lookup. The back rotation
  // takes its phase as soon as it is registered, delays it itself, and folds
  // it and reads the table in two clocks before the data arrives.
  always_ff @(posedge clk_i) begin
    phase_q   <= phase_i;
    sent_q[0] <= swap_i ? row_in_q.out_y : row_in_q.out_x;
    sent_q[1] <= swap_i ? row_in_q.out_x : row_in_q.out_y;
  end

  always_comb begin
    for (int p = 0; p < OUTPUTS; p++) begin
      back_phase[p] = -phase_q[p];
    end
  end

  tdr_rotate #(
      .LANES(OUTPUTS)
  ) u_derotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .data_i (sent_q),
      .phase_i(phase_q),
      .data_o (carrier)
  );

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < OUTPUTS; p++) begin
      carrier_error_q[p].re <= level_error(carrier[p].re);
      carrier_error_q[p].im <= level_error(carrier[p].im);
    end
  end

  tdr_eq_turn #(
      .LANES     (OUTPUTS),
      .PHASE_LEAD(ROTATE_LATENCY + 1)
  ) u_rerotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(back_phase),
      .data_i (carrier_error_q),
      .data_o (sent_error)
  );

  tdr_delay #(
      .WIDTH(1),
      .DEPTH(2 * ROTATE_LATENCY + 1),
      .RESET(1'b0)
  ) u_swap_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(swap_i),
      .data_o(swap_late)
  );

  assign line_error[0] = swap_late ? sent_error[1] : sent_error[0];
  assign line_error[1] = swap_late ? sent_error[0] : sent_error[1];

  // Alignment with the decision-directed path
  tdr_delay #(
      .WIDTH(OUTPUTS * $bits(error_t)),
      .DEPTH(ERROR_ALIGN),
      .RESET(1'b0)
  ) u_modulus_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(rule_error_q),
      .data_o(modulus_error_late)
  );

  tdr_delay #(
      .WIDTH(OUTPUTS * $bits(regressor_t)),
      .DEPTH(REGRESSOR_ALIGN),
      .RESET(1'b0)
  ) u_regressor_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(regressor_q),
      .data_o(regressor_late)
  );

  tdr_delay #(
      .WIDTH(2 * OUTPUTS),
      .DEPTH(RULE_ALIGN),
      .RESET(1'b1)
  ) u_rule_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({active_q, decided_q}),
      .data_o({active_late, decided_late})
  );

  tdr_delay #(
      .WIDTH(DISTANCE_W + 1),
      .DEPTH(SAMPLE_ALIGN),
      .RESET(1'b1)
  ) u_sample_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({sample_q, sample_valid_q}),
      .data_o({sample_o, sample_valid_o})
  );

  tdr_delay #(
      .WIDTH(OUTPUTS * $bits(regressor_t)),
      .DEPTH(REGRESSOR_ALIGN),
      .RESET(1'b0)
  ) u_lead_regressor_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(lead_regressor_q),
      .data_o(lead_regressor_late)
  );

  // Rule select. Under PS-CMA the leading output's filters take the
  // regressors of its own position, D symbols before the row's.
  always_comb begin
    for (int f = 0; f < FILTERS; f++) begin
      if (!active_late[f/2]) begin
        error_d[f] = '0;
      end else if (pscma_q[PS_STAGES-1][f/2]) begin
        error_d[f] = (lead_q[PS_STAGES-1] == 1'(f / 2)) ? lead_error_q : lag_error_q;
      end else if (decided_late[f/2]) begin
        error_d[f].re = ERROR_W'(line_error[f/2].re) <<< DD_SHIFT;
        error_d[f].im = ERROR_W'(line_error[f/2].im) <<< DD_SHIFT;
      end else begin
        error_d[f] = modulus_error_late[f/2];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < OUTPUTS; o++) begin
      regressor_late_q[o] <= (pscma_q[PS_STAGES-1][o] && (lead_q[PS_STAGES-1] == 1'(o)))
          ? lead_regressor_late : regressor_late;
    end
    for (int g = 0; g < TAP_GROUPS; g++) begin
      error_q[g] <= error_d;
    end
  end

  // The neighbours are squared straight from the row
  /* verilator lint_off UNUSEDSIGNAL */
  logic neighbours_unused;
  assign neighbours_unused = ^{row_q.prev_x, row_q.next_x, row_q.prev_y, row_q.next_y};
  /* verilator lint_on UNUSEDSIGNAL */

  // Gradient products
  always_ff @(posedge clk_i) begin
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < TAPS; j++) begin
        product_q[f][j] <=
            gradient_product(error_q[j/GROUP_TAPS][f], regressor_late_q[f/2][f%2][j]);
      end
    end
  end

  // Gradient terms
  always_ff @(posedge clk_i) begin
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < TAPS; j++) begin
        grad_q[f][j].re <= GRAD_W'(product_q[f][j].rr) + GRAD_W'(product_q[f][j].ii);
        grad_q[f][j].im <= GRAD_W'(product_q[f][j].ir) - GRAD_W'(product_q[f][j].ri);
      end
    end
  end

  assign grad_o = grad_q;

  // Without a 16-QAM output the sample stays within the clamped distance
  `TDR_ASSERT(SampleRange_A, sample_valid_o && ($past(qam_q, SAMPLE_ALIGN + 5)
                             == '0) |-> sample_o <= DISTANCE_W'(1 << (DISTANCE_W - 1)), clk_i,
              rst_ni)

endmodule
