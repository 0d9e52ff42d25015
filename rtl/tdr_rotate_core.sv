// Derotation of complex symbols by cosine and sine already read from the table
//
// The first stage applies the fold's signs and the clip and registers the
// coefficients, the second forms the four products and the third rounds,
// shifts and saturates the two sums. A caller that has its phase a clock early
// folds it and reads the table there, which leaves only the signs to this
// stage.
module tdr_rotate_core
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
#(
    parameter int LANES = 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  sym_t          [LANES-1:0] data_i,
    input  rotate_value_t [LANES-1:0] value_i,
    output sym_t          [LANES-1:0] data_o
);

  `include "tdr_assert.svh"

  localparam int COEF_W = ROTATE_COEF_W;
  localparam int FRAC_W = ROTATE_COEF_FRAC;
  localparam int PRODUCT_W = SYM_W + COEF_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SHIFTED_W = SUM_W - FRAC_W;
  localparam logic signed [SHIFTED_W-1:0] SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam logic signed [SHIFTED_W-1:0] SYM_MIN = -(1 << (SYM_W - 1));
  localparam logic signed [SUM_W-1:0] ROUND_HALF = 1 << (FRAC_W - 1);

  typedef struct packed {
    logic signed [COEF_W-1:0] cos;
    logic signed [COEF_W-1:0] sin;
  } coef_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_cos;
    logic signed [PRODUCT_W-1:0] im_sin;
    logic signed [PRODUCT_W-1:0] im_cos;
    logic signed [PRODUCT_W-1:0] re_sin;
  } product_t;

  function automatic logic signed [SYM_W-1:0] round_saturate(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] rounded;
    logic signed [SHIFTED_W-1:0] shifted;
    rounded = sum + ROUND_HALF;
    shifted = SHIFTED_W'(rounded >>> FRAC_W);
    if (shifted > SYM_MAX) begin
      return SYM_MAX[SYM_W-1:0];
    end else if (shifted < SYM_MIN) begin
      return SYM_MIN[SYM_W-1:0];
    end
    return shifted[SYM_W-1:0];
  endfunction

  coef_t    [LANES-1:0] coef_d;
  coef_t    [LANES-1:0] coef_q;
  sym_t     [LANES-1:0] data_q;
  product_t [LANES-1:0] product_d;
  product_t [LANES-1:0] product_q;
  sym_t     [LANES-1:0] result_d;
  sym_t     [LANES-1:0] result_q;

  // Stage 1: signs and clip
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sign
    tdr_rotate_sign u_sign (
        .value_i(value_i[lane]),
        .cos_o  (coef_d[lane].cos),
        .sin_o  (coef_d[lane].sin)
    );
  end

  // Stage 2: products
  for (genvar lane = 0; lane < LANES; lane++) begin : g_product
    assign product_d[lane].re_cos = data_q[lane].re * coef_q[lane].cos;
    assign product_d[lane].im_sin = data_q[lane].im * coef_q[lane].sin;
    assign product_d[lane].im_cos = data_q[lane].im * coef_q[lane].cos;
    assign product_d[lane].re_sin = data_q[lane].re * coef_q[lane].sin;
  end

  // Stage 3: sums, rounding and saturation
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sum
    logic signed [SUM_W-1:0] re_sum;
    logic signed [SUM_W-1:0] im_sum;

    assign re_sum = SUM_W'(product_q[lane].re_cos) + SUM_W'(product_q[lane].im_sin);
    assign im_sum = SUM_W'(product_q[lane].im_cos) - SUM_W'(product_q[lane].re_sin);
    assign result_d[lane].re = round_saturate(re_sum);
    assign result_d[lane].im = round_saturate(im_sum);
  end

  // Data pipeline, no reset: the sideband travels beside it
  always_ff @(posedge clk_i) begin
    coef_q <= coef_d;
    data_q <= data_i;
    product_q <= product_d;
    result_q <= result_d;
  end

  assign data_o = result_q;

  // Coefficients lie on the unit circle, with the signs of the fold
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    localparam int RADIUS_W = 2 * COEF_W + 2;
    localparam int RADIUS_SLACK = 1 << (FRAC_W + 1);
    localparam int RADIUS_ONE = 1 << (2 * FRAC_W);
    logic signed [RADIUS_W-1:0] cos_wide;
    logic signed [RADIUS_W-1:0] sin_wide;
    logic signed [RADIUS_W-1:0] radius_sq;
    logic on_circle;
    logic in_quadrant;

    assign cos_wide = RADIUS_W'(coef_d[lane].cos);
    assign sin_wide = RADIUS_W'(coef_d[lane].sin);
    assign radius_sq = cos_wide * cos_wide + sin_wide * sin_wide;

    assign on_circle = radius_sq > RADIUS_ONE - RADIUS_SLACK && radius_sq < RADIUS_ONE + RADIUS_SLACK;

    assign in_quadrant = (value_i[lane].cos_negate ? cos_wide <= 0 : cos_wide >= 0) &&
        (value_i[lane].sin_negate ? sin_wide <= 0 : sin_wide >= 0);

    `TDR_ASSERT(a_unit_circle, $isunknown(value_i[lane]) || (on_circle && in_quadrant), clk_i,
                rst_ni)
  end

endmodule
