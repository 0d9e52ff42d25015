// APB4 register block: control, status, interrupt, shadow configuration and
// the dispersion equalizer tables
//
// Every transfer takes one wait state. The first access clock decodes the
// address, writes local registers or passes the access to mon, and registers
// the read data. The second clock returns it with PREADY. Link settings reach
// the units only while the sequencer is in ACQ_RESET.
module tdr_csr
  import tdr_pkg::*;
  import tdr_ctl_pkg::*;
(
    input  logic                           clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           psel_i,
    input  logic                           penable_i,
    input  logic                           pwrite_i,
    input  logic        [  APB_ADDR_W-1:0] paddr_i,
    input  logic        [  APB_DATA_W-1:0] pwdata_i,
    input  logic        [APB_DATA_W/8-1:0] pstrb_i,
    input  logic        [             2:0] pprot_i,
    output logic        [  APB_DATA_W-1:0] prdata_o,
    output logic                           pready_o,
    output logic                           pslverr_o,
    input  logic        [            15:0] total_latency_i,
    input  logic        [             7:0] sym_per_clk_i,
    output cfg_t                           shadow_o,
    output link_cfg_t                      link_o,
    output ctl_cmd_t                       cmd_o,
    input  ctl_status_t                    ctl_status_i,
    output mon_req_t                       mon_req_o,
    input  mon_rsp_t                       mon_rsp_i,
    output cdc_req_t                       cdc_req_o,
    input  cdc_coef_t                      cdc_coef_i,
    input  cdc_stat_t                      cdc_stat_i,
    output logic                           irq_o
);

  `include "tdr_assert.svh"

  localparam int DATA_W = APB_DATA_W;
  localparam int STRB_W = APB_DATA_W / 8;
  localparam int IRQ_W = 13;
  localparam int ID_TAG_W = 24;
  localparam int RELEASE_W = 4;
  localparam logic [ID_TAG_W-1:0] ID_TAG = 24'h54_4452;
  localparam logic [RELEASE_W-1:0] RELEASE_MAJOR = 4'd1;
  localparam logic [RELEASE_W-1:0] RELEASE_MINOR = 4'd0;
  localparam logic [DATA_W-1:0] ID_VALUE = {ID_TAG, RELEASE_MAJOR, RELEASE_MINOR};

  // Register addresses
  typedef enum logic [APB_ADDR_W-1:0] {
    REG_ID                    = 16'h0000,
    REG_PARAM                 = 16'h0004,
    REG_LATENCY               = 16'h0008,
    REG_CTRL                  = 16'h0010,
    REG_ARM_FRAME             = 16'h0014,
    REG_STATUS                = 16'h0018,
    REG_FRAME                 = 16'h001C,
    REG_COMMIT_INDEX_LO       = 16'h0020,
    REG_COMMIT_INDEX_HI       = 16'h0024,
    REG_COMMIT_LANE           = 16'h0028,
    REG_IRQ_STATUS            = 16'h0040,
    REG_IRQ_ENABLE            = 16'h0044,
    REG_FORMAT                = 16'h0100,
    REG_FRAME_LEN             = 16'h0104,
    REG_FE_DC_SHIFT           = 16'h0140,
    REG_FE_SKEW_XI            = 16'h0144,
    REG_FE_SKEW_XQ            = 16'h0148,
    REG_FE_SKEW_YI            = 16'h014C,
    REG_FE_SKEW_YQ            = 16'h0150,
    REG_FE_AGC_TARGET         = 16'h0154,
    REG_FE_AGC_SHIFT          = 16'h0158,
    REG_FE_LOS_THRESHOLD      = 16'h015C,
    REG_FE_LOS_HOLD           = 16'h0160,
    REG_TR_KP_SHIFT           = 16'h0180,
    REG_TR_KI_SHIFT           = 16'h0184,
    REG_TR_KC_SHIFT           = 16'h0188,
    REG_TR_PRESET_ENABLE      = 16'h018C,
    REG_EQ_MU_SHIFT           = 16'h01C0,
    REG_EQ_BLOCK_LOG2         = 16'h01C4,
    REG_EQ_RADIUS             = 16'h01C8,
    REG_EQ_CONVERGE_THRESHOLD = 16'h01CC,
    REG_PAL_PPM_HOLD          = 16'h0200,
    REG_FOE_BLOCK_LOG2        = 16'h0240,
    REG_FOE_LO_ENABLE         = 16'h0244,
    REG_FOE_LO_SHIFT          = 16'h0248,
    REG_FOE_LO_SLEW           = 16'h024C,
    REG_CPE_WINDOW            = 16'h0280,
    REG_CPE_WINDOW_FINE       = 16'h0284,
    REG_CPE_SLIP_THRESHOLD    = 16'h0288,
    REG_LINK_POL_DELAY        = 16'h02C0,
    REG_LINK_REPORT_DELAY     = 16'h02C4,
    REG_LINK_FLIP_TIMEOUT     = 16'h02C8,
    REG_CDC_CTRL              = 16'h0300,
    REG_CDC_STATUS            = 16'h0304,
    REG_CDC_INDEX             = 16'h0308,
    REG_CDC_COEF              = 16'h030C,
    REG_CDC_SWAP_COUNT        = 16'h0310
  } reg_e;

  // Reset values bring up a PM-QPSK link
  localparam cfg_t SHADOW_RESET = '{
      format: FMT_PM_QPSK,
      frame_len: FRAME_LEN_W'(16384),
      fe: '{
          dc_shift: 4'd8,
          skew_xi: 8'sd0,
          skew_xq: 8'sd0,
          skew_yi: 8'sd0,
          skew_yq: 8'sd0,
          agc_target: 16'd16384,
          agc_shift: 4'd9,
          los_threshold: 16'd16,
          los_hold: 16'd256
      },
      tr: '{kp_shift: 5'd2, ki_shift: 5'd0, kc_shift: 5'd0, preset_enable: 1'b1},
      eq: '{
          mu_shift: 4'd7,
          block_log2: 4'd2,
          radius: 16'd32768,
          converge_threshold: 16'd14336
      },
      pal: '{ppm_hold: 16'd256},
      foe: '{block_log2: 4'd8, lo_enable: 1'b0, lo_shift: 4'd8, lo_slew: 16'd0},
      cpe: '{window: 9'd32, window_fine: 9'd64, slip_threshold: 16'd6144}
  };

  localparam link_cfg_t LINK_RESET = '{
      pol_delay: DELAY_W'(0),
      report_delay: 16'd16,
      flip_timeout: 24'd65536
  };

  // The timing loop's integral and recentring shifts reset to 4 + log2 N and
  // 3 + log2 N, and foe's block to 11 - log2 N (2,048 symbols). Until software
  // writes them we show those values, because a reset value cannot depend on
  // the build.
  logic [4:0] log2_n;

  always_comb begin
    unique case (sym_per_clk_i)
      8'd4: log2_n = 5'd2;
      8'd8: log2_n = 5'd3;
      8'd16: log2_n = 5'd4;
      8'd32: log2_n = 5'd5;
      default: log2_n = 5'd6;
    endcase
  end

  // Merge the strobed bytes of a write into a register value
  function automatic logic [DATA_W-1:0] merge(
      logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] write_value, logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] result;
    for (int b = 0; b < STRB_W; b++) begin
      result[8*b+:8] = strobe[b] ? write_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Transfer phases
  logic second_q;
  logic access;
  logic write;
  reg_e word;
  logic in_local;
  logic in_monitor;

  assign access = psel_i && penable_i && !second_q;
  assign write = access && pwrite_i;
  // The two low address bits are ignored
  assign word = reg_e'({paddr_i[APB_ADDR_W-1:2], 2'b00});
  assign in_local = (paddr_i < APB_ADDR_W'(16'h0400));
  assign in_monitor = ((paddr_i >= APB_ADDR_W'(16'h0400)) && (paddr_i < APB_ADDR_W'(16'h0800)))
                   || (paddr_i >= APB_ADDR_W'(16'h8000));

  // Bus sampled a clock ahead
  logic bus_select_q;
  logic bus_enable_q;
  logic bus_ready_q;
  logic access_ahead;

  // APB holds the select, address and write data from the setup clock to the
  // end of the access, so the first access clock is known from the clock
  // before it: a setup, or an access that PREADY did not end. We sample
  // without a reset, because an access phase that waits through the release
  // must be seen in the first clock after it.
  always_ff @(posedge clk_i) begin
    bus_select_q <= psel_i;
    bus_enable_q <= penable_i;
    bus_ready_q  <= pready_o;
  end

  assign access_ahead = bus_select_q && (!bus_enable_q || !bus_ready_q) && !second_q;

  // Registers
  cfg_t shadow_q;
  cfg_t shadow;
  logic ki_written_q;
  logic kc_written_q;
  logic block_written_q;
  link_cfg_t link_shadow_q;
  link_cfg_t link_active_q;
  logic [FRAME_NUM_W-1:0] arm_frame_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic irq_q;
  ctl_cmd_t cmd_q;
  logic link_up_q;
  logic los_q;
  logic track_lost_q;
  logic [CDC_INDEX_W-1:0] cdc_index;
  logic cdc_standby;
  logic cdc_swap_done;
  logic [DATA_W-1:0] cdc_swap_count;

  // Read mux and access checks
  logic [DATA_W-1:0] read_value;
  logic mapped;
  logic read_only;

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    unique case (word)
      REG_ID: begin
        read_value = ID_VALUE;
        read_only  = 1'b1;
      end
      REG_PARAM: begin
        read_value = DATA_W'(sym_per_clk_i);
        read_only  = 1'b1;
      end
      REG_LATENCY: begin
        read_value = DATA_W'(total_latency_i);
        read_only  = 1'b1;
      end
      REG_CTRL: read_value = '0;
      REG_ARM_FRAME: read_value = DATA_W'(arm_frame_q);
      REG_STATUS: begin
        read_value = DATA_W'({
          ctl_status_i.pol_swap,
          ctl_status_i.in_flight,
          ctl_status_i.arm_pending,
          ctl_status_i.los,
          ctl_status_i.link_up,
          ctl_status_i.acq
        });
        read_only = 1'b1;
      end
      REG_FRAME: begin
        read_value = {ctl_status_i.pend_frame, ctl_status_i.next_frame};
        read_only  = 1'b1;
      end
      REG_COMMIT_INDEX_LO: begin
        read_value = ctl_status_i.commit_index[DATA_W-1:0];
        read_only  = 1'b1;
      end
      REG_COMMIT_INDEX_HI: begin
        read_value = DATA_W'(ctl_status_i.commit_index[COUNT_W-1:DATA_W]);
        read_only  = 1'b1;
      end
      REG_COMMIT_LANE: begin
        read_value = DATA_W'(ctl_status_i.commit_lane);
        read_only  = 1'b1;
      end
      REG_IRQ_STATUS: read_value = DATA_W'(irq_status_q);
      REG_IRQ_ENABLE: read_value = DATA_W'(irq_enable_q);
      REG_FORMAT: read_value = DATA_W'(shadow_q.format);
      REG_FRAME_LEN: read_value = DATA_W'(shadow_q.frame_len);
      REG_FE_DC_SHIFT: read_value = DATA_W'(shadow_q.fe.dc_shift);
      REG_FE_SKEW_XI: read_value = DATA_W'($unsigned(shadow_q.fe.skew_xi));
      REG_FE_SKEW_XQ: read_value = DATA_W'($unsigned(shadow_q.fe.skew_xq));
      REG_FE_SKEW_YI: read_value = DATA_W'($unsigned(shadow_q.fe.skew_yi));
      REG_FE_SKEW_YQ: read_value = DATA_W'($unsigned(shadow_q.fe.skew_yq));
      REG_FE_AGC_TARGET: read_value = DATA_W'(shadow_q.fe.agc_target);
      REG_FE_AGC_SHIFT: read_value = DATA_W'(shadow_q.fe.agc_shift);
      REG_FE_LOS_THRESHOLD: read_value = DATA_W'(shadow_q.fe.los_threshold);
      REG_FE_LOS_HOLD: read_value = DATA_W'(shadow_q.fe.los_hold);
      REG_TR_KP_SHIFT: read_value = DATA_W'(shadow_q.tr.kp_shift);
      REG_TR_KI_SHIFT: read_value = DATA_W'(shadow.tr.ki_shift);
      REG_TR_KC_SHIFT: read_value = DATA_W'(shadow.tr.kc_shift);
      REG_TR_PRESET_ENABLE: read_value = DATA_W'(shadow_q.tr.preset_enable);
      REG_EQ_MU_SHIFT: read_value = DATA_W'(shadow_q.eq.mu_shift);
      REG_EQ_BLOCK_LOG2: read_value = DATA_W'(shadow_q.eq.block_log2);
      REG_EQ_RADIUS: read_value = DATA_W'(shadow_q.eq.radius);
      REG_EQ_CONVERGE_THRESHOLD: read_value = DATA_W'(shadow_q.eq.converge_threshold);
      REG_PAL_PPM_HOLD: read_value = DATA_W'(shadow_q.pal.ppm_hold);
      REG_FOE_BLOCK_LOG2: read_value = DATA_W'(shadow.foe.block_log2);
      REG_FOE_LO_ENABLE: read_value = DATA_W'(shadow_q.foe.lo_enable);
      REG_FOE_LO_SHIFT: read_value = DATA_W'(shadow_q.foe.lo_shift);
      REG_FOE_LO_SLEW: read_value = DATA_W'(shadow_q.foe.lo_slew);
      REG_CPE_WINDOW: read_value = DATA_W'(shadow_q.cpe.window);
      REG_CPE_WINDOW_FINE: read_value = DATA_W'(shadow_q.cpe.window_fine);
      REG_CPE_SLIP_THRESHOLD: read_value = DATA_W'(shadow_q.cpe.slip_threshold);
      REG_LINK_POL_DELAY: read_value = DATA_W'(link_shadow_q.pol_delay);
      REG_LINK_REPORT_DELAY: read_value = DATA_W'(link_shadow_q.report_delay);
      REG_LINK_FLIP_TIMEOUT: read_value = DATA_W'(link_shadow_q.flip_timeout);
      REG_CDC_CTRL: read_value = '0;
      REG_CDC_STATUS: read_value = DATA_W'({cdc_swap_done, cdc_stat_i.swap_pending});
      REG_CDC_INDEX: read_value = DATA_W'({cdc_standby, cdc_index});
      // Answered from cdc in the second access clock
      REG_CDC_COEF: read_value = '0;
      REG_CDC_SWAP_COUNT: begin
        read_value = cdc_swap_count;
        read_only  = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
    if (!in_local) begin
      mapped = 1'b0;
    end
  end

  // Polarization delay check on the whole written word, so that a value
  // above the field width is refused rather than wrapped into range
  logic [DATA_W-1:0] pol_delay_word;
  logic pol_delay_legal;
  logic pol_delay_refused;

  assign pol_delay_word = merge(DATA_W'(link_shadow_q.pol_delay), pwdata_i, pstrb_i);
  assign pol_delay_legal = (pol_delay_word == '0)
                        || ((pol_delay_word >= DATA_W'(MIN_POL_DELAY))
                            && (pol_delay_word <= DATA_W'(MAX_POL_DELAY)));
  assign pol_delay_refused = pwrite_i && (word == REG_LINK_POL_DELAY) && !pol_delay_legal;

  // A refused delay only blocks its own register, which keeps the compare off
  // the write enables of every other register
  logic map_error;
  logic local_error;
  logic local_write;

  assign map_error   = !mapped || (pwrite_i && read_only);
  assign local_error = map_error || pol_delay_refused;
  assign local_write = write && in_local && !map_error;

  // Shadow and link registers
  cfg_t shadow_d;
  link_cfg_t link_shadow_d;
  logic [DATA_W-1:0] merged;

  always_comb begin
    shadow = shadow_q;
    if (!ki_written_q) begin
      shadow.tr.ki_shift = log2_n + 5'd4;
    end
    if (!kc_written_q) begin
      shadow.tr.kc_shift = log2_n + 5'd3;
    end
    if (!block_written_q) begin
      shadow.foe.block_log2 = 4'd11 - log2_n[3:0];
    end
  end

  always_comb begin
    shadow_d = shadow;
    link_shadow_d = link_shadow_q;
    merged = '0;
    if (local_write) begin
      unique case (word)
        REG_FORMAT: begin
          merged = merge(DATA_W'(shadow_q.format), pwdata_i, pstrb_i);
          shadow_d.format = format_e'(merged[2:0]);
        end
        REG_FRAME_LEN: begin
          merged = merge(DATA_W'(shadow_q.frame_len), pwdata_i, pstrb_i);
          shadow_d.frame_len = merged[FRAME_LEN_W-1:0];
        end
        REG_FE_DC_SHIFT: begin
          merged = merge(DATA_W'(shadow_q.fe.dc_shift), pwdata_i, pstrb_i);
          shadow_d.fe.dc_shift = merged[3:0];
        end
        REG_FE_SKEW_XI: begin
          merged = merge(DATA_W'($unsigned(shadow_q.fe.skew_xi)), pwdata_i, pstrb_i);
          shadow_d.fe.skew_xi = $signed(merged[7:0]);
        end
        REG_FE_SKEW_XQ: begin
          merged = merge(DATA_W'($unsigned(shadow_q.fe.skew_xq)), pwdata_i, pstrb_i);
          shadow_d.fe.skew_xq = $signed(merged[7:0]);
        end
        REG_FE_SKEW_YI: begin
          merged = merge(DATA_W'($unsigned(shadow_q.fe.skew_yi)), pwdata_i, pstrb_i);
          shadow_d.fe.skew_yi = $signed(merged[7:0]);
        end
        REG_FE_SKEW_YQ: begin
          merged = merge(DATA_W'($unsigned(shadow_q.fe.skew_yq)), pwdata_i, pstrb_i);
          shadow_d.fe.skew_yq = $signed(merged[7:0]);
        end
        REG_FE_AGC_TARGET: begin
          merged = merge(DATA_W'(shadow_q.fe.agc_target), pwdata_i, pstrb_i);
          shadow_d.fe.agc_target = merged[15:0];
        end
        REG_FE_AGC_SHIFT: begin
          merged = merge(DATA_W'(shadow_q.fe.agc_shift), pwdata_i, pstrb_i);
          shadow_d.fe.agc_shift = merged[3:0];
        end
        REG_FE_LOS_THRESHOLD: begin
          merged = merge(DATA_W'(shadow_q.fe.los_threshold), pwdata_i, pstrb_i);
          shadow_d.fe.los_threshold = merged[15:0];
        end
        REG_FE_LOS_HOLD: begin
          merged = merge(DATA_W'(shadow_q.fe.los_hold), pwdata_i, pstrb_i);
          shadow_d.fe.los_hold = merged[15:0];
        end
        REG_TR_KP_SHIFT: begin
          merged = merge(DATA_W'(shadow_q.tr.kp_shift), pwdata_i, pstrb_i);
          shadow_d.tr.kp_shift = merged[4:0];
        end
        REG_TR_KI_SHIFT: begin
          merged = merge(DATA_W'(shadow.tr.ki_shift), pwdata_i, pstrb_i);
          shadow_d.tr.ki_shift = merged[4:0];
        end
        REG_TR_KC_SHIFT: begin
          merged = merge(DATA_W'(shadow.tr.kc_shift), pwdata_i, pstrb_i);
          shadow_d.tr.kc_shift = merged[4:0];
        end
        REG_TR_PRESET_ENABLE: begin
          merged = merge(DATA_W'(shadow_q.tr.preset_enable), pwdata_i, pstrb_i);
          shadow_d.tr.preset_enable = merged[0];
        end
        REG_EQ_MU_SHIFT: begin
          merged = merge(DATA_W'(shadow_q.eq.mu_shift), pwdata_i, pstrb_i);
          shadow_d.eq.mu_shift = merged[3:0];
        end
        REG_EQ_BLOCK_LOG2: begin
          merged = merge(DATA_W'(shadow_q.eq.block_log2), pwdata_i, pstrb_i);
          shadow_d.eq.block_log2 = merged[3:0];
        end
        REG_EQ_RADIUS: begin
          merged = merge(DATA_W'(shadow_q.eq.radius), pwdata_i, pstrb_i);
          shadow_d.eq.radius = merged[15:0];
        end
        REG_EQ_CONVERGE_THRESHOLD: begin
          merged = merge(DATA_W'(shadow_q.eq.converge_threshold), pwdata_i, pstrb_i);
          shadow_d.eq.converge_threshold = merged[15:0];
        end
        REG_PAL_PPM_HOLD: begin
          merged = merge(DATA_W'(shadow_q.pal.ppm_hold), pwdata_i, pstrb_i);
          shadow_d.pal.ppm_hold = merged[15:0];
        end
        REG_FOE_BLOCK_LOG2: begin
          merged = merge(DATA_W'(shadow.foe.block_log2), pwdata_i, pstrb_i);
          shadow_d.foe.block_log2 = merged[3:0];
        end
        REG_FOE_LO_ENABLE: begin
          merged = merge(DATA_W'(shadow_q.foe.lo_enable), pwdata_i, pstrb_i);
          shadow_d.foe.lo_enable = merged[0];
        end
        REG_FOE_LO_SHIFT: begin
          merged = merge(DATA_W'(shadow_q.foe.lo_shift), pwdata_i, pstrb_i);
          shadow_d.foe.lo_shift = merged[3:0];
        end
        REG_FOE_LO_SLEW: begin
          merged = merge(DATA_W'(shadow_q.foe.lo_slew), pwdata_i, pstrb_i);
          shadow_d.foe.lo_slew = merged[15:0];
        end
        REG_CPE_WINDOW: begin
          merged = merge(DATA_W'(shadow_q.cpe.window), pwdata_i, pstrb_i);
          shadow_d.cpe.window = merged[8:0];
        end
        REG_CPE_WINDOW_FINE: begin
          merged = merge(DATA_W'(shadow_q.cpe.window_fine), pwdata_i, pstrb_i);
          shadow_d.cpe.window_fine = merged[8:0];
        end
        REG_CPE_SLIP_THRESHOLD: begin
          merged = merge(DATA_W'(shadow_q.cpe.slip_threshold), pwdata_i, pstrb_i);
          shadow_d.cpe.slip_threshold = merged[15:0];
        end
        REG_LINK_POL_DELAY: begin
          merged = pol_delay_word;
          if (pol_delay_legal) begin
            link_shadow_d.pol_delay = merged[DELAY_W-1:0];
          end
        end
        REG_LINK_REPORT_DELAY: begin
          merged = merge(DATA_W'(link_shadow_q.report_delay), pwdata_i, pstrb_i);
          link_shadow_d.report_delay = merged[15:0];
        end
        REG_LINK_FLIP_TIMEOUT: begin
          merged = merge(DATA_W'(link_shadow_q.flip_timeout), pwdata_i, pstrb_i);
          link_shadow_d.flip_timeout = merged[23:0];
        end
        default: begin
        end
      endcase
    end
  end

  // Commands, highest priority first
  ctl_cmd_t cmd_d;
  logic ctrl_write;

  assign ctrl_write = local_write && (word == REG_CTRL) && pstrb_i[0];

  always_comb begin
    cmd_d = '0;
    cmd_d.arm_frame = arm_frame_q;
    if (ctrl_write) begin
      if (pwdata_i[3]) begin
        cmd_d.soft_restart = 1'b1;
      end else if (pwdata_i[2]) begin
        cmd_d.load_now = 1'b1;
      end else if (pwdata_i[1]) begin
        cmd_d.disarm = 1'b1;
      end else if (pwdata_i[0]) begin
        cmd_d.arm = 1'b1;
      end
    end
  end

  // Interrupt causes
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_d;

  assign irq_event = {
    ctl_status_i.track_lost && !track_lost_q,
    ctl_status_i.overrun,
    ctl_status_i.assign_flip,
    ctl_status_i.report_mismatch,
    ctl_status_i.los && !los_q,
    !ctl_status_i.link_up && link_up_q,
    ctl_status_i.link_up && !link_up_q,
    ctl_status_i.load_done,
    ctl_status_i.commit_done,
    ctl_status_i.committed,
    ctl_status_i.arm_cancelled,
    ctl_status_i.arm_late,
    ctl_status_i.arm_refused
  };

  always_comb begin
    irq_clear = '0;
    irq_enable_d = irq_enable_q;
    if (local_write && (word == REG_IRQ_STATUS)) begin
      irq_clear = IRQ_W'(merge('0, pwdata_i, pstrb_i));
    end
    if (local_write && (word == REG_IRQ_ENABLE)) begin
      irq_enable_d = IRQ_W'(merge(DATA_W'(irq_enable_q), pwdata_i, pstrb_i));
    end
  end

  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;

  // Dispersion equalizer tables
  logic cdc_coef_access;
  logic cdc_index_write;
  logic [DATA_W-1:0] cdc_index_merged;
  logic cdc_swap;
  logic cdc_done_clear;
  logic cdc_coef_read;
  logic [DATA_W-1:0] cdc_coef_word;

  assign cdc_coef_access = access && in_local && (word == REG_CDC_COEF);
  assign cdc_index_write = local_write && (word == REG_CDC_INDEX);
  assign cdc_index_merged = merge(DATA_W'({cdc_standby, cdc_index}), pwdata_i, pstrb_i);
  assign cdc_swap = local_write && (word == REG_CDC_CTRL) && pstrb_i[0] && pwdata_i[0];
  assign cdc_done_clear = local_write && (word == REG_CDC_STATUS) && pstrb_i[0] && pwdata_i[1];

  // Table write and swap decoded a clock ahead, for cdc's port
  logic table_write_q;
  logic table_swap_q;
  logic table_write_ahead;
  logic table_swap_ahead;

  always_ff @(posedge clk_i) begin
    table_write_q <= pwrite_i && in_local && (word == REG_CDC_COEF);
    table_swap_q  <= pwrite_i && in_local && !map_error && (word == REG_CDC_CTRL) && pstrb_i[0]
                  && pwdata_i[0];
  end

  assign table_write_ahead = access_ahead && table_write_q;
  assign table_swap_ahead  = access_ahead && table_swap_q;

  tdr_csr_cdc u_cdc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .access_i     (cdc_coef_access),
      .write_i      (pwrite_i),
      .wdata_i      (pwdata_i),
      .strobe_i     (pstrb_i),
      .index_write_i(cdc_index_write),
      .index_i      (cdc_index_merged[CDC_INDEX_W-1:0]),
      .standby_i    (cdc_index_merged[CDC_INDEX_W]),
      .swap_i       (table_swap_ahead),
      .write_ahead_i(table_write_ahead),
      .done_clear_i (cdc_done_clear),
      .index_o      (cdc_index),
      .standby_o    (cdc_standby),
      .swap_done_o  (cdc_swap_done),
      .swap_count_o (cdc_swap_count),
      .coef_read_o  (cdc_coef_read),
      .coef_word_o  (cdc_coef_word),
      .req_o        (cdc_req_o),
      .coef_i       (cdc_coef_i),
      .stat_i       (cdc_stat_i)
  );

  // Register updates
  logic [DATA_W-1:0] rdata_q;
  logic error_q;
  logic monitor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      rdata_q <= '0;
      error_q <= 1'b0;
      monitor_q <= 1'b0;
      shadow_q <= SHADOW_RESET;
      ki_written_q <= 1'b0;
      kc_written_q <= 1'b0;
      block_written_q <= 1'b0;
      link_shadow_q <= LINK_RESET;
      link_active_q <= LINK_RESET;
      arm_frame_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      cmd_q <= '0;
      link_up_q <= 1'b0;
      los_q <= 1'b0;
      track_lost_q <= 1'b0;
    end else begin
      second_q <= access;
      if (access) begin
        rdata_q   <= (in_local && !local_error && !pwrite_i) ? read_value : '0;
        error_q   <= !in_monitor && (!in_local || local_error);
        monitor_q <= in_monitor;
      end
      shadow_q <= shadow_d;
      if (local_write && (word == REG_TR_KI_SHIFT)) begin
        ki_written_q <= 1'b1;
      end
      if (local_write && (word == REG_TR_KC_SHIFT)) begin
        kc_written_q <= 1'b1;
      end
      if (local_write && (word == REG_FOE_BLOCK_LOG2)) begin
        block_written_q <= 1'b1;
      end
      link_shadow_q <= link_shadow_d;
      if (ctl_status_i.acq == ACQ_RESET) begin
        link_active_q <= link_shadow_q;
      end
      if (local_write && (word == REG_ARM_FRAME)) begin
        arm_frame_q <= FRAME_NUM_W'(merge(DATA_W'(arm_frame_q), pwdata_i, pstrb_i));
      end
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
      cmd_q <= cmd_d;
      link_up_q <= ctl_status_i.link_up;
      los_q <= ctl_status_i.los;
      track_lost_q <= ctl_status_i.track_lost;
    end
  end

  // Monitor regions are answered by mon in the second clock. mon also sees the
  // soft restart in the clock ctl does, to end a running capture.
  logic monitor_read_q;
  logic monitor_write_q;

  always_ff @(posedge clk_i) begin
    monitor_read_q  <= in_monitor && !pwrite_i;
    monitor_write_q <= in_monitor && pwrite_i;
  end

  always_comb begin
    mon_req_o = '0;
    mon_req_o.restart = cmd_q.soft_restart;
    mon_req_o.addr = paddr_i;
    mon_req_o.wdata = pwdata_i;
    mon_req_o.strb = pstrb_i;
    if (access_ahead) begin
      mon_req_o.read  = monitor_read_q;
      mon_req_o.write = monitor_write_q;
    end
  end

  assign pready_o = second_q;
  always_comb begin
    if (!second_q) begin
      prdata_o = '0;
    end else if (monitor_q) begin
      prdata_o = mon_rsp_i.rdata;
    end else if (cdc_coef_read) begin
      prdata_o = cdc_coef_word;
    end else begin
      prdata_o = rdata_q;
    end
  end

  assign pslverr_o = second_q && (monitor_q ? mon_rsp_i.error : error_q);

  assign shadow_o = shadow;
  assign link_o = link_active_q;
  assign cmd_o = cmd_q;
  assign irq_o = irq_q;

  // Status fields that software reads elsewhere
  logic unused_csr;
  assign unused_csr = ^{pprot_i, ctl_status_i.arm_accepted, ctl_status_i.report, merged};

  // The early decodes match the bus
  `TDR_ASSERT(access_ahead_right, access_ahead == access, clk_i, rst_ni)
  `TDR_ASSERT(swap_ahead_right, table_swap_ahead == cdc_swap, clk_i, rst_ni)
  `TDR_ASSERT(write_ahead_right, table_write_ahead == (cdc_coef_access && pwrite_i), clk_i, rst_ni)
  `TDR_ASSERT(monitor_ahead_right,
              (access_ahead && (monitor_read_q || monitor_write_q)) == (access && in_monitor),
              clk_i, rst_ni)

  // APB4 protocol
  `TDR_ASSERT(enable_needs_select, penable_i |-> psel_i, clk_i, rst_ni)
  `TDR_ASSERT(stable_in_access,
              (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable(paddr_i)
              && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i)), clk_i, rst_ni)
  `TDR_ASSERT(ready_in_access, pready_o |-> (psel_i && penable_i), clk_i, rst_ni)
  `TDR_ASSERT(one_wait_state, pready_o |-> $past(psel_i && penable_i && !pready_o), clk_i, rst_ni)
  `TDR_ASSERT(monitor_answers, (mon_req_o.read || mon_req_o.write) |=> mon_rsp_i.ready, clk_i,
              rst_ni)
  `TDR_ASSERT(one_command, $onehot0({cmd_o.arm, cmd_o.disarm, cmd_o.load_now, cmd_o.soft_restart}),
              clk_i, rst_ni)
  `TDR_ASSERT(irq_is_status, irq_o == |(irq_status_q & irq_enable_q), clk_i, rst_ni)

  // Only a legal polarization delay reaches the units
  logic pol_delay_in_range;

  assign pol_delay_in_range = (link_shadow_q.pol_delay == '0)
                           || ((link_shadow_q.pol_delay >= DELAY_W'(MIN_POL_DELAY))
                               && (link_shadow_q.pol_delay <= DELAY_W'(MAX_POL_DELAY)));

  `TDR_ASSERT(pol_delay_legal_only, pol_delay_in_range, clk_i, rst_ni)

  // Transfers never overlap, so a table access never meets a pending swap
  `TDR_ASSERT(cdc_swap_accepted, cdc_req_o.swap |-> !cdc_stat_i.swap_pending, clk_i, rst_ni)
  `TDR_ASSERT(cdc_write_not_pending, cdc_req_o.write |-> !cdc_stat_i.swap_pending, clk_i, rst_ni)
  `TDR_ASSERT(cdc_write_second_clock, cdc_req_o.write |-> (second_q && pwrite_i), clk_i, rst_ni)
  `TDR_ASSERT(cdc_read_second_clock, cdc_coef_read |-> (second_q && !pwrite_i), clk_i, rst_ni)

  `TDR_ASSERT_KNOWN(ready_known, pready_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(error_known, pslverr_o, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_ni)

endmodule
