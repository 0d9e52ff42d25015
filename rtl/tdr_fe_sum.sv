// Pipelined adder tree with a latency of four clocks, or five with the input
// register
//
// The input register serves a caller whose register would otherwise drive this
// port, so the wiring to the lanes is not cut at the border. It is cleared
// with the tree.
module tdr_fe_sum #(
    parameter int COUNT = 16,
    parameter int IN_W = 8,
    parameter int SUM_W = IN_W + $clog2(COUNT),
    parameter bit REGISTER_INPUT = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic [COUNT-1:0][IN_W-1:0] data_i,
    output logic [SUM_W-1:0]           sum_o
);

  `include "tdr_assert.svh"

  // Two adder levels per register stage, so up to 256 inputs
  localparam int STAGES = 4;
  localparam int LEVELS = $clog2(COUNT);

  typedef logic signed [IN_W-1:0] addend_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  addend_t [COUNT-1:0] data;

  if (REGISTER_INPUT) begin : g_input_register
    addend_t [COUNT-1:0] data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_q <= '0;
      end else if (clear_i) begin
        data_q <= '0;
      end else begin
        data_q <= data_i;
      end
    end

    assign data = data_q;
  end else begin : g_input_wire
    assign data = data_i;
  end

  function automatic int nodes(int level);
    return (level >= LEVELS) ? 1 : (COUNT >> level);
  endfunction

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int IN_COUNT = nodes(2 * s);
    localparam int MID_COUNT = nodes(2 * s + 1);
    localparam int OUT_COUNT = nodes(2 * s + 2);

    sum_t [ IN_COUNT-1:0] node;
    sum_t [MID_COUNT-1:0] mid;
    sum_t [OUT_COUNT-1:0] out_d;
    sum_t [OUT_COUNT-1:0] out_q;

    if (s == 0) begin : g_first
      for (genvar i = 0; i < IN_COUNT; i++) begin : g_extend
        assign node[i] = SUM_W'(data[i]);
      end
    end else begin : g_next
      assign node = g_stage[s-1].out_q;
    end

    if (IN_COUNT > 1) begin : g_add_first
      for (genvar i = 0; i < MID_COUNT; i++) begin : g_node
        assign mid[i] = node[2*i] + node[2*i+1];
      end
    end else begin : g_pass_first
      assign mid = node;
    end

    if (MID_COUNT > 1) begin : g_add_second
      for (genvar i = 0; i < OUT_COUNT; i++) begin : g_node
        assign out_d[i] = mid[2*i] + mid[2*i+1];
      end
    end else begin : g_pass_second
      assign out_d = mid;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_q <= '0;
      end else if (clear_i) begin
        out_q <= '0;
      end else begin
        out_q <= out_d;
      end
    end
  end

  assign sum_o = g_stage[STAGES-1].out_q[0];

  if (COUNT > 256 || COUNT != (1 << LEVELS)) begin : g_bad_count
    $error("tdr_fe_sum: COUNT must be a power of two up to 256");
  end

  `TDR_ASSERT_KNOWN(sum_known, sum_o, clk_i, rst_ni)

endmodule
