+incdir+${TDR_ROOT}/rtl
${TDR_ROOT}/rtl/tdr_pkg.sv
${TDR_ROOT}/rtl/tdr_ctl_pkg.sv
${TDR_ROOT}/rtl/tdr_eq_pkg.sv
${TDR_ROOT}/rtl/tdr_rotate_pkg.sv
${TDR_ROOT}/rtl/tdr_cdc_pkg.sv
${TDR_ROOT}/rtl/tdr_cdc_twiddle_pkg.sv
${TDR_ROOT}/rtl/tdr_rst_sync.sv
${TDR_ROOT}/rtl/tdr_delay.sv
${TDR_ROOT}/rtl/tdr_ram_sp.sv
${TDR_ROOT}/rtl/tdr_gen_track.sv
${TDR_ROOT}/rtl/tdr_lane_format.sv
${TDR_ROOT}/rtl/tdr_rotate_table.sv
${TDR_ROOT}/rtl/tdr_rotate_index.sv
${TDR_ROOT}/rtl/tdr_rotate_read.sv
${TDR_ROOT}/rtl/tdr_rotate_sign.sv
${TDR_ROOT}/rtl/tdr_rotate_coef.sv
${TDR_ROOT}/rtl/tdr_rotate_mult.sv
${TDR_ROOT}/rtl/tdr_rotate_core.sv
${TDR_ROOT}/rtl/tdr_rotate.sv
${TDR_ROOT}/rtl/tdr_cpe_fourth.sv
${TDR_ROOT}/rtl/tdr_cpe_angle.sv
${TDR_ROOT}/rtl/tdr_cpe_history.sv
${TDR_ROOT}/rtl/tdr_cpe_delay.sv
${TDR_ROOT}/rtl/tdr_cpe_unwrap.sv
${TDR_ROOT}/rtl/tdr_cpe_window.sv
${TDR_ROOT}/rtl/tdr_cpe_coarse.sv
${TDR_ROOT}/rtl/tdr_cpe_return.sv
${TDR_ROOT}/rtl/tdr_cpe_status.sv
${TDR_ROOT}/rtl/tdr_cpe_fine.sv
${TDR_ROOT}/rtl/tdr_cpe_joint.sv
${TDR_ROOT}/rtl/tdr_cpe_track.sv
${TDR_ROOT}/rtl/tdr_foe_sum.sv
${TDR_ROOT}/rtl/tdr_foe_lo.sv
${TDR_ROOT}/rtl/tdr_sum_tree.sv
${TDR_ROOT}/rtl/tdr_fe_lagrange.sv
${TDR_ROOT}/rtl/tdr_fe_preset.sv
${TDR_ROOT}/rtl/tdr_fe.sv
${TDR_ROOT}/rtl/tdr_cdc_butterfly.sv
${TDR_ROOT}/rtl/tdr_cdc_twiddle.sv
${TDR_ROOT}/rtl/tdr_cdc_fft.sv
${TDR_ROOT}/rtl/tdr_cdc_product.sv
${TDR_ROOT}/rtl/tdr_cdc_table.sv
${TDR_ROOT}/rtl/tdr_cdc.sv
${TDR_ROOT}/rtl/tdr_tr_farrow.sv
${TDR_ROOT}/rtl/tdr_tr_gardner.sv
${TDR_ROOT}/rtl/tdr_tr_cordic.sv
${TDR_ROOT}/rtl/tdr_tr_preset.sv
${TDR_ROOT}/rtl/tdr_tr_slide.sv
${TDR_ROOT}/rtl/tdr_tr_predict.sv
${TDR_ROOT}/rtl/tdr_tr_integrator.sv
${TDR_ROOT}/rtl/tdr_tr.sv
${TDR_ROOT}/rtl/tdr_eq_lane.sv
${TDR_ROOT}/rtl/tdr_eq_hist.sv
${TDR_ROOT}/rtl/tdr_eq_lead.sv
${TDR_ROOT}/rtl/tdr_eq_turn.sv
${TDR_ROOT}/rtl/tdr_eq_error.sv
${TDR_ROOT}/rtl/tdr_eq_adapt.sv
${TDR_ROOT}/rtl/tdr_eq.sv
${TDR_ROOT}/rtl/tdr_pal_lead.sv
${TDR_ROOT}/rtl/tdr_pal.sv
${TDR_ROOT}/rtl/tdr_foe.sv
${TDR_ROOT}/rtl/tdr_cpe.sv
${TDR_ROOT}/rtl/tdr_det_evm.sv
${TDR_ROOT}/rtl/tdr_det_d4.sv
${TDR_ROOT}/rtl/tdr_det_ps.sv
${TDR_ROOT}/rtl/tdr_det.sv
${TDR_ROOT}/rtl/tdr_dif.sv
${TDR_ROOT}/rtl/tdr_ctl_track.sv
${TDR_ROOT}/rtl/tdr_ctl_report.sv
${TDR_ROOT}/rtl/tdr_ctl.sv
${TDR_ROOT}/rtl/tdr_mon_capture.sv
${TDR_ROOT}/rtl/tdr_mon.sv
${TDR_ROOT}/rtl/tdr_csr_cdc.sv
${TDR_ROOT}/rtl/tdr_csr.sv
${TDR_ROOT}/rtl/tdr_top.sv
