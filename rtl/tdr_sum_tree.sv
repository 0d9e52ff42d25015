// Pipelined adder tree, five clocks from the input register to the sum
//
// The inputs are registered here rather than in the caller, so a path into
// the tree starts at this register instead of ending at the port. Four
// register stages follow it, with two adder levels between them, and the
// first stage holds FIRST_LEVELS adder levels (one or two). One level there
// leaves most of the clock to the logic that feeds the tree, and 256 inputs
// always take two. Each adder is only as wide as its level needs. The clear
// may come in CLEARS equal copies, one per group of COUNT / CLEARS inputs,
// and every register takes the copy of the first input it sums.
module tdr_sum_tree #(
    parameter int COUNT = 16,
    parameter int IN_W = 8,
    parameter int SUM_W = IN_W + $clog2(COUNT),
    parameter int FIRST_LEVELS = 2,
    parameter int CLEARS = 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [CLEARS-1:0]           clear_i,
    input  logic [ COUNT-1:0][IN_W-1:0] data_i,
    output logic [ SUM_W-1:0]           sum_o
);

  `include "tdr_assert.svh"

  localparam int STAGES = 4;
  localparam int LEVELS = $clog2(COUNT);
  localparam int LEAST_FIRST = LEVELS - 2 * (STAGES - 1);
  localparam int FIRST = (FIRST_LEVELS > LEAST_FIRST) ? FIRST_LEVELS : LEAST_FIRST;
  localparam int LAST = FIRST + 2 * (STAGES - 1);
  localparam int SPAN = COUNT / CLEARS;

  // Level l holds COUNT >> l values of IN_W + l bits. A register follows
  // level FIRST and every second level after it.
  for (genvar l = 0; l <= LAST; l++) begin : g_level
    localparam int NODES = (l >= LEVELS) ? 1 : (COUNT >> l);
    localparam int WIDTH = IN_W + ((l >= LEVELS) ? LEVELS : l);

    logic signed [NODES-1:0][WIDTH-1:0] node;

    if (l == 0) begin : g_input
      logic signed [NODES-1:0][WIDTH-1:0] data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          data_q <= '0;
        end else begin
          for (int i = 0; i < NODES; i++) begin
            data_q[i] <= clear_i[i/SPAN] ? '0 : data_i[i];
          end
        end
      end

      assign node = data_q;
    end else begin : g_add
      localparam int BELOW = (l - 1 >= LEVELS) ? 1 : (COUNT >> (l - 1));
      localparam int BELOW_W = IN_W + ((l - 1 >= LEVELS) ? LEVELS : l - 1);

      logic signed [BELOW-1:0][BELOW_W-1:0] below;

      if (l - 1 >= FIRST && (l - 1 - FIRST) % 2 == 0) begin : g_from_register
        assign below = g_level[l-1].g_register.node_q;
      end else begin : g_from_adder
        assign below = g_level[l-1].node;
      end

      if (BELOW > 1) begin : g_pairs
        for (genvar i = 0; i < NODES; i++) begin : g_node
          assign node[i] = WIDTH'($signed(below[2*i])) + WIDTH'($signed(below[2*i+1]));
        end
      end else begin : g_pass
        assign node[0] = WIDTH'($signed(below[0]));
      end
    end

    if (l >= FIRST && (l - FIRST) % 2 == 0) begin : g_register
      logic signed [NODES-1:0][WIDTH-1:0] node_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          node_q <= '0;
        end else begin
          for (int i = 0; i < NODES; i++) begin
            node_q[i] <= clear_i[(i*(COUNT/NODES))/SPAN] ? '0 : node[i];
          end
        end
      end
    end
  end

  assign sum_o = SUM_W'($signed(g_level[LAST].g_register.node_q[0]));

  if (COUNT > 256 || COUNT != (1 << LEVELS)) begin : g_bad_count
    $error("tdr_sum_tree: COUNT must be a power of two up to 256");
  end

  if (FIRST_LEVELS < 1 || FIRST_LEVELS > 2) begin : g_bad_first
    $error("tdr_sum_tree: FIRST_LEVELS must be 1 or 2");
  end

  if (CLEARS < 1 || CLEARS > COUNT || COUNT % CLEARS != 0) begin : g_bad_clears
    $error("tdr_sum_tree: CLEARS must divide COUNT");
  end

  `TDR_ASSERT_KNOWN(sum_known, sum_o, clk_i, rst_ni)

endmodule
