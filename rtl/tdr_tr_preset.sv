// Feed-forward timing estimate that presets the Farrow phase at acquisition
//
// The square-law estimator for two samples per symbol gives a vector whose
// angle is the lateness of the input in symbols. We sum it over the first
// samples of 32 beats after acquire_i, take the angle with a CORDIC and turn
// it into a Farrow phase that reads the symbols on centre.
module tdr_tr_preset
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8,
    parameter int PARTS = 4,
    parameter int TAU_W = 20
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input logic acquire_i,
    input logic [PARTS-1:0][2*SYM_PER_CLK-1:0][SMP_W-1:0] block_i,
    output logic valid_o,
    output logic signed [TAU_W-1:0] tau_o
);

  `include "tdr_assert.svh"

  localparam int SAMPLES = 2 * SYM_PER_CLK;
  localparam int USED = (SAMPLES < 32) ? SAMPLES : 32;
  localparam int TERMS = PARTS * USED;
  localparam int PRODUCT_W = 2 * SMP_W;
  localparam int ACC_W = 32;
  localparam int WINDOW_BEATS = 32;
  localparam int WINDOW_COUNT_W = $clog2(WINDOW_BEATS + 1);
  localparam int SCALE_SHIFT = 9;
  localparam int CORDIC_W = 22;
  localparam int TAU_SHIFT = 3;

  typedef logic signed [SMP_W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  sample_t [PARTS-1:0][2*SYM_PER_CLK-1:0] block;
  assign block = block_i;

  function automatic logic signed [CORDIC_W-1:0] sat_cordic(logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] scaled;
    scaled = value >>> SCALE_SHIFT;
    if (scaled > ACC_W'((1 << (CORDIC_W - 1)) - 1)) begin
      return CORDIC_W'((1 << (CORDIC_W - 1)) - 1);
    end else if (scaled < -ACC_W'(1 << (CORDIC_W - 1))) begin
      return CORDIC_W'(-(1 << (CORDIC_W - 1)));
    end
    return CORDIC_W'(scaled);
  endfunction

  // Power and neighbour products, with even and odd samples summed apart so
  // that the sign of an odd sample is applied after the trees
  localparam int HALF = TERMS / 2;
  localparam int HALF_SUM_W = PRODUCT_W + $clog2(HALF);

  product_t [1:0][HALF-1:0] power_product;
  product_t [1:0][HALF-1:0] cross_product;

  always_comb begin
    for (int c = 0; c < PARTS; c++) begin
      for (int j = 0; j < USED; j++) begin
        power_product[j%2][c*USED/2+j/2] = PRODUCT_W'(block[c][j]) * PRODUCT_W'(block[c][j]);
        if (j == 0) begin
          cross_product[0][c*USED/2] = '0;
        end else begin
          cross_product[j%2][c*USED/2+j/2] = PRODUCT_W'(block[c][j]) * PRODUCT_W'(block[c][j-1]);
        end
      end
    end
  end

  typedef logic signed [HALF_SUM_W-1:0] half_sum_t;

  half_sum_t [1:0] power_sum;
  half_sum_t [1:0] cross_sum;

  // The trees register the products at their inputs
  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    tdr_sum_tree #(
        .COUNT(HALF),
        .IN_W(PRODUCT_W),
        .FIRST_LEVELS(1)
    ) u_power_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .data_i (power_product[parity]),
        .sum_o  (power_sum[parity])
    );

    tdr_sum_tree #(
        .COUNT(HALF),
        .IN_W(PRODUCT_W),
        .FIRST_LEVELS(1)
    ) u_cross_sum (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i),
        .data_i (cross_product[parity]),
        .sum_o  (cross_sum[parity])
    );
  end

  // Window of 32 beats
  logic [WINDOW_COUNT_W-1:0] count_q;
  logic signed [ACC_W-1:0] acc_re_q;
  logic signed [ACC_W-1:0] acc_im_q;
  logic start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      acc_re_q <= '0;
      acc_im_q <= '0;
      start_q  <= 1'b0;
    end else if (clear_i) begin
      count_q  <= '0;
      acc_re_q <= '0;
      acc_im_q <= '0;
      start_q  <= 1'b0;
    end else if (acquire_i) begin
      count_q  <= WINDOW_COUNT_W'(WINDOW_BEATS);
      acc_re_q <= '0;
      acc_im_q <= '0;
      start_q  <= 1'b0;
    end else begin
      start_q <= (count_q == WINDOW_COUNT_W'(1));
      if (count_q != '0) begin
        count_q  <= count_q - 1'b1;
        acc_re_q <= acc_re_q + ACC_W'(power_sum[0]) - ACC_W'(power_sum[1]);
        acc_im_q <= acc_im_q + ACC_W'(cross_sum[0]) - ACC_W'(cross_sum[1]);
      end
    end
  end

  // Angle and phase
  logic angle_valid;
  phase_t angle;
  logic signed [PHASE_W-1:0] lateness;

  tdr_tr_cordic #(
      .IN_W(CORDIC_W)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .flush_i(acquire_i),
      .valid_i(start_q),
      .re_i   (sat_cordic(acc_re_q)),
      .im_i   (sat_cordic(acc_im_q)),
      .valid_o(angle_valid),
      .angle_o(angle)
  );

  assign lateness = -$signed(angle);
  assign valid_o = angle_valid;
  assign tau_o = TAU_W'(lateness) <<< TAU_SHIFT;

  `TDR_ASSERT(start_after_window, start_q |-> $past(count_q == WINDOW_COUNT_W'(1)), clk_i, rst_ni)
  `TDR_ASSERT_NEVER(preset_in_window,
                    valid_o && ((tau_o >= TAU_W'(1 << 18)) || (tau_o < -TAU_W'(1 << 18))), clk_i,
                    rst_ni)

endmodule
