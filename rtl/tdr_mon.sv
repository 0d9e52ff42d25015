// Port shell, replaced by the unit's implementation
module tdr_mon
  import tdr_pkg::*;
  import tdr_ctl_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  sym_t [SYM_PER_CLK-1:0] eq_x_i,
    input  sym_t [SYM_PER_CLK-1:0] eq_y_i,
    input  side_t eq_side_i,
    input  sym_t [SYM_PER_CLK-1:0] cpe_x_i,
    input  sym_t [SYM_PER_CLK-1:0] cpe_y_i,
    input  side_t cpe_side_i,
    input  side_t det_side_i,
    input  evm_t evm_i,
    input  fe_stat_t fe_stat_i,
    input  tr_stat_t tr_stat_i,
    input  eq_stat_t eq_stat_i,
    input  pal_stat_t pal_stat_i,
    input  foe_stat_t foe_stat_i,
    input  cpe_stat_t cpe_stat_i,
    input  dif_stat_t dif_stat_i,
    input  ctl_status_t ctl_status_i,
    input  logic [COUNT_W-1:0] sym_count_i,
    input  tap_set_t taps_i,
    output logic snapshot_o,
    input  mon_req_t req_i,
    output mon_rsp_t rsp_o
);

  assign snapshot_o = '0;
  assign rsp_o = '0;

endmodule
