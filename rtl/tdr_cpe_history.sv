// Beat history with two neighbouring beats readable at a programmable delay
//
// Two ping-pong pairs of one-port RAMs hold the same beats. Beat c goes into
// the first pair in clock c and into the second one clock later, so in every
// clock one RAM of each parity is free and any two neighbouring beats can be
// read together. Beats written before the last reset or clear read as zero.
// Every border is register to register: the inputs are registered, the RAMs
// are written and addressed from registers, the read data is registered
// before the pair and parity selects, and the outputs leave from registers.
// A read issued with the delay given two clocks earlier leaves three clocks
// after it is issued.
module tdr_cpe_history #(
    parameter int WIDTH = 64,
    parameter int MAX_DELAY = 16,
    // Copies of the select registers, one per equal slice of the data
    parameter int GROUPS = 1
) (
    input  logic                           clk_i,
    // Assertions sample the reset in their disable condition, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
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
  localparam int DELAY_W = $clog2(MAX_DELAY + 1);
  localparam int SLICE_W = WIDTH / GROUPS;

  if (SLICE_W * GROUPS != WIDTH) begin : g_bad_groups
    $error("tdr_cpe_history needs WIDTH to be a multiple of GROUPS");
  end

  function automatic logic [INDEX_W-1:0] back(logic [INDEX_W-1:0] index,
                                              logic [INDEX_W:0] distance);
    logic signed [INDEX_W:0] value;
    value = $signed({1'b0, index}) - $signed(distance);
    if (value < 0) begin
      value += (INDEX_W + 1)'(SPAN);
    end
    return value[INDEX_W-1:0];
  endfunction

  // Input registers
  logic [WIDTH-1:0] data_q;
  logic [WIDTH-1:0] later_q;
  logic [DELAY_W-1:0] delay_q;
  logic clear_q;

  always_ff @(posedge clk_i) begin
    data_q  <= data_i;
    later_q <= data_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= DELAY_W'(2);
      clear_q <= 1'b0;
    end else begin
      delay_q <= delay_i;
      clear_q <= clear_i;
    end
  end

  // Beat index modulo SPAN, so the parity of a beat is bit 0. index_q is the
  // slot that pair 0 writes in this clock, and the RAM controls for the next
  // clock are formed from its next value.
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] index_d;
  logic [ FILL_W-1:0] fill_q;
  logic [DELAY_W-1:0] read_delay_q;
  logic [INDEX_W-1:0] newer_next;
  logic [INDEX_W-1:0] older_next;

  assign index_d = clear_q ? '0 : (index_q == INDEX_W'(SPAN - 1)) ? '0 : index_q + 1'b1;
  assign newer_next = back(index_d, (INDEX_W + 1)'(delay_q) - 1'b1);
  assign older_next = back(index_d, (INDEX_W + 1)'(delay_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      fill_q <= '0;
      read_delay_q <= DELAY_W'(2);
    end else begin
      index_q <= index_d;
      if (clear_q) begin
        fill_q <= '0;
      end else if (fill_q != FILL_W'(FILL_MAX)) begin
        fill_q <= fill_q + 1'b1;
      end
      read_delay_q <= delay_q;
    end
  end

  // Pair 0 takes beat c now and pair 1 takes it in the next clock. For the
  // read, the beat of parity c+1 comes from pair 0 and the other from pair 1.
  logic [1:0][1:0][WIDTH-1:0] rdata;
  logic [1:0][1:0][WIDTH-1:0] rdata_q;
  logic [1:0] read_parity_q;
  logic [1:0] read_parity_late_q;

  for (genvar pair = 0; pair < 2; pair++) begin : g_pair
    logic [INDEX_W-1:0] write_next;
    logic [INDEX_W-1:0] read_next;
    logic [  WIDTH-1:0] write_data;

    assign write_next = (pair == 0) ? index_d : back(index_d, (INDEX_W + 1)'(1));
    assign read_next  = (newer_next[0] != write_next[0]) ? newer_next : older_next;
    assign write_data = (pair == 0) ? data_q : later_q;

    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      logic write_q;
      logic [ADDR_W-1:0] addr_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          write_q <= 1'b0;
          addr_q  <= '0;
        end else begin
          write_q <= write_next[0] == 1'(parity);
          addr_q  <= ADDR_W'((write_next[0] == 1'(parity) ? write_next : read_next) >> 1);
        end
      end

      tdr_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk_i  (clk_i),
          .ce_i   (1'b1),
          .we_i   (write_q),
          .addr_i (addr_q),
          .wdata_i(write_data),
          .rdata_o(rdata[pair][parity])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_parity_q[pair] <= 1'b0;
        read_parity_late_q[pair] <= 1'b0;
      end else begin
        read_parity_q[pair] <= read_next[0];
        read_parity_late_q[pair] <= read_parity_q[pair];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rdata_q <= rdata;
  end

  // Which pair holds the newer beat, and whether either beat was written
  // since the last clear, for the read of this clock. They meet the read data
  // two clocks later, copied once per slice.
  logic newer_valid_q;
  logic older_valid_q;
  logic newer_first_q;
  logic [GROUPS-1:0] newer_valid_late_q;
  logic [GROUPS-1:0] older_valid_late_q;
  logic [GROUPS-1:0] newer_first_late_q;
  logic [GROUPS-1:0][1:0] parity_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newer_valid_q <= 1'b0;
      older_valid_q <= 1'b0;
      newer_first_q <= 1'b0;
      newer_valid_late_q <= '0;
      older_valid_late_q <= '0;
      newer_first_late_q <= '0;
      parity_late_q <= '0;
    end else begin
      newer_valid_q <= 32'(fill_q) >= 32'(read_delay_q);
      older_valid_q <= 32'(fill_q) >= 32'(read_delay_q) + 1;
      newer_first_q <= !read_delay_q[0];
      newer_valid_late_q <= {GROUPS{newer_valid_q}};
      older_valid_late_q <= {GROUPS{older_valid_q}};
      newer_first_late_q <= {GROUPS{newer_first_q}};
      parity_late_q <= {GROUPS{read_parity_late_q}};
    end
  end

  // An even delay puts the newer beat on the parity that pair 0 has free
  logic [WIDTH-1:0] newer_q;
  logic [WIDTH-1:0] older_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_select
    localparam int LOW = group * SLICE_W;
    logic [SLICE_W-1:0] first;
    logic [SLICE_W-1:0] second;

    assign first  = rdata_q[0][parity_late_q[group][0]][LOW+:SLICE_W];
    assign second = rdata_q[1][parity_late_q[group][1]][LOW+:SLICE_W];

    always_ff @(posedge clk_i) begin
      newer_q[LOW+:SLICE_W] <= !newer_valid_late_q[group] ? '0 :
          newer_first_late_q[group] ? first : second;
      older_q[LOW+:SLICE_W] <= !older_valid_late_q[group] ? '0 :
          newer_first_late_q[group] ? second : first;
    end
  end

  assign newer_o = newer_q;
  assign older_o = older_q;

  `TDR_ASSERT(a_delay_low, delay_q >= 2, clk_i, rst_ni)
  if ((1 << DELAY_W) - 1 > MAX_DELAY) begin : g_check_high
    `TDR_ASSERT(a_delay_high, 32'(delay_q) <= MAX_DELAY, clk_i, rst_ni)
  end
  `TDR_ASSERT(a_pairs_disjoint, g_pair[0].read_next[0] != g_pair[1].read_next[0], clk_i, rst_ni)

endmodule
