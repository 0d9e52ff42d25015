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
  logic [GAIN_W-1:0] gain_q;
  logic [GAIN_W-1:0] bit_q;
  logic [1:0] phase_q;
  logic [GAIN_W-1:0] trial;
  logic [PRODUCT_W-1:0] kept_q;
  logic [PRODUCT_W-1:0] cross_q;
  logic [PRODUCT_W-1:0] corner_q;
  logic [PRODUCT_W-1:0] product_q;
  logic fits_q;

  assign trial = gain_q | bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
      bit_q <= '0;
      phase_q <= '0;
      kept_q <= '0;
      cross_q <= '0;
      corner_q <= '0;
      product_q <= '0;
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
          product_q <= kept_q + cross_q + corner_q;
          phase_q   <= 2'(PHASE_COMPARE);
        end
        2'(PHASE_COMPARE): begin
          fits_q  <= product_q <= limit_q;
          phase_q <= 2'(PHASE_UPDATE);
        end
        default: begin
          if (fits_q) begin
            gain_q  <= trial;
            kept_q  <= product_q;
            cross_q <= (cross_q >> 1) + corner_q;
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
