// Port shell, replaced by the unit's implementation
module tdr_dif
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  decision_t [SYM_PER_CLK-1:0] dec_i,
    input  logic [SYM_PER_CLK-1:0] erase_i,
    input  side_t side_i,
    input  format_e format_pend_i,
    input  logic cfg_force_i,
    output logic axis_valid_o,
    output logic [SYM_PER_CLK*AXIS_SYM_W-1:0] axis_data_o,
    output logic [AXIS_USER_W-1:0] axis_user_o,
    output dif_stat_t stat_o
);

  assign axis_valid_o = '0;
  assign axis_data_o = '0;
  assign axis_user_o = '0;
  assign stat_o = '0;

endmodule
