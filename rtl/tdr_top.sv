// Coherent receiver top: four ADC lanes in, decided symbols to the FEC out
//
// The datapath runs fe, cdc, tr, eq, pal, foe, cpe, det and dif in a
// fixed-latency pipeline with no stall. ctl tags each beat leaving tr with the sideband
// (commit token, frame marks, slip mark, acquisition state), and the sideband
// travels with the data from there to the AXI4-Stream output.
module tdr_top
  import tdr_pkg::*;
  import tdr_ctl_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // ADC lanes, sample 0 earliest
    input adc_t [2*SYM_PER_CLK-1:0] adc_xi_i,
    input adc_t [2*SYM_PER_CLK-1:0] adc_xq_i,
    input adc_t [2*SYM_PER_CLK-1:0] adc_yi_i,
    input adc_t [2*SYM_PER_CLK-1:0] adc_yq_i,

    // AXI4-Stream to the FEC framer, no back-pressure
    output logic                              m_axis_tvalid_o,
    output logic [SYM_PER_CLK*AXIS_SYM_W-1:0] m_axis_tdata_o,
    output logic [           AXIS_USER_W-1:0] m_axis_tuser_o,

    // Frame starts from the FEC framer
    input logic                    frame_valid_i,
    input logic  [FRAME_NUM_W-1:0] frame_number_i,
    input lane_t                   frame_lane_i,

    // Synthesizer and LO controls
    output logic        [SYNTH_W-1:0] synth_freq_o,
    output logic signed [   LO_W-1:0] lo_offset_o,

    // APB4 register port
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic irq_o
);

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * SYM_PER_CLK;
  localparam int UPDATE_LANES = eq_update_lanes(SYM_PER_CLK);

  logic rst_n;

  if (SYM_PER_CLK < MIN_SYM_PER_CLK || SYM_PER_CLK > MAX_SYM_PER_CLK
      || (SYM_PER_CLK & (SYM_PER_CLK - 1)) != 0) begin : g_size_check
    $error("SYM_PER_CLK must be a power of two from %0d to %0d", MIN_SYM_PER_CLK, MAX_SYM_PER_CLK);
  end

  // Control plane
  cfg_t shadow_cfg;
  // The frame length is ctl's own field, the units take only their parts
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t pend_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  link_cfg_t link_cfg;
  ctl_cmd_t ctl_cmd;
  ctl_status_t ctl_status;
  mon_req_t mon_req;
  mon_rsp_t mon_rsp;
  logic cfg_force;
  logic cfg_load;
  logic clear;
  logic [fe_clear_copies(N)-1:0] fe_clear;
  logic acquire;
  logic pol_swap;
  eq_start_e eq_start;
  logic snapshot;
  logic [COUNT_W-1:0] sym_count;

  // Unit status
  fe_stat_t fe_stat;
  tr_stat_t tr_stat;
  eq_stat_t eq_stat;
  pal_stat_t pal_stat;
  foe_stat_t foe_stat;
  cpe_stat_t cpe_stat;
  dif_stat_t dif_stat;
  evm_t evm;
  tap_set_t taps;

  // Sample domain
  smp_t [SAMPLES-1:0] fe_x;
  smp_t [SAMPLES-1:0] fe_y;
  logic fe_valid;
  smp_t [SAMPLES-1:0] cdc_x;
  smp_t [SAMPLES-1:0] cdc_y;
  logic cdc_valid;
  cdc_req_t cdc_req;
  cdc_coef_t cdc_coef;
  cdc_stat_t cdc_stat;
  smp_t [SAMPLES-1:0] tr_x;
  smp_t [SAMPLES-1:0] tr_y;
  logic [N-1:0] tr_erase;
  logic tr_valid;
  slip_t tr_slip;
  smp_t [SAMPLES-1:0] eq_in_x;
  smp_t [SAMPLES-1:0] eq_in_y;
  logic [N-1:0] eq_in_erase;
  side_t eq_in_side;

  // Symbol domain
  sym_t [N-1:0] eq_x;
  sym_t [N-1:0] eq_y;
  logic [N-1:0] eq_erase;
  side_t eq_side;
  sym_t [N-1:0] pal_x;
  sym_t [N-1:0] pal_y;
  logic [N-1:0] pal_erase;
  side_t pal_side;
  sym_t [N-1:0] foe_x;
  sym_t [N-1:0] foe_y;
  logic [N-1:0] foe_erase;
  side_t foe_side;
  phase_t [N-1:0] foe_ramp_x;
  phase_t [N-1:0] foe_ramp_y;
  sym_t [N-1:0] cpe_x;
  sym_t [N-1:0] cpe_y;
  logic [N-1:0] cpe_erase;
  side_t cpe_side;
  phase_t [UPDATE_LANES-1:0] return_x;
  phase_t [UPDATE_LANES-1:0] return_y;
  logic return_valid;
  logic [N-1:0] cpe_turn;
  logic signed [FREQ_W-1:0] cpe_freq;
  logic cpe_freq_valid;
  decision_t [N-1:0] det_dec;
  logic [N-1:0] det_erase;
  logic [N-1:0] det_turn;
  side_t det_side;

  tdr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  tdr_fe #(
      .SYM_PER_CLK(N)
  ) u_fe (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .clear_i   (fe_clear),
      .xi_i      (adc_xi_i),
      .xq_i      (adc_xq_i),
      .yi_i      (adc_yi_i),
      .yq_i      (adc_yq_i),
      .cfg_pend_i(pend_cfg.fe),
      .cfg_load_i(cfg_load || cfg_force),
      .valid_o   (fe_valid),
      .x_o       (fe_x),
      .y_o       (fe_y),
      .stat_o    (fe_stat)
  );

  tdr_cdc #(
      .SYM_PER_CLK(N)
  ) u_cdc (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(fe_valid),
      .x_i    (fe_x),
      .y_i    (fe_y),
      .req_i  (cdc_req),
      .coef_o (cdc_coef),
      .valid_o(cdc_valid),
      .x_o    (cdc_x),
      .y_o    (cdc_y),
      .stat_o (cdc_stat)
  );

  tdr_tr #(
      .SYM_PER_CLK(N)
  ) u_tr (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .acquire_i   (acquire),
      .los_i       (fe_stat.los),
      .valid_i     (cdc_valid),
      .x_i         (cdc_x),
      .y_i         (cdc_y),
      .cfg_pend_i  (pend_cfg.tr),
      .cfg_load_i  (cfg_load || cfg_force),
      .valid_o     (tr_valid),
      .x_o         (tr_x),
      .y_o         (tr_y),
      .erase_o     (tr_erase),
      .slip_o      (tr_slip),
      .synth_word_o(synth_freq_o),
      .stat_o      (tr_stat)
  );

  // One beat for ctl to tag the beat with its sideband
  tdr_delay #(
      .WIDTH(2 * SAMPLES * $bits(smp_t) + N),
      .DEPTH(ctl_latency(N)),
      .RESET(1'b0)
  ) u_tag_delay (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i({tr_x, tr_y, tr_erase}),
      .data_o({eq_in_x, eq_in_y, eq_in_erase})
  );

  tdr_eq #(
      .SYM_PER_CLK(N)
  ) u_eq (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .x_i          (eq_in_x),
      .y_i          (eq_in_y),
      .erase_i      (eq_in_erase),
      .side_i       (eq_in_side),
      .format_pend_i(pend_cfg.format),
      .cfg_pend_i   (pend_cfg.eq),
      .cfg_force_i  (cfg_force),
      .link_i       (link_cfg),
      .pol_swap_i   (pol_swap),
      .phase_x_i    (return_x),
      .phase_y_i    (return_y),
      .phase_valid_i(return_valid),
      .snapshot_i   (snapshot),
      .start_i      (eq_start),
      .x_o          (eq_x),
      .y_o          (eq_y),
      .erase_o      (eq_erase),
      .side_o       (eq_side),
      .taps_o       (taps),
      .stat_o       (eq_stat)
  );

  tdr_pal #(
      .SYM_PER_CLK(N)
  ) u_pal (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .x_i          (eq_x),
      .y_i          (eq_y),
      .erase_i      (eq_erase),
      .side_i       (eq_side),
      .format_pend_i(pend_cfg.format),
      .cfg_pend_i   (pend_cfg.pal),
      .cfg_force_i  (cfg_force),
      .link_i       (link_cfg),
      .pol_swap_i   (pol_swap),
      .x_o          (pal_x),
      .y_o          (pal_y),
      .erase_o      (pal_erase),
      .side_o       (pal_side),
      .stat_o       (pal_stat)
  );

  tdr_foe #(
      .SYM_PER_CLK(N)
  ) u_foe (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .x_i             (pal_x),
      .y_i             (pal_y),
      .erase_i         (pal_erase),
      .side_i          (pal_side),
      .format_pend_i   (pend_cfg.format),
      .cfg_pend_i      (pend_cfg.foe),
      .cfg_force_i     (cfg_force),
      .link_i          (link_cfg),
      .cpe_freq_i      (cpe_freq),
      .cpe_freq_valid_i(cpe_freq_valid),
      .x_o             (foe_x),
      .y_o             (foe_y),
      .erase_o         (foe_erase),
      .side_o          (foe_side),
      .ramp_x_o        (foe_ramp_x),
      .ramp_y_o        (foe_ramp_y),
      .lo_offset_o     (lo_offset_o),
      .stat_o          (foe_stat)
  );

  tdr_cpe #(
      .SYM_PER_CLK(N)
  ) u_cpe (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .x_i          (foe_x),
      .y_i          (foe_y),
      .erase_i      (foe_erase),
      .side_i       (foe_side),
      .ramp_x_i     (foe_ramp_x),
      .ramp_y_i     (foe_ramp_y),
      .format_pend_i(pend_cfg.format),
      .cfg_pend_i   (pend_cfg.cpe),
      .cfg_force_i  (cfg_force),
      .link_i       (link_cfg),
      .x_o          (cpe_x),
      .y_o          (cpe_y),
      .erase_o      (cpe_erase),
      .side_o       (cpe_side),
      .phase_x_o    (return_x),
      .phase_y_o    (return_y),
      .phase_valid_o(return_valid),
      .turn_o       (cpe_turn),
      .freq_o       (cpe_freq),
      .freq_valid_o (cpe_freq_valid),
      .stat_o       (cpe_stat)
  );

  // The joint turn waits for its labels in det
  tdr_delay #(
      .WIDTH(N),
      .DEPTH(det_latency(N))
  ) u_turn_delay (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i(cpe_turn),
      .data_o(det_turn)
  );

  tdr_det #(
      .SYM_PER_CLK(N)
  ) u_det (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .x_i          (cpe_x),
      .y_i          (cpe_y),
      .erase_i      (cpe_erase),
      .side_i       (cpe_side),
      .format_pend_i(pend_cfg.format),
      .cfg_force_i  (cfg_force),
      .dec_o        (det_dec),
      .erase_o      (det_erase),
      .side_o       (det_side),
      .evm_o        (evm)
  );

  tdr_dif #(
      .SYM_PER_CLK(N)
  ) u_dif (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .dec_i        (det_dec),
      .erase_i      (det_erase),
      .turn_i       (det_turn),
      .side_i       (det_side),
      .format_pend_i(pend_cfg.format),
      .cfg_force_i  (cfg_force),
      .axis_valid_o (m_axis_tvalid_o),
      .axis_data_o  (m_axis_tdata_o),
      .axis_user_o  (m_axis_tuser_o),
      .stat_o       (dif_stat)
  );

  tdr_ctl #(
      .SYM_PER_CLK(N)
  ) u_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .tr_valid_i    (tr_valid),
      .slip_i        (tr_slip),
      .side_o        (eq_in_side),
      .frame_valid_i (frame_valid_i),
      .frame_number_i(frame_number_i),
      .frame_lane_i  (frame_lane_i),
      .fe_stat_i     (fe_stat),
      .tr_stat_i     (tr_stat),
      .eq_stat_i     (eq_stat),
      .pal_stat_i    (pal_stat),
      .foe_stat_i    (foe_stat),
      .cpe_stat_i    (cpe_stat),
      .dif_stat_i    (dif_stat),
      .det_side_i    (det_side),
      .shadow_i      (shadow_cfg),
      .link_i        (link_cfg),
      .cmd_i         (ctl_cmd),
      .cfg_pend_o    (pend_cfg),
      .cfg_force_o   (cfg_force),
      .cfg_load_o    (cfg_load),
      .clear_o       (clear),
      .fe_clear_o    (fe_clear),
      .acquire_o     (acquire),
      .pol_swap_o    (pol_swap),
      .eq_start_o    (eq_start),
      .sym_count_o   (sym_count),
      .status_o      (ctl_status)
  );

  tdr_mon #(
      .SYM_PER_CLK(N)
  ) u_mon (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .eq_x_i      (eq_x),
      .eq_y_i      (eq_y),
      .eq_side_i   (eq_side),
      .cpe_x_i     (cpe_x),
      .cpe_y_i     (cpe_y),
      .cpe_side_i  (cpe_side),
      .det_side_i  (det_side),
      .evm_i       (evm),
      .fe_stat_i   (fe_stat),
      .cdc_stat_i  (cdc_stat),
      .tr_stat_i   (tr_stat),
      .eq_stat_i   (eq_stat),
      .pal_stat_i  (pal_stat),
      .foe_stat_i  (foe_stat),
      .cpe_stat_i  (cpe_stat),
      .dif_stat_i  (dif_stat),
      .ctl_status_i(ctl_status),
      .sym_count_i (sym_count),
      .taps_i      (taps),
      .snapshot_o  (snapshot),
      .req_i       (mon_req),
      .rsp_o       (mon_rsp)
  );

  tdr_csr u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .total_latency_i(16'(total_latency(N))),
      .sym_per_clk_i  (8'(N)),
      .shadow_o       (shadow_cfg),
      .link_o         (link_cfg),
      .cmd_o          (ctl_cmd),
      .ctl_status_i   (ctl_status),
      .mon_req_o      (mon_req),
      .mon_rsp_i      (mon_rsp),
      .cdc_req_o      (cdc_req),
      .cdc_coef_i     (cdc_coef),
      .cdc_stat_i     (cdc_stat),
      .irq_o          (irq_o)
  );

endmodule
