// AGC gain preset from the measured input power
//
// Once a signal is first seen, we sum 16 input power readings and find the
// largest gain whose output power stays at or below the target, one bit per
// three cycles from the top: trial product, compare, update. The trial product
// psum * (gain | 2^k)^2 is built from running terms by shifts and adds alone,
// so the search has no multiplier. The result is offered for one cycle, 64
// cycles after the start.
//
// The power reading comes a clock early and is registered here, beside the
// adder that reads it. A clear restarts only the count, the power sum and
// that register, because the search loads all of its own registers before
// it reads them, which keeps the clear off the wide search adders.
module tdr_fe_preset #(
    parameter int POWER_W = 16,
    parameter int GAIN_W  = 16
) (
    input  logic               clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               clear_i,
    input  logic               start_i,
    input  logic [POWER_W-1:0] power_i,
    input  logic [POWER_W-1:0] target_i,
    output logic               valid_o,
    output logic [ GAIN_W-1:0] gain_o
);

  `include "tdr_assert.svh"

  localparam int READINGS = 16;
  localparam int PSUM_W = POWER_W + $clog2(READINGS);
  localparam int PRODUCT_W = PSUM_W + 2 * GAIN_W;
  localparam int TARGET_SHIFT = 28;
  localparam int PHASES = 3;
  localparam int LAST_CYCLE = READINGS + PHASES * GAIN_W;
  localparam int COUNT_W = $clog2(LAST_CYCLE + 1);

  localparam int PHASE_SUM = 0;
  localparam int PHASE_COMPARE = 1;
  localparam int PHASE_UPDATE = 2;

  // Cycle count from the start, 0 while idle
  logic [COUNT_W-1:0] count_q;
  logic summing;
  logic searching;

  assign summing   = (count_q != '0) && (count_q <= COUNT_W'(READINGS));
  assign searching = count_q > COUNT_W'(READINGS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= COUNT_W'(1);
    end else if (count_q == COUNT_W'(LAST_CYCLE)) begin
      count_q <= '0;
    end else if (count_q != '0) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Power sum and limit
  logic [POWER_W-1:0] power_q;
  logic [PSUM_W-1:0] psum_d;
  logic [PSUM_W-1:0] psum_q;
  logic [PRODUCT_W-1:0] limit_q;

  assign psum_d = psum_q + PSUM_W'(power_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q <= '0;
      psum_q  <= '0;
    end else if (clear_i) begin
      power_q <= '0;
      psum_q  <= '0;
    end else begin
      power_q <= power_i;
      if (summing) begin
        psum_q <= psum_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else if (count_q == COUNT_W'(READINGS)) begin
      limit_q <= PRODUCT_W'(target_i) << TARGET_SHIFT;
    end
  end

  // Bit search. With k the bit under trial and g the gain found so far (bits
  // above k only), the trial product is
  //   psum * (g + 2^k)^2 = psum * g^2 + (psum * g << (k + 1)) + (psum << 2k)
  // and we keep the three terms in kept_q, cross_q and corner_q. Every shift
  // right below drops only zero bits, so the sum stays exact.
  //
  // The 52-bit adds are split in halves. The sum phase registers the low
  // half with its carry and the upper half for either carry, the compare
  // phase picks the upper half and compares half by half, and the update
  // takes the picked sums, so no phase has a carry chain longer than a half.
  localparam int LOW_W = PRODUCT_W / 2;
  localparam int HIGH_W = PRODUCT_W - LOW_W;

  typedef struct packed {
    logic [1:0][HIGH_W-1:0] high;
    logic carry;
    logic [LOW_W-1:0] low;
  } split_sum_t;

  function automatic split_sum_t split_add(logic [PRODUCT_W-1:0] left, logic [PRODUCT_W-1:0] right);
    split_sum_t result;
    logic [LOW_W:0] low;
    low = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};
    result.low = low[LOW_W-1:0];
    result.carry = low[LOW_W];
    for (int c = 0; c < 2; c++) begin
      result.high[c] = left[PRODUCT_W-1:LOW_W] + right[PRODUCT_W-1:LOW_W] + HIGH_W'(c);
    end
    return result;
  endfunction

  function automatic logic [PRODUCT_W-1:0] split_result(split_sum_t sum);
    return {sum.high[sum.carry], sum.low};
  endfunction

  logic [GAIN_W-1:0] gain_q;
  logic [GAIN_W-1:0] bit_q;
  logic [1:0] phase_q;
  logic [GAIN_W-1:0] trial;
  logic [PRODUCT_W-1:0] kept_q;
  logic [PRODUCT_W-1:0] cross_q;
  logic [PRODUCT_W-1:0] corner_q;
  logic [PRODUCT_W-1:0] save;
  logic [PRODUCT_W-1:0] spill;
  split_sum_t product_q;
  split_sum_t cross_next_q;
  logic [PRODUCT_W-1:0] product;
  logic [1:0] high_below;
  logic [1:0] high_equal;
  logic low_fits;
  logic fits_q;

  assign trial = gain_q | bit_q;

  // Three terms to two by a carry-save step
  assign save = kept_q ^ cross_q ^ corner_q;
  assign spill = ((kept_q & cross_q) | (kept_q & corner_q) | (cross_q & corner_q)) << 1;

  assign product = split_result(product_q);
  assign low_fits = product_q.low <= limit_q[LOW_W-1:0];

  for (genvar c = 0; c < 2; c++) begin : g_high_compare
    assign high_below[c] = product_q.high[c] < limit_q[PRODUCT_W-1:LOW_W];
    assign high_equal[c] = product_q.high[c] == limit_q[PRODUCT_W-1:LOW_W];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
      bit_q <= '0;
      phase_q <= '0;
      kept_q <= '0;
      cross_q <= '0;
      corner_q <= '0;
      product_q <= '0;
      cross_next_q <= '0;
      fits_q <= 1'b0;
    end else if (count_q == COUNT_W'(READINGS)) begin
      gain_q <= '0;
      bit_q <= GAIN_W'(1) << (GAIN_W - 1);
      phase_q <= 2'(PHASE_SUM);
      kept_q <= '0;
      cross_q <= '0;
      corner_q <= PRODUCT_W'(psum_d) << (2 * (GAIN_W - 1));
    end else if (searching) begin
      case (phase_q)
        2'(PHASE_SUM): begin
          product_q <= split_add(save, spill);
          cross_next_q <= split_add(cross_q >> 1, corner_q);
          phase_q <= 2'(PHASE_COMPARE);
        end
        2'(PHASE_COMPARE): begin
          fits_q  <= high_below[product_q.carry] || (high_equal[product_q.carry] && low_fits);
          phase_q <= 2'(PHASE_UPDATE);
        end
        default: begin
          if (fits_q) begin
            gain_q  <= trial;
            kept_q  <= product;
            cross_q <= split_result(cross_next_q);
          end else begin
            cross_q <= cross_q >> 1;
          end
          corner_q <= corner_q >> 2;
          bit_q    <= bit_q >> 1;
          phase_q  <= 2'(PHASE_SUM);
        end
      endcase
    end
  end

  // The last compare decides bit 0 in the cycle the gain is taken
  assign valid_o = count_q == COUNT_W'(LAST_CYCLE);
  assign gain_o  = fits_q ? trial : gain_q;

  // Invariants
  `TDR_ASSERT(last_bit_at_end, valid_o |-> (bit_q == GAIN_W'(1)) && (phase_q == 2'(PHASE_UPDATE)),
              clk_i, rst_ni)
  `TDR_ASSERT_NEVER(phase_range, phase_q == 2'd3, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(kept_fits, searching && (kept_q > limit_q), clk_i, rst_ni)
  `TDR_ASSERT_NEVER(start_once, start_i && (count_q != '0), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(gain_known, {valid_o, gain_o}, clk_i, rst_ni)

endmodule
