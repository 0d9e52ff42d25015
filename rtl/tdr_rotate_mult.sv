// Products and rounded sums of a rotation by coefficients from the table
//
// The data and the coefficients come in on the same clock. The four products
// are registered, then the two sums are rounded, shifted and saturated, so the
// result leaves two clocks later.
module tdr_rotate_mult
  import tdr_pkg::*;
#(
    parameter int LANES = 8
) (
    input  logic                                clk_i,
    input  sym_t [LANES-1:0]                    data_i,
    input  logic [LANES-1:0][ROTATE_COEF_W-1:0] cos_i,
    input  logic [LANES-1:0][ROTATE_COEF_W-1:0] sin_i,
    output sym_t [LANES-1:0]                    data_o
);

  localparam int COEF_W = ROTATE_COEF_W;
  localparam int FRAC_W = ROTATE_COEF_FRAC;
  localparam int PRODUCT_W = SYM_W + COEF_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SHIFTED_W = SUM_W - FRAC_W;
  localparam logic signed [SHIFTED_W-1:0] SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam logic signed [SHIFTED_W-1:0] SYM_MIN = -(1 << (SYM_W - 1));
  localparam logic signed [SUM_W-1:0] ROUND_HALF = 1 << (FRAC_W - 1);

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

  product_t [LANES-1:0] product_d;
  product_t [LANES-1:0] product_q;
  sym_t     [LANES-1:0] result_d;
  sym_t     [LANES-1:0] result_q;

  // Products
  for (genvar lane = 0; lane < LANES; lane++) begin : g_product
    logic signed [COEF_W-1:0] cos;
    logic signed [COEF_W-1:0] sin;

    assign cos = cos_i[lane];
    assign sin = sin_i[lane];
    assign product_d[lane].re_cos = data_i[lane].re * cos;
    assign product_d[lane].im_sin = data_i[lane].im * sin;
    assign product_d[lane].im_cos = data_i[lane].im * cos;
    assign product_d[lane].re_sin = data_i[lane].re * sin;
  end

  // Sums, rounding and saturation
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
    product_q <= product_d;
    result_q  <= result_d;
  end

  assign data_o = result_q;

endmodule
