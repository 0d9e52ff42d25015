// Port shell, replaced by the unit's implementation
module tdr_eq
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  smp_t [2*SYM_PER_CLK-1:0] x_i,
    input  smp_t [2*SYM_PER_CLK-1:0] y_i,
    input  logic [SYM_PER_CLK-1:0] erase_i,
    input  side_t side_i,
    input  format_e format_pend_i,
    input  eq_cfg_t cfg_pend_i,
    input  logic cfg_force_i,
    input  logic pol_swap_i,
    input  phase_t [eq_update_lanes(SYM_PER_CLK)-1:0] phase_x_i,
    input  phase_t [eq_update_lanes(SYM_PER_CLK)-1:0] phase_y_i,
    input  logic phase_valid_i,
    input  logic snapshot_i,
    output sym_t [SYM_PER_CLK-1:0] x_o,
    output sym_t [SYM_PER_CLK-1:0] y_o,
    output logic [SYM_PER_CLK-1:0] erase_o,
    output side_t side_o,
    output tap_set_t taps_o,
    output eq_stat_t stat_o
);

  assign x_o = '0;
  assign y_o = '0;
  assign erase_o = '0;
  assign side_o = '0;
  assign taps_o = '0;
  assign stat_o = '0;

endmodule
