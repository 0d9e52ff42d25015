// Active and standby coefficient tables with the swap control
//
// Writes go to the standby table, and a swap exchanges the two tables at one
// clock edge, so every block reads one whole table. The tables are flop
// arrays, not RAMs, because the table product reads every active entry in
// every clock. Reset loads the zero-dispersion table into both.
module tdr_cdc_table
  import tdr_pkg::*;
  import tdr_cdc_pkg::*;
#(
    parameter int POINTS = 32
) (
    input  logic                   clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cdc_req_t               req_i,
    output cdc_coef_t [POINTS-1:0] active_o,
    output cdc_coef_t [POINTS-1:0] active_next_o,
    output cdc_coef_t              coef_o,
    output logic                   swap_pending_o,
    output logic                   swap_done_o
);

  `include "tdr_assert.svh"

  localparam int INDEX_W = $clog2(POINTS);

  typedef cdc_coef_t [POINTS-1:0] table_t;

  function automatic table_t zero_dispersion();
    table_t value;
    for (int k = 0; k < POINTS; k++) begin
      value[k] = cdc_zero_dispersion(k);
    end
    return value;
  endfunction

  localparam table_t ZERO_DISPERSION = zero_dispersion();

  logic in_range;
  logic [INDEX_W-1:0] index;

  if (POINTS < (1 << CDC_INDEX_W)) begin : g_range
    assign in_range = req_i.index < CDC_INDEX_W'(POINTS);
  end else begin : g_full
    assign in_range = 1'b1;
  end

  assign index = req_i.index[INDEX_W-1:0];

  // Swap control. The command is registered before it reaches the tables,
  // because it loads every table flop. The status port has a copy of its own
  // that stays off that load, which an attribute keeps apart from the equal
  // one.
  logic pending_q;
  (* keep *)logic pending_status_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_status_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      pending_q <= req_i.swap && !pending_q;
      pending_status_q <= req_i.swap && !pending_q;
      done_q <= pending_q;
    end
  end

  // Tables. A write in the exchange clock lands in the new standby table.
  // Each table product keeps a copy of the active table written from
  // active_d, so that the product's border ends on a register and not on its
  // multipliers.
  table_t active_d;
  table_t active_q;
  table_t standby_d;
  table_t standby_q;

  assign active_d = pending_q ? standby_q : active_q;

  always_comb begin
    standby_d = pending_q ? active_q : standby_q;
    if (req_i.write && in_range) begin
      standby_d[index] = req_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= ZERO_DISPERSION;
      standby_q <= ZERO_DISPERSION;
    end else begin
      active_q  <= active_d;
      standby_q <= standby_d;
    end
  end

  // Read port
  cdc_coef_t coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (!in_range) begin
      coef_q <= '0;
    end else if (req_i.read_standby) begin
      coef_q <= standby_q[index];
    end else begin
      coef_q <= active_q[index];
    end
  end

  assign active_o = active_q;
  assign active_next_o = active_d;
  assign coef_o = coef_q;
  assign swap_pending_o = pending_status_q;
  assign swap_done_o = done_q;

  // Assertions
  `TDR_ASSERT_KNOWN(a_pending_known, pending_q, clk_i, rst_ni)
  `TDR_ASSERT(a_pending_status, pending_status_q == pending_q, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(a_coef_known, coef_o, clk_i, rst_ni)
  `TDR_ASSERT(a_pending_one_clock, pending_q |=> !pending_q, clk_i, rst_ni)
  `TDR_ASSERT(a_swap_accepted, (req_i.swap && !pending_q) |=> pending_q, clk_i, rst_ni)
  `TDR_ASSERT(a_exchange, pending_q |=> (active_q == $past(standby_q)), clk_i, rst_ni)
  `TDR_ASSERT(a_active_held, !pending_q |=> (active_q == $past(active_q)), clk_i, rst_ni)
  `TDR_ASSERT(a_done_after_exchange, pending_q |=> done_q, clk_i, rst_ni)
  `TDR_ASSERT(a_done_one_clock, done_q |=> !done_q, clk_i, rst_ni)

endmodule
