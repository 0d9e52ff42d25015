// Twiddle layer after a radix-2 squared pair: each position has its own
// constant twiddle, so the four products are constant multiplications. The
// products are registered, then their sums are rounded, halved and
// saturated.
module tdr_cdc_twiddle
  import tdr_cdc_pkg::*;
  import tdr_cdc_twiddle_pkg::*;
#(
    parameter  int POINTS_LOG2 = 5,
    parameter  int STAGE       = 2,
    parameter  int IN_W        = CDC_DATA_W + 2,
    localparam int POINTS      = 1 << POINTS_LOG2,
    localparam int OUT_W       = CDC_DATA_W
) (
    input  logic                           clk_i,
    input  logic [POINTS-1:0][ 2*IN_W-1:0] data_i,
    output logic [POINTS-1:0][2*OUT_W-1:0] data_o,
    output logic                           saturated_o
);

  localparam int BLOCK_BIT = POINTS_LOG2 - STAGE;
  localparam int HALVE_SHIFT = CDC_TWIDDLE_FRAC + 1;
  localparam int SIZE_LOG2 = BLOCK_BIT + 2;
  localparam int STEP_LOG2 = $clog2(CDC_TWIDDLE_STEPS) - SIZE_LOG2;
  // No twiddle exceeds 2^14 in magnitude, so a product needs one bit less
  // than the sum of the operand widths
  localparam int PRODUCT_W = IN_W + CDC_TWIDDLE_W - 1;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SHIFTED_W = SUM_W - HALVE_SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (HALVE_SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0] OUT_MAX = SHIFTED_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] OUT_MIN = -SHIFTED_W'(1 << (OUT_W - 1));

  typedef struct packed {
    logic signed [IN_W-1:0] re;
    logic signed [IN_W-1:0] im;
  } in_t;

  typedef struct packed {
    logic signed [OUT_W-1:0] re;
    logic signed [OUT_W-1:0] im;
  } out_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re_cos;
    logic signed [PRODUCT_W-1:0] im_sin;
    logic signed [PRODUCT_W-1:0] im_cos;
    logic signed [PRODUCT_W-1:0] re_sin;
  } product_t;

  // Step on the 256-point grid for position p
  function automatic int twiddle_step(int p);
    int exponent;
    exponent = (p % (1 << BLOCK_BIT)) * (((p >> (BLOCK_BIT + 1)) & 1) + 2 * ((p >> BLOCK_BIT) & 1));
    return exponent << STEP_LOG2;
  endfunction

  product_t [POINTS-1:0] product_d;
  product_t [POINTS-1:0] product_q;
  out_t     [POINTS-1:0] result_d;
  out_t     [POINTS-1:0] result_q;
  logic     [POINTS-1:0] clipped;
  logic                  saturated_q;

  // Products
  for (genvar p = 0; p < POINTS; p++) begin : g_product
    localparam cdc_twiddle_t TWIDDLE = cdc_twiddle(twiddle_step(p));

    in_t value;

    assign value = in_t'(data_i[p]);
    assign product_d[p].re_cos = value.re * TWIDDLE.cos;
    assign product_d[p].im_sin = value.im * TWIDDLE.sin;
    assign product_d[p].im_cos = value.im * TWIDDLE.cos;
    assign product_d[p].re_sin = value.re * TWIDDLE.sin;
  end

  // Sums, times cos - j sin
  for (genvar p = 0; p < POINTS; p++) begin : g_sum
    logic signed [SUM_W-1:0] re_sum;
    logic signed [SUM_W-1:0] im_sum;
    logic signed [SHIFTED_W-1:0] re_shifted;
    logic signed [SHIFTED_W-1:0] im_shifted;

    assign re_sum = SUM_W'(product_q[p].re_cos) + SUM_W'(product_q[p].im_sin) + ROUND_HALF;
    assign im_sum = SUM_W'(product_q[p].im_cos) - SUM_W'(product_q[p].re_sin) + ROUND_HALF;
    assign re_shifted = SHIFTED_W'(re_sum >>> HALVE_SHIFT);
    assign im_shifted = SHIFTED_W'(im_sum >>> HALVE_SHIFT);

    always_comb begin
      result_d[p].re = re_shifted[OUT_W-1:0];
      result_d[p].im = im_shifted[OUT_W-1:0];
      clipped[p] = 1'b0;
      if (re_shifted > OUT_MAX) begin
        result_d[p].re = OUT_MAX[OUT_W-1:0];
        clipped[p] = 1'b1;
      end else if (re_shifted < OUT_MIN) begin
        result_d[p].re = OUT_MIN[OUT_W-1:0];
        clipped[p] = 1'b1;
      end
      if (im_shifted > OUT_MAX) begin
        result_d[p].im = OUT_MAX[OUT_W-1:0];
        clipped[p] = 1'b1;
      end else if (im_shifted < OUT_MIN) begin
        result_d[p].im = OUT_MIN[OUT_W-1:0];
        clipped[p] = 1'b1;
      end
    end
  end

  // Data only, the valid mark travels beside it
  always_ff @(posedge clk_i) begin
    product_q   <= product_d;
    result_q    <= result_d;
    saturated_q <= |clipped;
  end

  assign data_o = result_q;
  assign saturated_o = saturated_q;

endmodule
