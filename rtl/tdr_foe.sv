// Port shell, replaced by the unit's implementation
module tdr_foe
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
    input  foe_cfg_t cfg_pend_i,
    input  logic cfg_force_i,
    input  link_cfg_t link_i,
    output sym_t [SYM_PER_CLK-1:0] x_o,
    output sym_t [SYM_PER_CLK-1:0] y_o,
    output logic [SYM_PER_CLK-1:0] erase_o,
    output side_t side_o,
    output phase_t [SYM_PER_CLK-1:0] ramp_x_o,
    output phase_t [SYM_PER_CLK-1:0] ramp_y_o,
    output logic signed [LO_W-1:0] lo_offset_o,
    output foe_stat_t stat_o
);

  assign x_o = '0;
  assign y_o = '0;
  assign erase_o = '0;
  assign side_o = '0;
  assign ramp_x_o = '0;
  assign ramp_y_o = '0;
  assign lo_offset_o = '0;
  assign stat_o = '0;

endmodule
