// Product of every bin with its coefficient from the active table. The bins
// arrive unregistered from the transform's last stage and are registered
// here, the four products are registered, then their sums are rounded,
// halved and saturated. The module keeps its own copy of the active table,
// loaded from the table's next value, so that both of its wide inputs end on
// a register.
module tdr_cdc_product
  import tdr_pkg::*;
  import tdr_cdc_pkg::*;
#(
    parameter  int POINTS = 32,
    parameter  int IN_W   = CDC_DATA_W + 2,
    localparam int OUT_W  = CDC_DATA_W
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic      [POINTS-1:0][ 2*IN_W-1:0] data_i,
    input  cdc_coef_t [POINTS-1:0]              active_next_i,
    output logic      [POINTS-1:0][2*OUT_W-1:0] data_o,
    output logic                                saturated_o
);

  localparam int HALVE_SHIFT = CDC_COEF_FRAC + 1;
  localparam int PRODUCT_W = IN_W + CDC_COEF_W;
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
    logic signed [PRODUCT_W-1:0] re_re;
    logic signed [PRODUCT_W-1:0] im_im;
    logic signed [PRODUCT_W-1:0] re_im;
    logic signed [PRODUCT_W-1:0] im_re;
  } product_t;

  typedef cdc_coef_t [POINTS-1:0] table_t;

  function automatic table_t zero_dispersion();
    table_t value;
    for (int k = 0; k < POINTS; k++) begin
      value[k] = cdc_zero_dispersion(k);
    end
    return value;
  endfunction

  localparam table_t ZERO_DISPERSION = zero_dispersion();

  in_t      [POINTS-1:0] data_q;
  product_t [POINTS-1:0] product_d;
  product_t [POINTS-1:0] product_q;
  out_t     [POINTS-1:0] result_d;
  out_t     [POINTS-1:0] result_q;
  logic     [POINTS-1:0] clipped;
  logic                  saturated_q;

  // Input register, the transform's last stage
  always_ff @(posedge clk_i) begin
    data_q <= data_i;
  end

  // Copy of the active table, written from the same next value as the
  // table's own, so the two are equal in every clock. It is reset, unlike the
  // data, and an attribute stops synthesis from merging the equal copies
  // where it flattens the unit.
  (* keep *) table_t active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= ZERO_DISPERSION;
    end else begin
      active_q <= active_next_i;
    end
  end

  // Products
  for (genvar k = 0; k < POINTS; k++) begin : g_product
    assign product_d[k].re_re = data_q[k].re * active_q[k].re;
    assign product_d[k].im_im = data_q[k].im * active_q[k].im;
    assign product_d[k].re_im = data_q[k].re * active_q[k].im;
    assign product_d[k].im_re = data_q[k].im * active_q[k].re;
  end

  // Sums
  for (genvar k = 0; k < POINTS; k++) begin : g_sum
    logic signed [SUM_W-1:0] re_sum;
    logic signed [SUM_W-1:0] im_sum;
    logic signed [SHIFTED_W-1:0] re_shifted;
    logic signed [SHIFTED_W-1:0] im_shifted;

    assign re_sum = SUM_W'(product_q[k].re_re) - SUM_W'(product_q[k].im_im) + ROUND_HALF;
    assign im_sum = SUM_W'(product_q[k].re_im) + SUM_W'(product_q[k].im_re) + ROUND_HALF;
    assign re_shifted = SHIFTED_W'(re_sum >>> HALVE_SHIFT);
    assign im_shifted = SHIFTED_W'(im_sum >>> HALVE_SHIFT);

    always_comb begin
      result_d[k].re = re_shifted[OUT_W-1:0];
      result_d[k].im = im_shifted[OUT_W-1:0];
      clipped[k] = 1'b0;
      if (re_shifted > OUT_MAX) begin
        result_d[k].re = OUT_MAX[OUT_W-1:0];
        clipped[k] = 1'b1;
      end else if (re_shifted < OUT_MIN) begin
        result_d[k].re = OUT_MIN[OUT_W-1:0];
        clipped[k] = 1'b1;
      end
      if (im_shifted > OUT_MAX) begin
        result_d[k].im = OUT_MAX[OUT_W-1:0];
        clipped[k] = 1'b1;
      end else if (im_shifted < OUT_MIN) begin
        result_d[k].im = OUT_MIN[OUT_W-1:0];
        clipped[k] = 1'b1;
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
