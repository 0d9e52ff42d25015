// Port shell, replaced by the unit's implementation
module tdr_tr
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  logic acquire_i,
    input  smp_t [2*SYM_PER_CLK-1:0] x_i,
    input  smp_t [2*SYM_PER_CLK-1:0] y_i,
    input  tr_cfg_t cfg_pend_i,
    input  logic cfg_load_i,
    output logic valid_o,
    output smp_t [2*SYM_PER_CLK-1:0] x_o,
    output smp_t [2*SYM_PER_CLK-1:0] y_o,
    output logic [SYM_PER_CLK-1:0] erase_o,
    output slip_t slip_o,
    output logic [SYNTH_W-1:0] synth_word_o,
    output tr_stat_t stat_o
);

  assign valid_o = '0;
  assign x_o = '0;
  assign y_o = '0;
  assign erase_o = '0;
  assign slip_o = '0;
  assign synth_word_o = '0;
  assign stat_o = '0;

endmodule
