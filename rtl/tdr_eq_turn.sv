// Rotation by exp(-j * phase) with the phase given PHASE_LEAD clocks ahead of the data
//
// The arithmetic is that of tdr_rotate, through the same tdr_rotate_mult.
// Because the phase comes early, it is registered as it enters and waits
// here, and its quadrant fold and its table read are registered one after
// the other before the data arrives. The data then needs only the products
// and the rounded sums, two clocks.
module tdr_eq_turn
  import tdr_pkg::*;
  import tdr_rotate_pkg::*;
#(
    parameter int LANES = 2,
    parameter int PHASE_LEAD = 3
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

  typedef struct packed {
    logic signed [COEF_W-1:0] cos;
    logic signed [COEF_W-1:0] sin;
  } coef_t;

  localparam int WAIT = PHASE_LEAD - 2;

  phase_t [WAIT-1:0][LANES-1:0] wait_q;
  rotate_index_t [LANES-1:0] index_d;
  rotate_index_t [LANES-1:0] index_q;
  rotate_value_t [LANES-1:0] value;
  coef_t [LANES-1:0] coef_d;
  coef_t [LANES-1:0] coef_q;
  logic [LANES-1:0][COEF_W-1:0] cos_q;
  logic [LANES-1:0][COEF_W-1:0] sin_q;

  // Wait, fold two clocks ahead of the data, then the table read
  always_ff @(posedge clk_i) begin
    wait_q[0] <= phase_i;
    for (int i = 1; i < WAIT; i++) begin
      wait_q[i] <= wait_q[i-1];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lookup
    tdr_rotate_index u_index (
        .phase_i(wait_q[WAIT-1][lane]),
        .index_o(index_d[lane])
    );

    tdr_rotate_read u_read (
        .index_i(index_q[lane]),
        .value_o(value[lane])
    );

    tdr_rotate_sign u_sign (
        .value_i(value[lane]),
        .cos_o  (coef_d[lane].cos),
        .sin_o  (coef_d[lane].sin)
    );
  end

  always_ff @(posedge clk_i) begin
    index_q <= index_d;
    coef_q  <= coef_d;
  end

  // Products, then rounded sums
  for (genvar lane = 0; lane < LANES; lane++) begin : g_coef
    assign cos_q[lane] = coef_q[lane].cos;
    assign sin_q[lane] = coef_q[lane].sin;
  end

  tdr_rotate_mult #(
      .LANES(LANES)
  ) u_mult (
      .clk_i (clk_i),
      .data_i(data_i),
      .cos_i (cos_q),
      .sin_i (sin_q),
      .data_o(data_o)
  );

  if (PHASE_LEAD < 3) begin : g_bad_lead
    $error("tdr_eq_turn needs the phase at least 3 clocks ahead of the data");
  end

  // Coefficients lie on the unit circle
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    localparam int RADIUS_W = 2 * COEF_W + 2;
    localparam int RADIUS_SLACK = 1 << (FRAC_W + 1);
    localparam int RADIUS_ONE = 1 << (2 * FRAC_W);
    logic signed [RADIUS_W-1:0] radius_sq;

    assign radius_sq = RADIUS_W'(coef_d[lane].cos) * RADIUS_W'(coef_d[lane].cos) +
        RADIUS_W'(coef_d[lane].sin) * RADIUS_W'(coef_d[lane].sin);

    `TDR_ASSERT(
        a_unit_circle, $isunknown(index_q[lane]
        ) || (radius_sq > RADIUS_ONE - RADIUS_SLACK && radius_sq < RADIUS_ONE + RADIUS_SLACK),
        clk_i, rst_ni)
  end

endmodule
