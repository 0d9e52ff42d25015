// Port shell, replaced by the unit's implementation
module tdr_ctl
  import tdr_pkg::*;
  import tdr_ctl_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic tr_valid_i,
    input  slip_t slip_i,
    output side_t side_o,
    input  logic frame_valid_i,
    input  logic [FRAME_NUM_W-1:0] frame_number_i,
    input  lane_t frame_lane_i,
    input  fe_stat_t fe_stat_i,
    input  tr_stat_t tr_stat_i,
    input  eq_stat_t eq_stat_i,
    input  pal_stat_t pal_stat_i,
    input  foe_stat_t foe_stat_i,
    input  cpe_stat_t cpe_stat_i,
    input  dif_stat_t dif_stat_i,
    input  side_t det_side_i,
    input  cfg_t shadow_i,
    input  link_cfg_t link_i,
    input  ctl_cmd_t cmd_i,
    output cfg_t cfg_pend_o,
    output logic cfg_force_o,
    output logic cfg_load_o,
    output logic clear_o,
    output logic acquire_o,
    output logic pol_swap_o,
    output logic [COUNT_W-1:0] sym_count_o,
    output ctl_status_t status_o
);

  assign side_o = '0;
  assign cfg_pend_o = '0;
  assign cfg_force_o = '0;
  assign cfg_load_o = '0;
  assign clear_o = '0;
  assign acquire_o = '0;
  assign pol_swap_o = '0;
  assign sym_count_o = '0;
  assign status_o = '0;

endmodule
