// AGC gain preset from the measured input power
//
// Once a signal is first seen, we sum 16 input power readings and find the
// largest gain whose output power stays at or below the target, one bit per
// three cycles from the top: square of the trial gain, product with the sum,
// compare. The result is offered for one cycle, 64 cycles after the start.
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
  localparam int SQUARE_W = 2 * GAIN_W;
  localparam int PRODUCT_W = PSUM_W + SQUARE_W;
  localparam int TARGET_SHIFT = 28;
  localparam int PHASES = 3;
  localparam int LAST_CYCLE = READINGS + PHASES * GAIN_W;
  localparam int COUNT_W = $clog2(LAST_CYCLE + 1);

  localparam int PHASE_SQUARE = 0;
  localparam int PHASE_PRODUCT = 1;
  localparam int PHASE_COMPARE = 2;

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
  logic [PSUM_W-1:0] psum_q;
  logic [PRODUCT_W-1:0] limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psum_q  <= '0;
      limit_q <= '0;
    end else if (clear_i) begin
      psum_q  <= '0;
      limit_q <= '0;
    end else begin
      if (summing) begin
        psum_q <= psum_q + PSUM_W'(power_i);
      end
      if (count_q == COUNT_W'(READINGS)) begin
        limit_q <= PRODUCT_W'(target_i) << TARGET_SHIFT;
      end
    end
  end

  // Bit search
  logic [GAIN_W-1:0] gain_q;
  logic [GAIN_W-1:0] bit_q;
  logic [1:0] phase_q;
  logic [GAIN_W-1:0] trial;
  logic [SQUARE_W-1:0] square_q;
  logic [PRODUCT_W-1:0] product_q;
  logic fits;

  assign trial = gain_q | bit_q;
  assign fits  = product_q <= limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
      bit_q <= '0;
      phase_q <= '0;
      square_q <= '0;
      product_q <= '0;
    end else if (clear_i) begin
      gain_q <= '0;
      bit_q <= '0;
      phase_q <= '0;
      square_q <= '0;
      product_q <= '0;
    end else if (count_q == COUNT_W'(READINGS)) begin
      gain_q  <= '0;
      bit_q   <= GAIN_W'(1) << (GAIN_W - 1);
      phase_q <= 2'(PHASE_SQUARE);
    end else if (searching) begin
      case (phase_q)
        2'(PHASE_SQUARE): begin
          square_q <= SQUARE_W'(trial) * SQUARE_W'(trial);
          phase_q  <= 2'(PHASE_PRODUCT);
        end
        2'(PHASE_PRODUCT): begin
          product_q <= PRODUCT_W'(psum_q) * PRODUCT_W'(square_q);
          phase_q   <= 2'(PHASE_COMPARE);
        end
        default: begin
          if (fits) begin
            gain_q <= trial;
          end
          bit_q   <= bit_q >> 1;
          phase_q <= 2'(PHASE_SQUARE);
        end
      endcase
    end
  end

  // The last compare decides bit 0 in the cycle the gain is taken
  assign valid_o = count_q == COUNT_W'(LAST_CYCLE);
  assign gain_o  = fits ? trial : gain_q;

  // Invariants
  `TDR_ASSERT(last_bit_at_end, valid_o |-> (bit_q == GAIN_W'(1)) && (phase_q == 2'(PHASE_COMPARE)),
              clk_i, rst_ni)
  `TDR_ASSERT_NEVER(phase_range, phase_q == 2'd3, clk_i, rst_ni)
  `TDR_ASSERT_NEVER(start_once, start_i && (count_q != '0), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(gain_known, {valid_o, gain_o}, clk_i, rst_ni)

endmodule
