// Beat history with two neighbouring beats readable at a programmable delay
//
// Two ping-pong pairs of one-port RAMs hold the same beats. Beat c goes into
// the first pair in clock c and into the second one clock later, so in every
// clock one RAM of each parity is free and any two neighbouring beats can be
// read together. Beats written before the last reset or clear read as zero.
// The beat is registered on the way in, so that the RAMs of both pairs are
// written from registers. The beat in that register at a reset or clear is
// stale and reads as zero as well.
module tdr_cpe_history #(
    parameter int WIDTH = 64,
    parameter int MAX_DELAY = 16
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic [              WIDTH-1:0] data_i,
    input  logic [$clog2(MAX_DELAY+1)-1:0] delay_i,
    output logic [              WIDTH-1:0] newer_o,
    output logic [              WIDTH-1:0] older_o
);

  `include "tdr_assert.svh"

  localparam int DEPTH = (MAX_DELAY + 2) / 2;
  localparam int SPAN = 2 * DEPTH;
  localparam int INDEX_W = $clog2(SPAN) + 1;
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int FILL_MAX = MAX_DELAY + 2;
  localparam int FILL_W = $clog2(FILL_MAX + 1);

  // Beat index modulo SPAN, so the parity of a beat is bit 0
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] previous_index;
  logic [INDEX_W-1:0] newer_index;
  logic [INDEX_W-1:0] older_index;
  logic [WIDTH-1:0] data_q;
  logic [WIDTH-1:0] later_q;
  logic [FILL_W-1:0] fill_q;
  logic newer_valid_q;
  logic older_valid_q;
  logic newer_first_q;

  function automatic logic [INDEX_W-1:0] back(logic [INDEX_W-1:0] index,
                                              logic [INDEX_W:0] distance);
    logic signed [INDEX_W:0] value;
    value = $signed({1'b0, index}) - $signed(distance);
    if (value < 0) begin
      value += (INDEX_W + 1)'(SPAN);
    end
    return value[INDEX_W-1:0];
  endfunction

  assign previous_index = back(index_q, (INDEX_W + 1)'(1));
  assign newer_index = back(index_q, (INDEX_W + 1)'(delay_i) - 1'b1);
  assign older_index = back(index_q, (INDEX_W + 1)'(delay_i));

  // Index, fill count and the delayed copy for the second pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      fill_q <= '0;
      newer_valid_q <= 1'b0;
      older_valid_q <= 1'b0;
      newer_first_q <= 1'b0;
    end else if (clear_i) begin
      index_q <= '0;
      fill_q <= '0;
      newer_valid_q <= 1'b0;
      older_valid_q <= 1'b0;
      newer_first_q <= 1'b0;
    end else begin
      index_q <= (index_q == INDEX_W'(SPAN - 1)) ? '0 : index_q + 1'b1;
      if (fill_q != FILL_W'(FILL_MAX)) begin
        fill_q <= fill_q + 1'b1;
      end
      newer_valid_q <= 32'(fill_q) >= 32'(delay_i);
      older_valid_q <= 32'(fill_q) >= 32'(delay_i) + 1;
      newer_first_q <= !delay_i[0];
    end
  end

  always_ff @(posedge clk_i) begin
    data_q  <= data_i;
    later_q <= data_q;
  end

  // Pair 0 takes beat c now and pair 1 takes it in the next clock. For the
  // read, the beat of parity c+1 comes from pair 0 and the other from pair 1.
  logic [1:0][1:0][WIDTH-1:0] rdata;
  logic [1:0][WIDTH-1:0] read_data;
  logic [1:0] read_parity_q;

  for (genvar pair = 0; pair < 2; pair++) begin : g_pair
    logic [INDEX_W-1:0] write_index;
    logic [INDEX_W-1:0] read_index;
    logic [  WIDTH-1:0] write_data;

    assign write_index = (pair == 0) ? index_q : previous_index;
    assign write_data  = (pair == 0) ? data_q : later_q;
    assign read_index  = (newer_index[0] != write_index[0]) ? newer_index : older_index;

    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      logic write;
      logic [ADDR_W-1:0] addr;

      assign write = write_index[0] == 1'(parity);
      assign addr  = write ? ADDR_W'(write_index >> 1) : ADDR_W'(read_index >> 1);

      tdr_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk_i  (clk_i),
          .ce_i   (1'b1),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(write_data),
          .rdata_o(rdata[pair][parity])
      );
    end

    always_ff @(posedge clk_i) begin
      read_parity_q[pair] <= read_index[0];
    end

    assign read_data[pair] = rdata[pair][read_parity_q[pair]];
  end

  // An even delay puts the newer beat on the parity that pair 0 has free
  assign newer_o = !newer_valid_q ? '0 : newer_first_q ? read_data[0] : read_data[1];
  assign older_o = !older_valid_q ? '0 : newer_first_q ? read_data[1] : read_data[0];

  `TDR_ASSERT(a_delay_low, delay_i >= 2, clk_i, rst_ni)
  if ((1 << $bits(delay_i)) - 1 > MAX_DELAY) begin : g_check_high
    `TDR_ASSERT(a_delay_high, 32'(delay_i) <= MAX_DELAY, clk_i, rst_ni)
  end
  `TDR_ASSERT(a_pairs_disjoint, g_pair[0].read_index[0] != g_pair[1].read_index[0], clk_i, rst_ni)

endmodule
