// Carrier frequency from the slope of the total phase, returned to foe
//
// Each pair of neighbouring valid beats gives the advance of the total phase
// of lane 0 of x across a beat: N steps of the ramp frequency that foe used
// plus the step of the unwrapped estimate. While cpe is locked a first-order
// average over about 1,024 symbols follows that advance. Unlocked, it simply
// follows foe's frequency, so the returned value starts from it at lock.
module tdr_cpe_track
  import tdr_pkg::*;
#(
    parameter int N = 8
) (
    input  logic                     clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  phase_t                   phase_i,
    input  phase_t                   ramp_first_i,
    input  phase_t                   ramp_second_i,
    input  logic                     valid_i,
    input  logic                     locked_i,
    output logic signed [FREQ_W-1:0] freq_o
);

  `include "tdr_assert.svh"

  localparam int LANE_LOG2 = $clog2(N);
  localparam int FRACTION = 16;
  localparam int AVERAGE_LOG2 = 10;
  localparam int GAIN_SHIFT = AVERAGE_LOG2 - LANE_LOG2;
  localparam int SAMPLE_W = FREQ_W + LANE_LOG2 + 1;
  localparam int ESTIMATE_W = 34;
  localparam int ROUNDED_W = ESTIMATE_W - FRACTION;
  localparam logic signed [ROUNDED_W-1:0] LIMIT = 10240;

  // Input registers
  phase_t phase_q;
  phase_t ramp_first_q;
  phase_t ramp_second_q;
  logic   valid_q;

  always_ff @(posedge clk_i) begin
    phase_q <= phase_i;
    ramp_first_q <= ramp_first_i;
    ramp_second_q <= ramp_second_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // Advance of the total phase across the previous beat
  logic signed [FREQ_W-1:0] frequency;
  logic signed [FREQ_W-1:0] last_frequency_q;
  phase_t last_phase_q;
  logic last_valid_q;
  logic signed [PHASE_W-1:0] phase_step;
  logic signed [SAMPLE_W-1:0] sample_d;
  logic signed [SAMPLE_W-1:0] sample_q;
  logic signed [FREQ_W-1:0] plain_q;
  logic sampled_q;

  assign frequency  = $signed(ramp_second_q - ramp_first_q);
  assign phase_step = $signed(phase_q - last_phase_q);
  assign sample_d   = (SAMPLE_W'(last_frequency_q) <<< LANE_LOG2) + SAMPLE_W'(phase_step);

  always_ff @(posedge clk_i) begin
    last_phase_q <= phase_q;
    last_frequency_q <= frequency;
    sample_q <= sample_d;
    plain_q <= last_frequency_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      sampled_q <= 1'b0;
    end else begin
      last_valid_q <= valid_q;
      sampled_q <= valid_q && last_valid_q;
    end
  end

  // First-order average in units per symbol with 16 fraction bits
  logic signed [ESTIMATE_W-1:0] estimate_q;
  logic signed [  ESTIMATE_W:0] error;
  logic signed [ESTIMATE_W-1:0] scaled;

  assign scaled = ESTIMATE_W'(sample_q) <<< (FRACTION - LANE_LOG2);
  assign error  = (ESTIMATE_W + 1)'(scaled) - (ESTIMATE_W + 1)'(estimate_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
    end else if (sampled_q) begin
      if (locked_i) begin
        estimate_q <= estimate_q + ESTIMATE_W'(error >>> GAIN_SHIFT);
      end else begin
        estimate_q <= ESTIMATE_W'(plain_q) <<< FRACTION;
      end
    end
  end

  // Rounded and clamped to foe's range
  logic signed [ROUNDED_W-1:0] rounded;
  logic signed [FREQ_W-1:0] freq_q;

  assign rounded = ROUNDED_W'((estimate_q + ESTIMATE_W'(1 << (FRACTION - 1))) >>> FRACTION);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
    end else begin
      freq_q <= (rounded > LIMIT) ? FREQ_W'(LIMIT) : (rounded < -LIMIT) ? FREQ_W'(-LIMIT) :
          FREQ_W'(rounded);
    end
  end

  assign freq_o = freq_q;

  // The average stays between its samples, whose scaled magnitude is below 2^32
  localparam logic signed [ESTIMATE_W-1:0] SPAN = ESTIMATE_W'(1) <<< (ESTIMATE_W - 2);

  `TDR_ASSERT(a_estimate_span, $isunknown(estimate_q)
              || (estimate_q <= SPAN && estimate_q >= -SPAN), clk_i, rst_ni)
  `TDR_ASSERT(a_freq_range, freq_o <= FREQ_W'(LIMIT) && freq_o >= -FREQ_W'(LIMIT), clk_i, rst_ni)

endmodule
