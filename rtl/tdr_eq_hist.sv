// Update-lane history: a fixed delay of DELAY rows in two one-port RAM banks
//
// Even cycles write bank 0 and odd cycles bank 1, and every cycle reads the
// other bank one row ahead of its next write. With an even DELAY the row read
// in cycle t is the one written in cycle t + 1 - DELAY, so it appears on row_o
// exactly DELAY clocks after it was written.
module tdr_eq_hist #(
    parameter int WIDTH = 32,
    parameter int DELAY = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic [WIDTH-1:0] row_i,
    output logic [WIDTH-1:0] row_o
);

  `include "tdr_assert.svh"

  localparam int BANKS = 2;
  localparam int SLOTS = DELAY / BANKS;
  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);

  logic bank_q;
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] slot_d;
  logic [BANKS-1:0][SLOT_W-1:0] addr_q;
  logic [BANKS-1:0] write;
  logic [BANKS-1:0][WIDTH-1:0] rdata;

  function automatic logic [SLOT_W-1:0] advance(logic [SLOT_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // The slot moves on after every odd cycle
  assign slot_d = bank_q ? advance(slot_q) : slot_q;

  // Pointers. The addresses are registered one cycle ahead, because each
  // drives every macro of its bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
      slot_q <= '0;
      addr_q <= '0;
    end else if (clear_i) begin
      bank_q <= 1'b0;
      slot_q <= '0;
      addr_q <= '0;
    end else begin
      bank_q <= !bank_q;
      slot_q <= slot_d;
      addr_q[0] <= bank_q ? slot_d : advance(slot_d);
      addr_q[1] <= slot_d;
    end
  end

  // Bank 0 reads one slot ahead, because bank 1 is written later in the pair
  assign write[0] = !bank_q;
  assign write[1] = bank_q;

  // The banks idle in reset, so no access is made before the pointers have
  // taken their reset value.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    tdr_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(SLOTS)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (rst_ni),
        .we_i   (write[bank]),
        .addr_i (addr_q[bank]),
        .wdata_i(row_i),
        .rdata_o(rdata[bank])
    );
  end

  // The bank read in the last cycle is the one being written now
  assign row_o = rdata[bank_q];

  if (DELAY % 2 != 0 || DELAY < 4) begin : g_bad_delay
    $error("tdr_eq_hist needs an even DELAY of at least 4");
  end

  `TDR_ASSERT(OneWriter_A, write[0] != write[1], clk_i, rst_ni)
  `TDR_ASSERT(WriteAddress_A, addr_q[bank_q] == slot_q, clk_i, rst_ni)
  `TDR_ASSERT(ReadAddress_A, addr_q[!bank_q] == (bank_q ? advance(slot_q) : slot_q), clk_i, rst_ni)
  `TDR_ASSERT(BankToggle_A, !$past(rst_ni) || $past(clear_i) || bank_q != $past(bank_q), clk_i,
              rst_ni)

endmodule
