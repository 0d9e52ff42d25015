// LO offset word of foe: integrator and slew limit
//
// The integrator L adds a scaled copy of each new frequency estimate, and
// the word register S follows L by at most the slew limit per clock. While
// the limit is on and S has not reached L, L ignores new estimates, so it
// cannot run ahead of the LO and make it overshoot. The word is S's integer
// part.
module tdr_foe_lo
  import tdr_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input logic update_i,
    input logic enable_i,
    input logic [3:0] shift_i,
    input logic signed [FREQ_W-1:0] estimate_i,
    input logic [15:0] slew_i,
    output logic signed [LO_W-1:0] lo_offset_o
);

  `include "tdr_assert.svh"

  localparam int ACC_W = 32;
  localparam int FRAC_W = 16;
  localparam int SLEW_W = 16;
  localparam int SLEW_SCALE_LOG2 = 2;
  localparam int STEP_W = SLEW_W + SLEW_SCALE_LOG2;
  localparam int WIDE_W = ACC_W + 3;

  // Step per clock in the integrator's own units
  logic [STEP_W-1:0] step;
  logic signed [WIDE_W-1:0] step_wide;
  logic limited;

  assign step = {slew_i, SLEW_SCALE_LOG2'(0)};
  assign step_wide = $signed(WIDE_W'(step));
  assign limited = slew_i != '0;

  // Integrator, held while the word is still on its way
  logic signed [ACC_W-1:0] integral_q;
  logic signed [ACC_W-1:0] word_q;
  logic signed [ACC_W-1:0] increment;
  logic signed [ACC_W:0] sum;
  logic settled;

  assign settled = !limited || word_q == integral_q;
  assign increment = $signed({estimate_i, FRAC_W'(0)}) >>> shift_i;
  assign sum = (ACC_W + 1)'(integral_q) + (ACC_W + 1)'(increment);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integral_q <= '0;
    end else if (clear_i) begin
      integral_q <= '0;
    end else if (update_i && enable_i && settled) begin
      if (sum[ACC_W] != sum[ACC_W-1]) begin
        integral_q <= {sum[ACC_W], {(ACC_W - 1) {!sum[ACC_W]}}};
      end else begin
        integral_q <= sum[ACC_W-1:0];
      end
    end
  end

  // Slewed word. The two excess sums are three-operand adds, so the
  // decision takes one carry chain and both moved values are formed beside it.
  logic signed [WIDE_W-1:0] excess_up;
  logic signed [WIDE_W-1:0] excess_down;
  logic signed [ ACC_W-1:0] raised;
  logic signed [ ACC_W-1:0] lowered;
  logic signed [ ACC_W-1:0] word_d;

  assign excess_up = WIDE_W'(integral_q) - WIDE_W'(word_q) - step_wide;
  assign excess_down = WIDE_W'(integral_q) - WIDE_W'(word_q) + step_wide;
  assign raised = word_q + ACC_W'(step);
  assign lowered = word_q - ACC_W'(step);

  always_comb begin
    word_d = integral_q;
    if (limited && excess_up > 0) begin
      word_d = raised;
    end else if (limited && excess_down < 0) begin
      word_d = lowered;
    end
  end

  // A clear leaves the word alone, because a jump of the LO would step the
  // link delay after the dispersion equalizer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else begin
      word_q <= word_d;
    end
  end

  assign lo_offset_o = word_q[ACC_W-1-:LO_W];

  // Invariants
`ifndef SYNTHESIS
  logic signed [ACC_W-1:0] last_word_q;
  logic signed [ACC_W-1:0] last_integral_q;
  logic signed [WIDE_W-1:0] last_step_q;
  logic last_limited_q;
  logic last_held_q;
  logic signed [WIDE_W-1:0] word_move;
  logic signed [LO_W:0] output_move;
  logic signed [LO_W:0] output_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_word_q <= '0;
      last_integral_q <= '0;
      last_step_q <= '0;
      last_limited_q <= 1'b0;
      last_held_q <= 1'b0;
    end else begin
      last_word_q <= word_q;
      last_integral_q <= integral_q;
      last_step_q <= step_wide;
      last_limited_q <= limited;
      last_held_q <= limited && word_q != integral_q && !clear_i;
    end
  end

  assign word_move = WIDE_W'(word_q) - WIDE_W'(last_word_q);
  assign output_move = (LO_W + 1)'(lo_offset_o) - (LO_W + 1)'($signed(last_word_q[ACC_W-1-:LO_W]));
  assign output_bound = (LO_W + 1)'(last_step_q >>> FRAC_W) + (LO_W + 1)'(1);

  `TDR_ASSERT(a_slew_step, last_limited_q |-> word_move <= last_step_q && word_move >= -last_step_q,
              clk_i, rst_ni)
  `TDR_ASSERT(a_output_step,
              last_limited_q |-> output_move <= output_bound && output_move >= -output_bound,
              clk_i, rst_ni)
  `TDR_ASSERT(a_unlimited_follow, !last_limited_q |-> word_q == last_integral_q, clk_i, rst_ni)
  `TDR_ASSERT(
      a_unlimited_settled,
      !last_limited_q && integral_q == last_integral_q |-> lo_offset_o == integral_q[ACC_W-1-:LO_W],
      clk_i, rst_ni)
  `TDR_ASSERT(a_hold_while_slewing, last_held_q |-> integral_q == last_integral_q, clk_i, rst_ni)
`endif
  `TDR_ASSERT_KNOWN(a_known_word, {integral_q, word_q}, clk_i, rst_ni)

endmodule
