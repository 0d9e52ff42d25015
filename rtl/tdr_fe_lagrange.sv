// Lookup of the cubic Lagrange interpolation weights in Q14, registered
// unless the caller registers them beside its multipliers
module tdr_fe_lagrange #(
    parameter int FRAC_BITS = 6,
    parameter int WEIGHT_W = 16,
    parameter int COPIES = 1,
    parameter bit REGISTER_OUTPUT = 1'b1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Unused when the caller holds the register
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                    clear_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [FRAC_BITS-1:0]                    frac_i,
    output logic [   COPIES-1:0][3:0][WEIGHT_W-1:0] weight_o
);

  `include "tdr_assert.svh"

  localparam int TAPS = 4;
  localparam int ENTRIES = 1 << FRAC_BITS;
  localparam int ONE = 16384;

  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef weight_t [TAPS-1:0] weight_set_t;
  typedef weight_set_t [ENTRIES-1:0] weight_table_t;

  // Weights at mu = u / ENTRIES past the second tap, rounded half up
  function automatic weight_table_t build_table();
    weight_table_t table_value;
    longint span;
    longint denominator;
    longint numerator;
    longint quotient;
    longint basis[TAPS];
    longint mu;
    span = longint'(ENTRIES);
    denominator = 6 * span * span * span;
    for (int u = 0; u < ENTRIES; u++) begin
      mu = longint'(u);
      basis[0] = -mu * (mu - span) * (mu - 2 * span);
      basis[1] = 3 * (mu + span) * (mu - span) * (mu - 2 * span);
      basis[2] = -3 * (mu + span) * mu * (mu - 2 * span);
      basis[3] = (mu + span) * mu * (mu - span);
      for (int tap = 0; tap < TAPS; tap++) begin
        numerator = basis[tap] * ONE + 3 * span * span * span;
        quotient  = numerator / denominator;
        if ((numerator % denominator != 0) && (numerator < 0)) begin
          quotient = quotient - 1;
        end
        table_value[u][tap] = WEIGHT_W'(quotient);
      end
    end
    return table_value;
  endfunction

  localparam weight_table_t TABLE = build_table();

  if (REGISTER_OUTPUT) begin : g_register
    // Each copy feeds its own group of multipliers to keep the fanout low
    weight_set_t [COPIES-1:0] weight_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        weight_q <= '0;
      end else if (clear_i) begin
        weight_q <= '0;
      end else begin
        weight_q <= {COPIES{TABLE[frac_i]}};
      end
    end

    assign weight_o = weight_q;
  end else begin : g_wire
    assign weight_o = {COPIES{TABLE[frac_i]}};
  end

  `TDR_ASSERT_KNOWN(weight_known, weight_o, clk_i, rst_ni)

endmodule
