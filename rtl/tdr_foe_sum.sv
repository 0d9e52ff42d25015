// Sum of all lanes by a balanced adder tree, two levels per clock
//
// The inputs are registered here rather than in the caller, so the wiring
// from the caller's logic to the lanes is not cut at the port. The adder
// registers are counted from the output, so with an odd number of levels the
// first clock after the input register holds a single level.
module tdr_foe_sum #(
    parameter int LANES = 16,
    parameter int WIDTH = 16,
    parameter int SUM_W = WIDTH + $clog2(LANES)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic signed [LANES-1:0][WIDTH-1:0] data_i,
    output logic signed [SUM_W-1:0]            sum_o
);

  `include "tdr_assert.svh"

  localparam int LEVELS = $clog2(LANES);
  localparam int STAGES = (LEVELS + 1) / 2 + 1;

  // Level l holds LANES >> l partial sums and is registered when LEVELS - l
  // is even
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int COUNT = LANES >> l;
    logic signed [COUNT-1:0][SUM_W-1:0] sum;
    logic signed [COUNT-1:0][SUM_W-1:0] held;

    if (l == 0) begin : g_input
      logic signed [LANES-1:0][WIDTH-1:0] data_q;
      always_ff @(posedge clk_i) begin
        data_q <= data_i;
      end
      for (genvar lane = 0; lane < COUNT; lane++) begin : g_lane
        assign sum[lane] = SUM_W'($signed(data_q[lane]));
      end
      assign held = sum;
    end else begin : g_add
      for (genvar lane = 0; lane < COUNT; lane++) begin : g_lane
        assign sum[lane] = g_level[l-1].held[2*lane] + g_level[l-1].held[2*lane+1];
      end

      if ((LEVELS - l) % 2 == 0) begin : g_register
        logic signed [COUNT-1:0][SUM_W-1:0] sum_q;
        always_ff @(posedge clk_i) begin
          sum_q <= sum;
        end
        assign held = sum_q;
      end else begin : g_wire
        assign held = sum;
      end
    end
  end

  assign sum_o = g_level[LEVELS].held[0];

  // Reference sum, delayed to the output
  logic signed [SUM_W-1:0] total;
  logic signed [SUM_W-1:0] total_q[STAGES];

  always_comb begin
    total = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      total += SUM_W'($signed(data_i[lane]));
    end
  end

  always_ff @(posedge clk_i) begin
    total_q[0] <= total;
    for (int s = 1; s < STAGES; s++) begin
      total_q[s] <= total_q[s-1];
    end
  end

  `TDR_ASSERT(a_total, $isunknown(total_q[STAGES-1]) || sum_o == total_q[STAGES-1], clk_i, rst_ni)

endmodule
