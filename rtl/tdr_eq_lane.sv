// One symbol lane of the butterfly: 72 products and a three-stage adder tree
//
// The 18 complex products of each output are formed from registered
// regressors and taps, then summed two adder levels per stage (36 to 9 to 3
// to 1 terms per component) and rounded to the symbol width. Every stage is
// registered, so a lane adds 5 clocks from its regressor to its output.
module tdr_eq_lane
  import tdr_pkg::*;
  import tdr_eq_pkg::*;
(
    input  logic       clk_i,
    input  regressor_t regressor_x_i,
    input  regressor_t regressor_y_i,
    input  tap_set_t   taps_i,
    output sym_t       x_o,
    output sym_t       y_o,
    output sym_t       x_local_o,
    output sym_t       y_local_o
);

  localparam int TERMS = 2 * TAPS;
  localparam int GROUPS = TERMS / 2;
  localparam int THIRDS = 3;
  localparam int PER_THIRD = GROUPS / THIRDS;
  localparam logic signed [FILTER_SUM_W-1:0] ROUND_HALF = 1 << (OUT_SHIFT - 1);
  localparam logic signed [SYM_W-1:0] SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam logic signed [SYM_W-1:0] SYM_MIN = -(1 << (SYM_W - 1));

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] rr;
    logic signed [PRODUCT_W-1:0] ii;
    logic signed [PRODUCT_W-1:0] ri;
    logic signed [PRODUCT_W-1:0] ir;
  } product_t;

  typedef struct packed {
    logic signed [FILTER_SUM_W-1:0] re;
    logic signed [FILTER_SUM_W-1:0] im;
  } sum_t;

  // The clamp is decided from the top bits of the rounded sum, so that it
  // adds no carry chain behind the rounding add
  function automatic logic signed [SYM_W-1:0] round_saturate(logic signed [FILTER_SUM_W-1:0] sum);
    logic signed [FILTER_SUM_W-1:0] rounded;
    logic [FILTER_SUM_W-OUT_SHIFT-SYM_W:0] top;
    rounded = sum + ROUND_HALF;
    top = rounded[FILTER_SUM_W-1:OUT_SHIFT+SYM_W-1];
    if (top == '0 || top == '1) begin
      return rounded[OUT_SHIFT+:SYM_W];
    end
    return rounded[FILTER_SUM_W-1] ? SYM_MIN : SYM_MAX;
  endfunction

  function automatic product_t complex_product(tap_t tap, smp_t sample);
    product_t product;
    product.rr = PRODUCT_W'(tap.re) * PRODUCT_W'(sample.re);
    product.ii = PRODUCT_W'(tap.im) * PRODUCT_W'(sample.im);
    product.ri = PRODUCT_W'(tap.re) * PRODUCT_W'(sample.im);
    product.ir = PRODUCT_W'(tap.im) * PRODUCT_W'(sample.re);
    return product;
  endfunction

  product_t [OUTPUTS-1:0][TERMS-1:0] product_q;
  sum_t [OUTPUTS-1:0][GROUPS-1:0] group_q;
  sum_t [OUTPUTS-1:0][THIRDS-1:0] third_q;
  sum_t [OUTPUTS-1:0] total_q;
  sym_t [OUTPUTS-1:0] out_q;
  // eq's update rows and lead pick read a copy of their own, so that the
  // flops of the unit's outputs drive the ports alone. The attribute keeps
  // synthesis from joining the equal registers.
  (* keep *) sym_t [OUTPUTS-1:0] local_q;

  // Products
  always_ff @(posedge clk_i) begin
    for (int o = 0; o < OUTPUTS; o++) begin
      for (int j = 0; j < TAPS; j++) begin
        for (int p = 0; p < 2; p++) begin
          product_q[o][p*TAPS+j] <=
              complex_product(taps_i[2*o+p][j], (p == 0) ? regressor_x_i[j] : regressor_y_i[j]);
        end
      end
    end
  end

  // Pairs of complex products
  always_ff @(posedge clk_i) begin
    for (int o = 0; o < OUTPUTS; o++) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_q[o][g].re <= FILTER_SUM_W'(product_q[o][2*g].rr) - FILTER_SUM_W'(product_q[o][2*g].ii)
            + FILTER_SUM_W'(product_q[o][2*g+1].rr) - FILTER_SUM_W'(product_q[o][2*g+1].ii);
        group_q[o][g].im <= FILTER_SUM_W'(product_q[o][2*g].ri) + FILTER_SUM_W'(product_q[o][2*g].ir)
            + FILTER_SUM_W'(product_q[o][2*g+1].ri) + FILTER_SUM_W'(product_q[o][2*g+1].ir);
      end
    end
  end

  // Thirds
  always_ff @(posedge clk_i) begin
    for (int o = 0; o < OUTPUTS; o++) begin
      for (int t = 0; t < THIRDS; t++) begin
        third_q[o][t].re <= group_q[o][PER_THIRD*t].re + group_q[o][PER_THIRD*t+1].re
            + group_q[o][PER_THIRD*t+2].re;
        third_q[o][t].im <= group_q[o][PER_THIRD*t].im + group_q[o][PER_THIRD*t+1].im
            + group_q[o][PER_THIRD*t+2].im;
      end
    end
  end

  // Total
  always_ff @(posedge clk_i) begin
    for (int o = 0; o < OUTPUTS; o++) begin
      total_q[o].re <= third_q[o][0].re + third_q[o][1].re + third_q[o][2].re;
      total_q[o].im <= third_q[o][0].im + third_q[o][1].im + third_q[o][2].im;
    end
  end

  // Round and saturate
  always_ff @(posedge clk_i) begin
    for (int o = 0; o < OUTPUTS; o++) begin
      out_q[o].re   <= round_saturate(total_q[o].re);
      out_q[o].im   <= round_saturate(total_q[o].im);
      local_q[o].re <= round_saturate(total_q[o].re);
      local_q[o].im <= round_saturate(total_q[o].im);
    end
  end

  assign x_o = out_q[0];
  assign y_o = out_q[1];
  assign x_local_o = local_q[0];
  assign y_local_o = local_q[1];

endmodule
