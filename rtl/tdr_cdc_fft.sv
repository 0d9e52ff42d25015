// Radix-2 squared FFT of 2^POINTS_LOG2 points, decimation in frequency
//
// Each pair of butterfly stages is followed by a layer of constant twiddles
// that halves the values, except the last pair of an even-sized transform.
// An odd size ends on a single radix-2 stage. The output is in bit-reversed
// order, and the inverse transform is the same module between two re/im
// swaps. Every stage is registered, but the first stage's register stands at
// the input, and the last stage is registered by the reader, so that both
// borders end on a register.
module tdr_cdc_fft
  import tdr_cdc_pkg::*;
#(
    parameter  int POINTS_LOG2 = 5,
    localparam int POINTS      = 1 << POINTS_LOG2,
    localparam int OUT_W       = cdc_transform_w(POINTS_LOG2)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [POINTS-1:0][2*CDC_DATA_W-1:0] data_i,
    output logic [POINTS-1:0][     2*OUT_W-1:0] data_o,
    output logic                                saturated_o
);

  `include "tdr_assert.svh"

  localparam int W = CDC_DATA_W;
  localparam int LAYERS = (POINTS_LOG2 - 1) / 2;
  localparam int PAIR_STAGES = 4;
  localparam int STAGES = (POINTS_LOG2 % 2 == 0) ? 2 * POINTS_LOG2 - 2 : 2 * POINTS_LOG2 - 1;

  // Values after each twiddle layer, link[0] being the input
  logic [LAYERS:0][POINTS-1:0][2*W-1:0] link;
  logic [LAYERS-1:0] saturated;

  // Input register. The first stage's adds run in the clock of the second,
  // so the input border reaches a register and not the adders, whose pairs
  // lie half a transform apart.
  logic [POINTS-1:0][2*W-1:0] data_q;

  always_ff @(posedge clk_i) begin
    data_q <= data_i;
  end

  assign link[0] = data_q;

  // Pairs with a twiddle layer
  for (genvar pair = 0; pair < LAYERS; pair++) begin : g_pair
    logic [POINTS-1:0][2*(W+1)-1:0] first;
    logic [POINTS-1:0][2*(W+2)-1:0] second;
    logic layer_saturated;

    tdr_cdc_butterfly #(
        .POINTS_LOG2(POINTS_LOG2),
        .STAGE      (2 * pair + 1),
        .IN_W       (W),
        .REGISTERED (pair > 0)
    ) u_first (
        .clk_i (clk_i),
        .data_i(link[pair]),
        .data_o(first)
    );

    tdr_cdc_butterfly #(
        .POINTS_LOG2(POINTS_LOG2),
        .STAGE      (2 * pair + 2),
        .IN_W       (W + 1)
    ) u_second (
        .clk_i (clk_i),
        .data_i(first),
        .data_o(second)
    );

    tdr_cdc_twiddle #(
        .POINTS_LOG2(POINTS_LOG2),
        .STAGE      (2 * pair + 2),
        .IN_W       (W + 2)
    ) u_twiddle (
        .clk_i      (clk_i),
        .data_i     (second),
        .data_o     (link[pair+1]),
        .saturated_o(layer_saturated)
    );

    // Saturation flag of the layer, one clock short of the register that
    // holds the last stage, because the OR of the layers is registered below
    localparam int SATURATED_DEPTH = STAGES - PAIR_STAGES * (pair + 1) - 1;

    if (SATURATED_DEPTH > 0) begin : g_saturated_delay
      tdr_delay #(
          .WIDTH(1),
          .DEPTH(SATURATED_DEPTH),
          .RESET(1'b0)
      ) u_saturated_delay (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .data_i(layer_saturated),
          .data_o(saturated[pair])
      );
    end else begin : g_saturated_wire
      assign saturated[pair] = layer_saturated;
    end
  end

  // Last pair, or the single last stage. The last stage is left to the
  // reader's register, so the output wire ends on a register there and the
  // saturation flag below is aligned with that register.
  if (POINTS_LOG2 % 2 == 0) begin : g_last_pair
    logic [POINTS-1:0][2*(W+1)-1:0] first;

    tdr_cdc_butterfly #(
        .POINTS_LOG2(POINTS_LOG2),
        .STAGE      (POINTS_LOG2 - 1),
        .IN_W       (W)
    ) u_first (
        .clk_i (clk_i),
        .data_i(link[LAYERS]),
        .data_o(first)
    );

    tdr_cdc_butterfly #(
        .POINTS_LOG2(POINTS_LOG2),
        .STAGE      (POINTS_LOG2),
        .IN_W       (W + 1),
        .REGISTERED (1'b0)
    ) u_second (
        .clk_i (clk_i),
        .data_i(first),
        .data_o(data_o)
    );
  end else begin : g_last_stage
    tdr_cdc_butterfly #(
        .POINTS_LOG2(POINTS_LOG2),
        .STAGE      (POINTS_LOG2),
        .IN_W       (W),
        .REGISTERED (1'b0)
    ) u_last (
        .clk_i (clk_i),
        .data_i(link[LAYERS]),
        .data_o(data_o)
    );
  end

  // Saturation flag register
  logic saturated_q;

  always_ff @(posedge clk_i) begin
    saturated_q <= |saturated;
  end

  assign saturated_o = saturated_q;

  // Assertions
`ifndef SYNTHESIS
  // A block within 2048 per component, as every block of the forward
  // transform is, can never saturate a twiddle layer. The marks are reset,
  // so that blocks taken before reset or from unknown data are not checked.
  localparam logic signed [W-1:0] IN_LIMIT = W'(2048);

  function automatic logic in_limit(logic [POINTS-1:0][2*W-1:0] data);
    for (int p = 0; p < POINTS; p++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [W-1:0] value;
        value = data[p][part*W+:W];
        if ($isunknown(value) || value > IN_LIMIT || value < -IN_LIMIT) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic [STAGES-1:0] in_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_limit_q <= '0;
    end else begin
      in_limit_q <= {in_limit_q[STAGES-2:0], in_limit(data_i)};
    end
  end

  `TDR_ASSERT(a_limit_unsaturated, in_limit_q[STAGES-1] |-> !saturated_o, clk_i, rst_ni)
`endif

endmodule
