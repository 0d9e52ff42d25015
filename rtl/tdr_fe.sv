// Port shell, replaced by the unit's implementation
module tdr_fe
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  adc_t [2*SYM_PER_CLK-1:0] xi_i,
    input  adc_t [2*SYM_PER_CLK-1:0] xq_i,
    input  adc_t [2*SYM_PER_CLK-1:0] yi_i,
    input  adc_t [2*SYM_PER_CLK-1:0] yq_i,
    input  fe_cfg_t cfg_pend_i,
    input  logic cfg_load_i,
    output smp_t [2*SYM_PER_CLK-1:0] x_o,
    output smp_t [2*SYM_PER_CLK-1:0] y_o,
    output fe_stat_t stat_o
);

  assign x_o = '0;
  assign y_o = '0;
  assign stat_o = '0;

endmodule
