// Port shell, replaced by the unit's implementation
module tdr_det
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  sym_t [SYM_PER_CLK-1:0] x_i,
    input  sym_t [SYM_PER_CLK-1:0] y_i,
    input  logic [SYM_PER_CLK-1:0] erase_i,
    input  side_t side_i,
    input  format_e format_pend_i,
    input  logic cfg_force_i,
    output decision_t [SYM_PER_CLK-1:0] dec_o,
    output logic [SYM_PER_CLK-1:0] erase_o,
    output side_t side_o,
    output evm_t evm_o
);

  assign dec_o = '0;
  assign erase_o = '0;
  assign side_o = '0;
  assign evm_o = '0;

endmodule
