// Port shell, replaced by the unit's implementation
module tdr_csr
  import tdr_pkg::*;
  import tdr_ctl_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic psel_i,
    input  logic penable_i,
    input  logic pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    input  logic [15:0] total_latency_i,
    input  logic [7:0] sym_per_clk_i,
    output cfg_t shadow_o,
    output link_cfg_t link_o,
    output ctl_cmd_t cmd_o,
    input  ctl_status_t ctl_status_i,
    output mon_req_t mon_req_o,
    input  mon_rsp_t mon_rsp_i,
    output logic irq_o
);

  assign prdata_o = '0;
  assign pready_o = '0;
  assign pslverr_o = '0;
  assign shadow_o = '0;
  assign link_o = '0;
  assign cmd_o = '0;
  assign mon_req_o = '0;
  assign irq_o = '0;

endmodule
