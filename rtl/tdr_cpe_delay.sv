// Fixed delay of whole beats through a ping-pong pair of one-port RAMs
//
// Beats are registered on the way in, so that the RAMs are written from a
// flop of this module, and then alternate between the two RAMs. Each clock
// the RAM that is not written reads the oldest beat it holds. Write enables
// and addresses are formed a clock ahead and registered, and the read data of
// both RAMs is registered before the parity select, so the beat read in
// clock c leaves in clock c + 3. That needs an odd distance between the write
// and the read of a beat, so an even DELAY adds an output register. A delay
// whose RAMs the wrapper would build from flops is a register pipeline.
module tdr_cpe_delay #(
    parameter int WIDTH  = 64,
    parameter int DELAY  = 9,
    // Copies of the parity select, one per equal slice of the data
    parameter int GROUPS = 1
) (
    input  logic             clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  `include "tdr_assert.svh"

  localparam int READ_DELAY = DELAY - 4;
  localparam bit EXTRA_REGISTER = (READ_DELAY % 2) == 0;
  localparam int GAP = EXTRA_REGISTER ? READ_DELAY - 1 : READ_DELAY;
  localparam int DEPTH = (GAP + 1) / 2;
  localparam int SPAN = 2 * DEPTH;
  localparam int INDEX_W = $clog2(SPAN) + 1;
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int SLICE_W = WIDTH / GROUPS;

  // Largest RAM that the wrapper builds from flops
  localparam int FLOP_LIMIT = 4096;
  localparam bit PIPELINE = WIDTH * DEPTH <= FLOP_LIMIT;

  if (GAP < 1) begin : g_too_short
    $error("tdr_cpe_delay needs DELAY of at least 5");
  end
  if (SLICE_W * GROUPS != WIDTH) begin : g_bad_groups
    $error("tdr_cpe_delay needs WIDTH to be a multiple of GROUPS");
  end

  // A store small enough for flops is a plain register pipeline, which takes
  // two rows fewer than the ping-pong pair with its registers and needs no
  // address decode or read select.
  if (PIPELINE) begin : g_pipeline
    tdr_delay #(
        .WIDTH(WIDTH),
        .DEPTH(DELAY),
        .RESET(1'b0)
    ) u_pipeline (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .data_i(data_i),
        .data_o(data_o)
    );
  end else begin : g_rams
    logic [WIDTH-1:0] write_data;

    always_ff @(posedge clk_i) begin
      write_data <= data_i;
    end

    // Slot written in this clock, and the controls of the next clock. With
    // SPAN = GAP + 1 the slot read is the one written next.
    logic [INDEX_W-1:0] index_q;
    logic [INDEX_W-1:0] index_d;
    logic [INDEX_W-1:0] read_d;

    assign index_d = (index_q == INDEX_W'(SPAN - 1)) ? '0 : index_q + 1'b1;
    assign read_d  = (index_d == INDEX_W'(SPAN - 1)) ? '0 : index_d + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q <= '0;
      end else begin
        index_q <= index_d;
      end
    end

    logic [1:0][WIDTH-1:0] rdata;
    logic [1:0][WIDTH-1:0] rdata_q;
    logic [1:0] write_q;

    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      logic [ADDR_W-1:0] addr_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          write_q[parity] <= parity == 0;
          addr_q <= '0;
        end else begin
          write_q[parity] <= index_d[0] == 1'(parity);
          addr_q <= ADDR_W'((index_d[0] == 1'(parity) ? index_d : read_d) >> 1);
        end
      end

      tdr_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk_i  (clk_i),
          .ce_i   (1'b1),
          .we_i   (write_q[parity]),
          .addr_i (addr_q),
          .wdata_i(write_data),
          .rdata_o(rdata[parity])
      );
    end

    always_ff @(posedge clk_i) begin
      rdata_q <= rdata;
    end

    // The read data registered in this clock was read two clocks ago, from the
    // RAM of the parity not written then, which is the parity not written now
    logic [GROUPS-1:0] select_q;
    logic [ WIDTH-1:0] data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        select_q <= '0;
      end else begin
        select_q <= {GROUPS{!index_d[0]}};
      end
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_select
      always_ff @(posedge clk_i) begin
        data_q[group*SLICE_W+:SLICE_W] <= rdata_q[select_q[group]][group*SLICE_W+:SLICE_W];
      end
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

    `TDR_ASSERT(a_one_write, write_q[0] != write_q[1], clk_i, rst_ni)
  end

endmodule
