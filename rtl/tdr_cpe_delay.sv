// Fixed delay of whole beats through a ping-pong pair of one-port RAMs
//
// Beats are registered on the way in, so that the RAMs are written from a
// flop of this module, and then alternate between the two RAMs. Each clock the
// RAM that is not written reads the beat due two clocks later, which is then
// registered. This needs an odd delay inside the pair, so an odd DELAY adds an
// output register. A RAM small enough to be built from flops gets a
// power-of-two depth, so that no address can read past its end.
module tdr_cpe_delay #(
    parameter int WIDTH = 64,
    parameter int DELAY = 9
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  `include "tdr_assert.svh"

  localparam int RAM_DELAY = DELAY - 1;
  localparam bit EXTRA_REGISTER = (RAM_DELAY % 2) == 0;
  localparam int PAIR_DELAY = EXTRA_REGISTER ? RAM_DELAY - 1 : RAM_DELAY;
  localparam int DEPTH = (PAIR_DELAY - 1) / 2;
  localparam int SPAN = 2 * DEPTH;
  localparam int INDEX_W = $clog2(SPAN);
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int FLOP_LIMIT = 4096;
  localparam int RAM_DEPTH = (WIDTH * DEPTH <= FLOP_LIMIT) ? (1 << ADDR_W) : DEPTH;

  if (PAIR_DELAY < 3) begin : g_too_short
    $error("tdr_cpe_delay needs DELAY of at least 4");
  end

  logic [WIDTH-1:0] write_data;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] read_index;
  logic read_parity_q;
  logic [1:0][WIDTH-1:0] rdata;
  logic [WIDTH-1:0] data_q;

  always_ff @(posedge clk_i) begin
    write_data <= data_i;
  end

  // The beat read in clock c leaves in clock c + 2
  always_comb begin
    logic signed [INDEX_W+1:0] value;
    value = $signed({2'b0, index_q}) + (INDEX_W + 2)'(2 - PAIR_DELAY);
    if (value < 0) begin
      value += (INDEX_W + 2)'(SPAN);
    end
    read_index = value[INDEX_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      read_parity_q <= 1'b0;
    end else begin
      index_q <= (index_q == INDEX_W'(SPAN - 1)) ? '0 : index_q + 1'b1;
      read_parity_q <= read_index[0];
    end
  end

  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    logic write;
    logic [ADDR_W-1:0] addr;

    assign write = index_q[0] == 1'(parity);
    assign addr  = write ? ADDR_W'(index_q >> 1) : ADDR_W'(read_index >> 1);

    tdr_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (1'b1),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(write_data),
        .rdata_o(rdata[parity])
    );
  end

  always_ff @(posedge clk_i) begin
    data_q <= rdata[read_parity_q];
  end

  if (EXTRA_REGISTER) begin : g_output_register
    logic [WIDTH-1:0] output_q;
    always_ff @(posedge clk_i) begin
      output_q <= data_q;
    end
    assign data_o = output_q;
  end else begin : g_output_wire
    assign data_o = data_q;
  end

  `TDR_ASSERT(a_read_free, read_index[0] != index_q[0], clk_i, rst_ni)

endmodule
