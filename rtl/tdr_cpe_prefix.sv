// Inclusive prefix sums across lanes, two adder levels per clock
//
// A Kogge-Stone tree: level l adds the value 2^l lanes below, so lane L ends up
// with the sum of lanes 0 to L. Registers sit after every second level, which
// gives a latency of ceil(log2(LANES) / 2) clocks.
module tdr_cpe_prefix #(
    parameter int LANES = 8,
    parameter int WIDTH = 16
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic signed [LANES-1:0][WIDTH-1:0] data_i,
    output logic signed [LANES-1:0][WIDTH-1:0] sum_o
);

  `include "tdr_assert.svh"

  localparam int LEVELS = $clog2(LANES);
  localparam int STAGES = (LEVELS + 1) / 2;

  // Even levels above zero start from the register of the previous stage
  logic signed [LEVELS:0][LANES-1:0][WIDTH-1:0] level;
  logic signed [STAGES:1][LANES-1:0][WIDTH-1:0] stage_q;

  assign level[0] = data_i;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int SPAN = 1 << l;
    logic signed [LANES-1:0][WIDTH-1:0] source;

    if (l % 2 == 0 && l > 0) begin : g_from_register
      assign source = stage_q[l/2];
    end else begin : g_from_level
      assign source = level[l];
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (lane >= SPAN) begin : g_add
        assign level[l+1][lane] = source[lane] + source[lane-SPAN];
      end else begin : g_pass
        assign level[l+1][lane] = source[lane];
      end
    end
  end

  // Data pipeline, no reset: the caller qualifies the result
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    always_ff @(posedge clk_i) begin
      stage_q[s] <= level[(2*s>LEVELS)?LEVELS : 2*s];
    end
  end

  assign sum_o = stage_q[STAGES];

  // The top lane holds the sum of the beat
  if (LANES > 1) begin : g_check
    logic signed [WIDTH-1:0] total;
    always_comb begin
      total = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        total += data_i[lane];
      end
    end
    logic signed [WIDTH-1:0] total_q[STAGES];
    always_ff @(posedge clk_i) begin
      total_q[0] <= total;
      for (int s = 1; s < STAGES; s++) begin
        total_q[s] <= total_q[s-1];
      end
    end
    `TDR_ASSERT(a_total, $isunknown(total_q[STAGES-1]) || sum_o[LANES-1] == total_q[STAGES-1],
                clk_i, rst_ni)
  end

endmodule
