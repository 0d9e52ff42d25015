// Rotation by exp(-j * phase) with the phase given a clock ahead of the data
//
// The arithmetic is exactly that of tdr_rotate. Because the phase comes a
// clock early, its table lookup is registered before the data arrives, and
// the data then needs only the products and the rounded sums, two clocks.
module tdr_eq_turn
  import tdr_pkg::*;
#(
    parameter int LANES = 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  phase_t [LANES-1:0] phase_i,
    input  sym_t   [LANES-1:0] data_i,
    output sym_t   [LANES-1:0] data_o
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
  product_t [LANES-1:0] product_q;
  sym_t     [LANES-1:0] result_q;

  // Lookup, a clock ahead of the data
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lookup
    tdr_rotate_coef u_coef (
        .phase_i(phase_i[lane]),
        .cos_o  (coef_d[lane].cos),
        .sin_o  (coef_d[lane].sin)
    );
  end

  // Products, then rounded sums
  always_ff @(posedge clk_i) begin
    coef_q <= coef_d;
    for (int lane = 0; lane < LANES; lane++) begin
      product_q[lane].re_cos <= PRODUCT_W'(data_i[lane].re) * PRODUCT_W'(coef_q[lane].cos);
      product_q[lane].im_sin <= PRODUCT_W'(data_i[lane].im) * PRODUCT_W'(coef_q[lane].sin);
      product_q[lane].im_cos <= PRODUCT_W'(data_i[lane].im) * PRODUCT_W'(coef_q[lane].cos);
      product_q[lane].re_sin <= PRODUCT_W'(data_i[lane].re) * PRODUCT_W'(coef_q[lane].sin);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      result_q[lane].re <= round_saturate(
          SUM_W'(product_q[lane].re_cos) + SUM_W'(product_q[lane].im_sin)
      );
      result_q[lane].im <= round_saturate(
          SUM_W'(product_q[lane].im_cos) - SUM_W'(product_q[lane].re_sin)
      );
    end
  end

  assign data_o = result_q;

  // Coefficients lie on the unit circle
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    localparam int RADIUS_W = 2 * COEF_W + 2;
    localparam int RADIUS_SLACK = 1 << (FRAC_W + 1);
    localparam int RADIUS_ONE = 1 << (2 * FRAC_W);
    logic signed [RADIUS_W-1:0] radius_sq;

    assign radius_sq = RADIUS_W'(coef_d[lane].cos) * RADIUS_W'(coef_d[lane].cos) +
        RADIUS_W'(coef_d[lane].sin) * RADIUS_W'(coef_d[lane].sin);

    `TDR_ASSERT(
        a_unit_circle, $isunknown(phase_i[lane]
        ) || (radius_sq > RADIUS_ONE - RADIUS_SLACK && radius_sq < RADIUS_ONE + RADIUS_SLACK),
        clk_i, rst_ni)
  end

endmodule
