// Cover points of the test plan, bound into tdr_top by the testbench

// The ports carry whole structs of which the points read a few fields, and
// the coverage build adds members to each covergroup that it leaves unused
/* verilator lint_off UNUSEDSIGNAL */
module tdr_cover
  import tdr_pkg::*;
  import tdr_ctl_pkg::*;
  import tdr_eq_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    // ctl acquisition
    input acq_e                                    acq_q_i,
    input acq_e                                    acq_d_i,
    // ctl stream, slips and commits
    input logic                                    beat_valid_i,
    input slip_t                                   slip_i,
    input format_e                                 active_format_i,
    input format_e                                 pend_format_i,
    input logic          [            DELAY_W-1:0] pol_delay_i,
    input logic                                    insert_i,
    input mark_t                                   x_mark_i,
    input logic                                    y_pending_i,
    input side_t                                   side_i,
    // ctl arms and reports
    input arm_e                                    arm_q_i,
    input logic                                    arm_accept_i,
    input logic                                    arm_refuse_i,
    input logic                                    arm_late_i,
    input logic                                    cancel_i,
    input logic                                    report_valid_i,
    input logic                                    link_up_i,
    input logic                                    x_agree_i,
    input logic                                    mismatch_i,
    input logic signed   [                    1:0] report_delta_i,
    // csr interrupt causes and accesses
    input logic          [                   12:0] irq_event_i,
    input logic          [                   12:0] irq_clear_i,
    input logic          [                   12:0] irq_status_q_i,
    input logic                                    access_i,
    input logic                                    pwrite_i,
    input logic                                    in_local_i,
    input logic          [         APB_ADDR_W-1:0] word_i,
    input logic                                    local_write_i,
    input logic                                    read_only_i,
    input logic          [       APB_DATA_W/8-1:0] pstrb_i,
    // eq rule of the first update lane
    input eq_lane_meta_t                           eq_meta_i,
    // mon capture
    input logic          [                    1:0] capture_state_q_i,
    input logic                                    capture_arm_i,
    input logic                                    capture_cancel_i,
    input logic                                    capture_passed_i,
    input logic                                    capture_take_first_i,
    input logic          [$clog2(SYM_PER_CLK)-1:0] capture_lane_i,
    // cdc status and the valid mark at tr's input
    input cdc_stat_t                               cdc_stat_i,
    input logic                                    tr_valid_i
);

  `include "tdr_assert.svh"

  localparam int N = SYM_PER_CLK;

  // Capture states of tdr_mon_capture
  localparam logic [1:0] CAPTURE_IDLE = 2'd0;
  localparam logic [1:0] CAPTURE_WAIT = 2'd1;
  localparam logic [1:0] CAPTURE_FILL = 2'd2;
  localparam logic [1:0] CAPTURE_DONE = 2'd3;

  // Previous beat
  logic slip_before_q;
  logic insert_before_q;
  logic x_mark_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_before_q   <= 1'b0;
      insert_before_q <= 1'b0;
      x_mark_before_q <= 1'b0;
    end else begin
      if (beat_valid_i) begin
        slip_before_q   <= slip_i.valid;
        insert_before_q <= insert_i;
      end
      if (side_i.valid) begin
        x_mark_before_q <= side_i.commit_x.valid && !side_i.commit_y.valid;
      end
    end
  end

  // Acquisition states and exits
  covergroup acquisition_cg @(posedge clk_i);
    option.per_instance = 1;
    state: coverpoint acq_q_i iff (rst_ni) {
      bins reset = {ACQ_RESET};
      bins timing = {ACQ_TIMING};
      bins equalize = {ACQ_EQUALIZE};
      bins carrier = {ACQ_CARRIER};
      bins search = {ACQ_SEARCH};
      bins up = {ACQ_UP};
    }
    exit: coverpoint {
      acq_q_i, acq_d_i
    } iff (rst_ni && (acq_q_i != acq_d_i)) {
      bins reset_to_timing = {{ACQ_RESET, ACQ_TIMING}};
      bins timing_to_equalize = {{ACQ_TIMING, ACQ_EQUALIZE}};
      bins timing_to_reset = {{ACQ_TIMING, ACQ_RESET}};
      bins equalize_to_carrier = {{ACQ_EQUALIZE, ACQ_CARRIER}};
      bins equalize_to_reset = {{ACQ_EQUALIZE, ACQ_RESET}};
      bins carrier_to_search = {{ACQ_CARRIER, ACQ_SEARCH}};
      bins carrier_to_reset = {{ACQ_CARRIER, ACQ_RESET}};
      bins search_to_up = {{ACQ_SEARCH, ACQ_UP}};
      bins search_to_carrier = {{ACQ_SEARCH, ACQ_CARRIER}};
      bins search_to_reset = {{ACQ_SEARCH, ACQ_RESET}};
      bins up_to_carrier = {{ACQ_UP, ACQ_CARRIER}};
      bins up_to_reset = {{ACQ_UP, ACQ_RESET}};
    }
  endgroup

  acquisition_cg acquisition = new();

  // A timing slip per format, direction and delay D. The code is
  // {drop, format, D index} for D = 0, 8, 16 and 32. PS-QPSK needs D > 0.
  logic [1:0] delay_index;
  logic delay_listed;

  always_comb begin
    delay_listed = 1'b1;
    unique case (pol_delay_i)
      DELAY_W'(0):  delay_index = 2'd0;
      DELAY_W'(8):  delay_index = 2'd1;
      DELAY_W'(16): delay_index = 2'd2;
      DELAY_W'(32): delay_index = 2'd3;
      default: begin
        delay_index  = 2'd0;
        delay_listed = 1'b0;
      end
    endcase
  end

  covergroup slip_cg @(posedge clk_i);
    option.per_instance = 1;
    slip: coverpoint {
      slip_i.drop, active_format_i, delay_index
    } iff (rst_ni && beat_valid_i && slip_i.valid && delay_listed) {
      bins insert_pm_qpsk_d0 = {{1'b0, FMT_PM_QPSK, 2'd0}};
      bins insert_pm_qpsk_d8 = {{1'b0, FMT_PM_QPSK, 2'd1}};
      bins insert_pm_qpsk_d16 = {{1'b0, FMT_PM_QPSK, 2'd2}};
      bins insert_pm_qpsk_d32 = {{1'b0, FMT_PM_QPSK, 2'd3}};
      bins drop_pm_qpsk_d0 = {{1'b1, FMT_PM_QPSK, 2'd0}};
      bins drop_pm_qpsk_d8 = {{1'b1, FMT_PM_QPSK, 2'd1}};
      bins drop_pm_qpsk_d16 = {{1'b1, FMT_PM_QPSK, 2'd2}};
      bins drop_pm_qpsk_d32 = {{1'b1, FMT_PM_QPSK, 2'd3}};
      bins insert_pm_16qam_d0 = {{1'b0, FMT_PM_16QAM, 2'd0}};
      bins insert_pm_16qam_d8 = {{1'b0, FMT_PM_16QAM, 2'd1}};
      bins insert_pm_16qam_d16 = {{1'b0, FMT_PM_16QAM, 2'd2}};
      bins insert_pm_16qam_d32 = {{1'b0, FMT_PM_16QAM, 2'd3}};
      bins drop_pm_16qam_d0 = {{1'b1, FMT_PM_16QAM, 2'd0}};
      bins drop_pm_16qam_d8 = {{1'b1, FMT_PM_16QAM, 2'd1}};
      bins drop_pm_16qam_d16 = {{1'b1, FMT_PM_16QAM, 2'd2}};
      bins drop_pm_16qam_d32 = {{1'b1, FMT_PM_16QAM, 2'd3}};
      bins insert_ps_qpsk_d8 = {{1'b0, FMT_PS_QPSK, 2'd1}};
      bins insert_ps_qpsk_d16 = {{1'b0, FMT_PS_QPSK, 2'd2}};
      bins insert_ps_qpsk_d32 = {{1'b0, FMT_PS_QPSK, 2'd3}};
      bins drop_ps_qpsk_d8 = {{1'b1, FMT_PS_QPSK, 2'd1}};
      bins drop_ps_qpsk_d16 = {{1'b1, FMT_PS_QPSK, 2'd2}};
      bins drop_ps_qpsk_d32 = {{1'b1, FMT_PS_QPSK, 2'd3}};
      bins insert_sp_128qam_d0 = {{1'b0, FMT_SP_128QAM, 2'd0}};
      bins insert_sp_128qam_d8 = {{1'b0, FMT_SP_128QAM, 2'd1}};
      bins insert_sp_128qam_d16 = {{1'b0, FMT_SP_128QAM, 2'd2}};
      bins insert_sp_128qam_d32 = {{1'b0, FMT_SP_128QAM, 2'd3}};
      bins drop_sp_128qam_d0 = {{1'b1, FMT_SP_128QAM, 2'd0}};
      bins drop_sp_128qam_d8 = {{1'b1, FMT_SP_128QAM, 2'd1}};
      bins drop_sp_128qam_d16 = {{1'b1, FMT_SP_128QAM, 2'd2}};
      bins drop_sp_128qam_d32 = {{1'b1, FMT_SP_128QAM, 2'd3}};
      bins insert_ppm_qpsk_d0 = {{1'b0, FMT_PPM_QPSK, 2'd0}};
      bins insert_ppm_qpsk_d8 = {{1'b0, FMT_PPM_QPSK, 2'd1}};
      bins insert_ppm_qpsk_d16 = {{1'b0, FMT_PPM_QPSK, 2'd2}};
      bins insert_ppm_qpsk_d32 = {{1'b0, FMT_PPM_QPSK, 2'd3}};
      bins drop_ppm_qpsk_d0 = {{1'b1, FMT_PPM_QPSK, 2'd0}};
      bins drop_ppm_qpsk_d8 = {{1'b1, FMT_PPM_QPSK, 2'd1}};
      bins drop_ppm_qpsk_d16 = {{1'b1, FMT_PPM_QPSK, 2'd2}};
      bins drop_ppm_qpsk_d32 = {{1'b1, FMT_PPM_QPSK, 2'd3}};
    }
  endgroup

  slip_cg slips = new();

  // Commits per ordered format pair and start lane
  covergroup commit_cg @(posedge clk_i);
    option.per_instance = 1;
    pair: coverpoint {
      active_format_i, pend_format_i
    } iff (rst_ni && insert_i) {
      bins pm_qpsk_to_pm_16qam = {{FMT_PM_QPSK, FMT_PM_16QAM}};
      bins pm_qpsk_to_ps_qpsk = {{FMT_PM_QPSK, FMT_PS_QPSK}};
      bins pm_qpsk_to_sp_128qam = {{FMT_PM_QPSK, FMT_SP_128QAM}};
      bins pm_qpsk_to_ppm_qpsk = {{FMT_PM_QPSK, FMT_PPM_QPSK}};
      bins pm_16qam_to_pm_qpsk = {{FMT_PM_16QAM, FMT_PM_QPSK}};
      bins pm_16qam_to_ps_qpsk = {{FMT_PM_16QAM, FMT_PS_QPSK}};
      bins pm_16qam_to_sp_128qam = {{FMT_PM_16QAM, FMT_SP_128QAM}};
      bins pm_16qam_to_ppm_qpsk = {{FMT_PM_16QAM, FMT_PPM_QPSK}};
      bins ps_qpsk_to_pm_qpsk = {{FMT_PS_QPSK, FMT_PM_QPSK}};
      bins ps_qpsk_to_pm_16qam = {{FMT_PS_QPSK, FMT_PM_16QAM}};
      bins ps_qpsk_to_sp_128qam = {{FMT_PS_QPSK, FMT_SP_128QAM}};
      bins ps_qpsk_to_ppm_qpsk = {{FMT_PS_QPSK, FMT_PPM_QPSK}};
      bins sp_128qam_to_pm_qpsk = {{FMT_SP_128QAM, FMT_PM_QPSK}};
      bins sp_128qam_to_pm_16qam = {{FMT_SP_128QAM, FMT_PM_16QAM}};
      bins sp_128qam_to_ps_qpsk = {{FMT_SP_128QAM, FMT_PS_QPSK}};
      bins sp_128qam_to_ppm_qpsk = {{FMT_SP_128QAM, FMT_PPM_QPSK}};
      bins ppm_qpsk_to_pm_qpsk = {{FMT_PPM_QPSK, FMT_PM_QPSK}};
      bins ppm_qpsk_to_pm_16qam = {{FMT_PPM_QPSK, FMT_PM_16QAM}};
      bins ppm_qpsk_to_ps_qpsk = {{FMT_PPM_QPSK, FMT_PS_QPSK}};
      bins ppm_qpsk_to_sp_128qam = {{FMT_PPM_QPSK, FMT_SP_128QAM}};
    }
    lane: coverpoint x_mark_i.lane iff (rst_ni && insert_i) {bins lane[] = {[0 : N - 1]};}
  endgroup

  commit_cg commits = new();

  // Slip against the boundary beat of a commit
  `TDR_COVER(slip_before_boundary, insert_i && slip_before_q, clk_i, rst_ni)
  `TDR_COVER(slip_in_boundary, insert_i && slip_i.valid, clk_i, rst_ni)
  `TDR_COVER(slip_after_boundary, beat_valid_i && slip_i.valid && insert_before_q, clk_i, rst_ni)
  `TDR_COVER(slip_inside_delay, beat_valid_i && slip_i.valid && y_pending_i && !insert_before_q,
             clk_i, rst_ni)

  // x and y commit marks
  `TDR_COVER(marks_same_beat, side_i.valid && side_i.commit_x.valid && side_i.commit_y.valid,
             clk_i, rst_ni)
  `TDR_COVER(marks_next_beat,
             side_i.valid && side_i.commit_y.valid && !side_i.commit_x.valid && x_mark_before_q,
             clk_i, rst_ni)

  // Arms
  `TDR_COVER(arm_accepted, arm_accept_i && (arm_q_i == ARM_IDLE), clk_i, rst_ni)
  `TDR_COVER(arm_refused, arm_refuse_i, clk_i, rst_ni)
  `TDR_COVER(arm_late, arm_late_i, clk_i, rst_ni)
  `TDR_COVER(arm_replaced, arm_accept_i && (arm_q_i == ARM_PENDING), clk_i, rst_ni)
  `TDR_COVER(arm_cancelled, cancel_i, clk_i, rst_ni)

  // Framer reports
  `TDR_COVER(report_match, report_valid_i && link_up_i && x_agree_i, clk_i, rst_ni)
  `TDR_COVER(report_mismatch, mismatch_i, clk_i, rst_ni)
  `TDR_COVER(report_after_slip, report_valid_i && (report_delta_i != 2'sd0), clk_i, rst_ni)

  // Interrupt causes: set, cleared, and raised again in the clock that
  // clears them, which keeps them set
  `define TDR_COVER_CAUSE(name, index) \
  `TDR_COVER(irq_``name``_set, irq_event_i[index] && !irq_status_q_i[index], clk_i, rst_ni) \
  `TDR_COVER(irq_``name``_cleared, irq_clear_i[index] && irq_status_q_i[index] && !irq_event_i[index], \
             clk_i, rst_ni) \
  `TDR_COVER(irq_``name``_again, irq_clear_i[index] && irq_status_q_i[index] && irq_event_i[index], \
             clk_i, rst_ni)

  `TDR_COVER_CAUSE(arm_refused, 0)
  `TDR_COVER_CAUSE(arm_late, 1)
  `TDR_COVER_CAUSE(arm_cancelled, 2)
  `TDR_COVER_CAUSE(committed, 3)
  `TDR_COVER_CAUSE(commit_done, 4)
  `TDR_COVER_CAUSE(load_done, 5)
  `TDR_COVER_CAUSE(link_up, 6)
  `TDR_COVER_CAUSE(link_down, 7)
  `TDR_COVER_CAUSE(los, 8)
  `TDR_COVER_CAUSE(report_mismatch, 9)
  `TDR_COVER_CAUSE(assign_flip, 10)
  `TDR_COVER_CAUSE(overrun, 11)
  `TDR_COVER_CAUSE(track_lost, 12)

  `undef TDR_COVER_CAUSE

  // Register accesses. Words that are read only are written in the
  // refused-write bin.
  covergroup register_cg @(posedge clk_i);
    option.per_instance = 1;
    read: coverpoint word_i iff (rst_ni && access_i && !pwrite_i && in_local_i) {
      bins id = {16'h0000};
      bins param = {16'h0004};
      bins latency = {16'h0008};
      bins ctrl = {16'h0010};
      bins arm_frame = {16'h0014};
      bins status = {16'h0018};
      bins frame = {16'h001C};
      bins commit_index_lo = {16'h0020};
      bins commit_index_hi = {16'h0024};
      bins commit_lane = {16'h0028};
      bins irq_status = {16'h0040};
      bins irq_enable = {16'h0044};
      bins format = {16'h0100};
      bins frame_len = {16'h0104};
      bins fe_dc_shift = {16'h0140};
      bins fe_skew_xi = {16'h0144};
      bins fe_skew_xq = {16'h0148};
      bins fe_skew_yi = {16'h014C};
      bins fe_skew_yq = {16'h0150};
      bins fe_agc_target = {16'h0154};
      bins fe_agc_shift = {16'h0158};
      bins fe_los_threshold = {16'h015C};
      bins fe_los_hold = {16'h0160};
      bins tr_kp_shift = {16'h0180};
      bins tr_ki_shift = {16'h0184};
      bins tr_kc_shift = {16'h0188};
      bins tr_preset_enable = {16'h018C};
      bins eq_mu_shift = {16'h01C0};
      bins eq_block_log2 = {16'h01C4};
      bins eq_radius = {16'h01C8};
      bins eq_converge_threshold = {16'h01CC};
      bins pal_ppm_hold = {16'h0200};
      bins foe_block_log2 = {16'h0240};
      bins foe_lo_enable = {16'h0244};
      bins foe_lo_shift = {16'h0248};
      bins foe_lo_slew = {16'h024C};
      bins cpe_window = {16'h0280};
      bins cpe_window_fine = {16'h0284};
      bins cpe_slip_threshold = {16'h0288};
      bins link_pol_delay = {16'h02C0};
      bins link_report_delay = {16'h02C4};
      bins link_flip_timeout = {16'h02C8};
      bins cdc_ctrl = {16'h0300};
      bins cdc_status = {16'h0304};
      bins cdc_index = {16'h0308};
      bins cdc_coef = {16'h030C};
      bins cdc_swap_count = {16'h0310};
    }
    write: coverpoint word_i iff (rst_ni && local_write_i) {
      bins ctrl = {16'h0010};
      bins arm_frame = {16'h0014};
      bins irq_status = {16'h0040};
      bins irq_enable = {16'h0044};
      bins format = {16'h0100};
      bins frame_len = {16'h0104};
      bins fe_dc_shift = {16'h0140};
      bins fe_skew_xi = {16'h0144};
      bins fe_skew_xq = {16'h0148};
      bins fe_skew_yi = {16'h014C};
      bins fe_skew_yq = {16'h0150};
      bins fe_agc_target = {16'h0154};
      bins fe_agc_shift = {16'h0158};
      bins fe_los_threshold = {16'h015C};
      bins fe_los_hold = {16'h0160};
      bins tr_kp_shift = {16'h0180};
      bins tr_ki_shift = {16'h0184};
      bins tr_kc_shift = {16'h0188};
      bins tr_preset_enable = {16'h018C};
      bins eq_mu_shift = {16'h01C0};
      bins eq_block_log2 = {16'h01C4};
      bins eq_radius = {16'h01C8};
      bins eq_converge_threshold = {16'h01CC};
      bins pal_ppm_hold = {16'h0200};
      bins foe_block_log2 = {16'h0240};
      bins foe_lo_enable = {16'h0244};
      bins foe_lo_shift = {16'h0248};
      bins foe_lo_slew = {16'h024C};
      bins cpe_window = {16'h0280};
      bins cpe_window_fine = {16'h0284};
      bins cpe_slip_threshold = {16'h0288};
      bins link_pol_delay = {16'h02C0};
      bins link_report_delay = {16'h02C4};
      bins link_flip_timeout = {16'h02C8};
      bins cdc_ctrl = {16'h0300};
      bins cdc_status = {16'h0304};
      bins cdc_index = {16'h0308};
      bins cdc_coef = {16'h030C};
    }
    strobe: coverpoint pstrb_i iff (rst_ni && local_write_i) {bins pattern[] = {[0 : 15]};}
  endgroup

  register_cg registers = new();

  `TDR_COVER(register_read_only_write, access_i && pwrite_i && in_local_i && read_only_i, clk_i,
             rst_ni)

  // Equalizer rules in use
  covergroup rule_cg @(posedge clk_i);
    option.per_instance = 1;
    rule: coverpoint eq_meta_i.rule_x iff (rst_ni && eq_meta_i.flag) {
      bins cma = {RULE_CMA};
      bins rde = {RULE_RDE};
      bins dd = {RULE_DD};
      bins pair = {RULE_PAIR};
      bins power = {RULE_POWER};
      bins pscma = {RULE_PSCMA};
    }
  endgroup

  rule_cg rules = new();

  // Capture states, exits and trigger lanes
  covergroup capture_cg @(posedge clk_i);
    option.per_instance = 1;
    state: coverpoint capture_state_q_i iff (rst_ni) {
      bins idle = {CAPTURE_IDLE};
      bins wait_trigger = {CAPTURE_WAIT};
      bins fill = {CAPTURE_FILL};
      bins done = {CAPTURE_DONE};
    }
    lane: coverpoint capture_lane_i iff (rst_ni && capture_take_first_i) {
      bins lane[] = {[0 : N - 1]};
    }
  endgroup

  capture_cg capture = new();

  // Capture state of the previous clock. It has no reset, so that a reset
  // while the capture waits is still seen in the first reset clock.
  logic [1:0] capture_state_seen_q;

  always_ff @(posedge clk_i) begin
    capture_state_seen_q <= capture_state_q_i;
  end

  `TDR_COVER(
      capture_armed,
      !capture_cancel_i && capture_arm_i && !capture_passed_i && (capture_state_q_i == CAPTURE_IDLE),
      clk_i, rst_ni)
  `TDR_COVER(capture_refused, !capture_cancel_i && capture_arm_i && capture_passed_i, clk_i, rst_ni)
  `TDR_COVER(capture_wait_trigger, capture_take_first_i, clk_i, rst_ni)
  `TDR_COVER(capture_wait_cancel, capture_cancel_i && (capture_state_q_i == CAPTURE_WAIT), clk_i,
             rst_ni)
  `TDR_COVER(capture_wait_rearm,
             !capture_cancel_i && capture_arm_i && (capture_state_q_i == CAPTURE_WAIT), clk_i,
             rst_ni)
  `TDR_COVER(capture_fill_done,
             (capture_state_q_i == CAPTURE_DONE) && (capture_state_seen_q == CAPTURE_FILL), clk_i,
             rst_ni)
  `TDR_COVER(capture_fill_cancel, capture_cancel_i && (capture_state_q_i == CAPTURE_FILL), clk_i,
             rst_ni)
  `TDR_COVER(capture_done_rearm,
             !capture_cancel_i && capture_arm_i && (capture_state_q_i == CAPTURE_DONE), clk_i,
             rst_ni)
  `TDR_COVER(capture_done_restart, capture_cancel_i && (capture_state_q_i == CAPTURE_DONE), clk_i,
             rst_ni)

  // cdc: a swap pending, a swap on a live link, a saturated beat, and tr
  // taking beats marked invalid after a reset or clear, then the first valid one
  logic tr_valid_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tr_valid_seen_q <= 1'b0;
    end else begin
      tr_valid_seen_q <= tr_valid_i;
    end
  end

  `TDR_COVER(cdc_swap_pending, cdc_stat_i.swap_pending, clk_i, rst_ni)
  `TDR_COVER(cdc_swap_in_traffic, cdc_stat_i.swap_done && link_up_i, clk_i, rst_ni)
  `TDR_COVER(cdc_saturated, cdc_stat_i.saturated, clk_i, rst_ni)
  `TDR_COVER(tr_invalid_beat, !tr_valid_i, clk_i, rst_ni)
  `TDR_COVER(tr_first_valid_beat, tr_valid_i && !tr_valid_seen_q, clk_i, rst_ni)

  // Reset while waiting
  capture_wait_reset :
  cover property (@(posedge clk_i) !rst_ni && (capture_state_seen_q == CAPTURE_WAIT));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
