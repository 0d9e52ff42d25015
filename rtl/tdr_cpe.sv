// Port shell, replaced by the unit's implementation
module tdr_cpe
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
    input  phase_t [SYM_PER_CLK-1:0] ramp_x_i,
    input  phase_t [SYM_PER_CLK-1:0] ramp_y_i,
    input  format_e format_pend_i,
    input  cpe_cfg_t cfg_pend_i,
    input  logic cfg_force_i,
    input  link_cfg_t link_i,
    output sym_t [SYM_PER_CLK-1:0] x_o,
    output sym_t [SYM_PER_CLK-1:0] y_o,
    output logic [SYM_PER_CLK-1:0] erase_o,
    output side_t side_o,
    output phase_t [eq_update_lanes(SYM_PER_CLK)-1:0] phase_x_o,
    output phase_t [eq_update_lanes(SYM_PER_CLK)-1:0] phase_y_o,
    output logic phase_valid_o,
    output cpe_stat_t stat_o
);

  assign x_o = '0;
  assign y_o = '0;
  assign erase_o = '0;
  assign side_o = '0;
  assign phase_x_o = '0;
  assign phase_y_o = '0;
  assign phase_valid_o = '0;
  assign stat_o = '0;

endmodule
