// Register side of the dispersion equalizer's coefficient tables
//
// csr decodes the transfer and this block holds INDEX, STANDBY, the swap
// status and the swap count, and drives cdc's table port. A CDC_COEF access
// reads its entry in the first access clock, so the read word is cdc's
// registered output in the second clock. A write stores the entry, merged
// with the strobed bytes, at the end of the second clock, and every access
// advances INDEX at that edge.
module tdr_csr_cdc
  import tdr_pkg::*;
(
    input  logic                         clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         access_i,
    input  logic                         write_i,
    input  logic      [  APB_DATA_W-1:0] wdata_i,
    input  logic      [APB_DATA_W/8-1:0] strobe_i,
    input  logic                         index_write_i,
    input  logic      [ CDC_INDEX_W-1:0] index_i,
    input  logic                         standby_i,
    input  logic                         swap_i,
    input  logic                         write_ahead_i,
    input  logic                         done_clear_i,
    output logic      [ CDC_INDEX_W-1:0] index_o,
    output logic                         standby_o,
    output logic                         swap_done_o,
    output logic      [  APB_DATA_W-1:0] swap_count_o,
    output logic                         coef_read_o,
    output logic      [  APB_DATA_W-1:0] coef_word_o,
    output cdc_req_t                     req_o,
    input  cdc_coef_t                    coef_i,
    input  cdc_stat_t                    stat_i
);

  `include "tdr_assert.svh"

  localparam int DATA_W = APB_DATA_W;
  localparam int STRB_W = APB_DATA_W / 8;
  localparam int WORD_W = 2 * CDC_COEF_W;

  logic [CDC_INDEX_W-1:0] index_q;
  logic standby_q;
  logic swap_done_q;
  logic [DATA_W-1:0] swap_count_q;
  logic read_q;
  logic write_q;
  logic [DATA_W-1:0] wdata_q;
  logic [STRB_W-1:0] strobe_q;

  // Entry from cdc and the strobed merge
  logic [WORD_W-1:0] entry;
  logic [WORD_W-1:0] merged;

  assign entry = {coef_i.im, coef_i.re};

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      merged[8*b+:8] = strobe_q[b] ? wdata_q[8*b+:8] : entry[8*b+:8];
    end
  end

  // Table port. A write reads the standby entry whatever STANDBY says, and
  // the swap goes out in the first access clock, so that SWAP_DONE is set
  // before the next transfer can read it. Both come from csr's decode of the
  // clock before, which keeps the bus off cdc's port.
  always_comb begin
    req_o = '0;
    req_o.index = index_q;
    req_o.read_standby = standby_q || write_ahead_i;
    req_o.swap = swap_i;
    if (write_q) begin
      req_o.write = 1'b1;
      req_o.data  = '{re: merged[CDC_COEF_W-1:0], im: merged[WORD_W-1:CDC_COEF_W]};
    end
  end

  // Index, status and the second access clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      standby_q <= 1'b0;
      swap_done_q <= 1'b0;
      swap_count_q <= '0;
      read_q <= 1'b0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strobe_q <= '0;
    end else begin
      if (index_write_i) begin
        index_q   <= index_i;
        standby_q <= standby_i;
      end else if (read_q || write_q) begin
        index_q <= index_q + CDC_INDEX_W'(1);
      end

      // A swap reported in the clock of a W1C keeps SWAP_DONE set
      if (stat_i.swap_done) begin
        swap_done_q  <= 1'b1;
        swap_count_q <= swap_count_q + DATA_W'(1);
      end else if (done_clear_i) begin
        swap_done_q <= 1'b0;
      end

      read_q  <= access_i && !write_i;
      write_q <= access_i && write_i;
      if (access_i && write_i) begin
        wdata_q  <= wdata_i;
        strobe_q <= strobe_i;
      end
    end
  end

  assign index_o = index_q;
  assign standby_o = standby_q;
  assign swap_done_o = swap_done_q;
  assign swap_count_o = swap_count_q;
  assign coef_read_o = read_q;
  assign coef_word_o = DATA_W'(entry);

  // mon counts the saturation pulses
  logic unused_stat;
  assign unused_stat = stat_i.saturated;

  // Handshakes with cdc and csr
  `TDR_ASSERT(access_one_clock, access_i |=> !access_i, clk_i, rst_ni)
  `TDR_ASSERT(no_index_write_in_access, (read_q || write_q) |-> !index_write_i, clk_i, rst_ni)
  `TDR_ASSERT(swap_one_clock, swap_i |=> !swap_i, clk_i, rst_ni)
  `TDR_ASSERT(swap_reported, swap_i |=> (stat_i.swap_pending ##1 stat_i.swap_done), clk_i, rst_ni)
  `TDR_ASSERT(done_after_pending, stat_i.swap_done |-> $past(stat_i.swap_pending), clk_i, rst_ni)
  `TDR_ASSERT(write_reads_standby, (access_i && write_i) |-> req_o.read_standby, clk_i, rst_ni)
  `TDR_ASSERT(write_ahead_right, write_ahead_i == (access_i && write_i), clk_i, rst_ni)
  `TDR_ASSERT(write_after_access, write_q |-> $past(access_i && write_i), clk_i, rst_ni)
  `TDR_ASSERT(index_advances,
              (read_q || write_q) |=> (index_q == $past(index_q) + CDC_INDEX_W'(1)), clk_i, rst_ni)
  `TDR_ASSERT(swap_counted, stat_i.swap_done |=> (swap_done_q && (swap_count_q == $past
                            (swap_count_q) + DATA_W'(1))), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(req_known, req_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(read_known, coef_read_o, clk_i, rst_ni)

endmodule
