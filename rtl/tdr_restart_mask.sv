// Valid mask for the beats that cdc holds at a soft restart
//
// A soft restart clears fe and tr but not cdc, whose pipeline still holds
// the beats taken before it. We drop the valid mark of exactly those beats,
// the cdc_latency(N) clocks after the clear, so that tr sees no valid beat
// until the first block of the restarted fe and its valid beats stay
// contiguous. The data and the tables are not touched.
module tdr_restart_mask #(
    parameter int HELD = 22
) (
    input  logic clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic clear_i,
    input  logic valid_i,
    output logic valid_o
);

  `include "tdr_assert.svh"

  localparam int COUNT_W = $clog2(HELD + 1);

  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= COUNT_W'(HELD);
    end else if (count_q != '0) begin
      count_q <= count_q - COUNT_W'(1);
    end
  end

  assign valid_o = valid_i && (count_q == '0);

  `TDR_ASSERT(count_in_range, count_q <= COUNT_W'(HELD), clk_i, rst_ni)
  `TDR_ASSERT(held_after_clear, clear_i |=> !valid_o [* HELD], clk_i, rst_ni)
  `TDR_ASSERT(pass_when_idle, (count_q == '0) |-> (valid_o == valid_i), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)

endmodule
