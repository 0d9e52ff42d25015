// Derotation of complex symbols by cosine and sine already read from the table
//
// The first stage applies the fold's signs and the clip and registers the
// coefficients, the second forms the four products and the third rounds,
// shifts and saturates the two sums. A caller that has its phase a clock early
// folds it and reads the table there, which leaves only the signs to this
// stage. INPUT_REGISTER registers the data and the table values first, one
// clock more, for a caller that drives them from across a module border.
module tdr_rotate_core
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
#(
    parameter int LANES = 8,
    parameter bit INPUT_REGISTER = 1'b0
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

  typedef struct packed {
    logic signed [COEF_W-1:0] cos;
    logic signed [COEF_W-1:0] sin;
  } coef_t;

  sym_t [LANES-1:0] data;
  rotate_value_t [LANES-1:0] value;
  coef_t [LANES-1:0] coef_d;
  coef_t [LANES-1:0] coef_q;
  sym_t [LANES-1:0] data_q;
  logic [LANES-1:0][COEF_W-1:0] cos_q;
  logic [LANES-1:0][COEF_W-1:0] sin_q;

  if (INPUT_REGISTER) begin : g_input_register
    sym_t [LANES-1:0] data_in_q;
    rotate_value_t [LANES-1:0] value_in_q;
    always_ff @(posedge clk_i) begin
      data_in_q  <= data_i;
      value_in_q <= value_i;
    end
    assign data  = data_in_q;
    assign value = value_in_q;
  end else begin : g_input_wire
    assign data  = data_i;
    assign value = value_i;
  end

  // Stage 1: signs and clip
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sign
    tdr_rotate_sign u_sign (
        .value_i(value[lane]),
        .cos_o  (coef_d[lane].cos),
        .sin_o  (coef_d[lane].sin)
    );
  end

  always_ff @(posedge clk_i) begin
    coef_q <= coef_d;
    data_q <= data;
  end

  // Stages 2 and 3: products, then rounded sums
  for (genvar lane = 0; lane < LANES; lane++) begin : g_coef
    assign cos_q[lane] = coef_q[lane].cos;
    assign sin_q[lane] = coef_q[lane].sin;
  end

  tdr_rotate_mult #(
      .LANES(LANES)
  ) u_mult (
      .clk_i (clk_i),
      .data_i(data_q),
      .cos_i (cos_q),
      .sin_i (sin_q),
      .data_o(data_o)
  );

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

    assign in_quadrant = (value[lane].cos_negate ? cos_wide <= 0 : cos_wide >= 0) &&
        (value[lane].sin_negate ? sin_wide <= 0 : sin_wide >= 0);

    `TDR_ASSERT(a_unit_circle, $isunknown(value[lane]) || (on_circle && in_quadrant), clk_i, rst_ni)
  end

endmodule
