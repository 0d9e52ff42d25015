// Monitors: event counters, EVM windows, unit readouts, tap readback and the
// capture
//
// Unit status is registered once on entry, and the counters and EVM
// accumulators work from those copies. csr reaches the registers here through
// mon_req_t, and every request is answered in the next clock from a
// registered read mux, except a capture data read, which is answered from the
// capture RAM's output. The capture itself is in tdr_mon_capture.
module tdr_mon
  import tdr_pkg::*;
  import tdr_ctl_pkg::*;
#(
    parameter int SYM_PER_CLK = 8
) (
    input  logic                          clk_i,
    // The assertions' disable iff reads the reset as data, which is harmless
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sym_t        [SYM_PER_CLK-1:0] eq_x_i,
    input  sym_t        [SYM_PER_CLK-1:0] eq_y_i,
    input  side_t                         eq_side_i,
    input  sym_t        [SYM_PER_CLK-1:0] cpe_x_i,
    input  sym_t        [SYM_PER_CLK-1:0] cpe_y_i,
    input  side_t                         cpe_side_i,
    input  side_t                         det_side_i,
    input  evm_t                          evm_i,
    input  fe_stat_t                      fe_stat_i,
    input  cdc_stat_t                     cdc_stat_i,
    input  tr_stat_t                      tr_stat_i,
    input  eq_stat_t                      eq_stat_i,
    input  pal_stat_t                     pal_stat_i,
    input  foe_stat_t                     foe_stat_i,
    input  cpe_stat_t                     cpe_stat_i,
    input  dif_stat_t                     dif_stat_i,
    input  ctl_status_t                   ctl_status_i,
    input  logic        [    COUNT_W-1:0] sym_count_i,
    input  tap_set_t                      taps_i,
    output logic                          snapshot_o,
    input  mon_req_t                      req_i,
    output mon_rsp_t                      rsp_o
);

  `include "tdr_assert.svh"

  localparam int DATA_W = APB_DATA_W;
  localparam int STRB_W = APB_DATA_W / 8;
  localparam int COUNTERS = 17;
  localparam int COUNTER_W = 32;
  localparam int EVM_W = 48;
  localparam int EVM_BEATS_W = 16;
  localparam int TAP_WORDS = FILTERS * TAPS;
  localparam int TAP_INDEX_W = $clog2(TAP_WORDS);

  localparam logic [APB_ADDR_W-1:0] COUNTER_BASE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] CNT_CLEAR = 16'h04FC;
  localparam logic [APB_ADDR_W-1:0] TAP_BASE = 16'h0600;
  localparam logic [APB_ADDR_W-1:0] TAP_END = 16'h0600 + APB_ADDR_W'(4 * TAP_WORDS);
  localparam logic [APB_ADDR_W-1:0] CAPTURE_DATA_BASE = 16'h8000;
  localparam logic [APB_ADDR_W-1:0] CAPTURE_DATA_END = 16'hC000;
  localparam int CAPTURE_WORD_INDEX_W = $clog2(CAPTURE_SYMBOLS);
  localparam logic [CAPTURE_SHIFT_W-1:0] CAPTURE_SHIFT_RESET = CAPTURE_SHIFT_W'(2);

  typedef enum logic [APB_ADDR_W-1:0] {
    REG_EVM_CTRL          = 16'h0500,
    REG_EVM_BEATS         = 16'h0504,
    REG_EVM_SEQ           = 16'h0508,
    REG_EVM_ERROR_X_LO    = 16'h0510,
    REG_EVM_ERROR_X_HI    = 16'h0514,
    REG_EVM_REF_X_LO      = 16'h0518,
    REG_EVM_REF_X_HI      = 16'h051C,
    REG_EVM_ERROR_Y_LO    = 16'h0520,
    REG_EVM_ERROR_Y_HI    = 16'h0524,
    REG_EVM_REF_Y_LO      = 16'h0528,
    REG_EVM_REF_Y_HI      = 16'h052C,
    REG_FREQ              = 16'h0540,
    REG_SYNTH_WORD        = 16'h0544,
    REG_TIMING_ERROR      = 16'h0548,
    REG_FE_POWER          = 16'h054C,
    REG_FE_GAIN_XI        = 16'h0550,
    REG_FE_GAIN_YI        = 16'h0554,
    REG_UNIT_STATUS       = 16'h0558,
    REG_SYM_COUNT_LO      = 16'h0560,
    REG_SYM_COUNT_HI      = 16'h0564,
    REG_FE_GAIN_XQ        = 16'h0568,
    REG_FE_GAIN_YQ        = 16'h056C,
    REG_TR_PHASE          = 16'h0570,
    REG_TR_PHASE_INDEX_LO = 16'h0574,
    REG_TR_PHASE_INDEX_HI = 16'h0578,
    REG_TR_LOCK_INDEX_LO  = 16'h0580,
    REG_TR_LOCK_INDEX_HI  = 16'h0584,
    REG_TAP_CTRL          = 16'h06F0,
    REG_TAP_STATUS        = 16'h06F4,
    REG_CAPTURE_CTRL      = 16'h0700,
    REG_CAPTURE_CONFIG    = 16'h0704,
    REG_CAPTURE_INDEX_LO  = 16'h0708,
    REG_CAPTURE_INDEX_HI  = 16'h070C,
    REG_CAPTURE_STATUS    = 16'h0710
  } reg_e;

  typedef struct packed {
    logic [EVM_W-1:0] error_x;
    logic [EVM_W-1:0] ref_x;
    logic [EVM_W-1:0] error_y;
    logic [EVM_W-1:0] ref_y;
  } evm_sum_t;

  function automatic logic [DATA_W-1:0] merge(
      logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] write_value, logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] result;
    for (int b = 0; b < STRB_W; b++) begin
      result[8*b+:8] = strobe[b] ? write_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Request decode
  reg_e address;
  logic access;
  logic in_counters;
  logic in_taps;
  logic in_capture_data;
  localparam int COUNTER_INDEX_W = $clog2(COUNTERS);

  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic [TAP_INDEX_W-1:0] tap_index;
  logic [APB_ADDR_W-1:0] tap_offset;

  // The two low address bits are ignored
  assign address = reg_e'({req_i.addr[APB_ADDR_W-1:2], 2'b00});
  assign access = req_i.read || req_i.write;
  assign in_counters = (address >= COUNTER_BASE)
                    && (address < COUNTER_BASE + APB_ADDR_W'(4 * COUNTERS));
  assign in_taps = (address >= TAP_BASE) && (address < TAP_END);
  assign in_capture_data = (address >= CAPTURE_DATA_BASE) && (address < CAPTURE_DATA_END);
  assign counter_index = address[2+:COUNTER_INDEX_W];
  assign tap_offset = address - TAP_BASE;
  assign tap_index = tap_offset[2+:TAP_INDEX_W];

  // Writes act one clock after the request, from a registered copy, to keep
  // the bus decode off the counter and accumulator paths
  logic write_q;
  reg_e write_address_q;
  logic [DATA_W-1:0] write_data_q;
  logic [STRB_W-1:0] write_strobe_q;
  logic clear_write;
  logic evm_ctrl_write;
  logic evm_beats_write;
  logic snapshot_write;
  logic capture_arm;
  logic capture_cancel;
  logic capture_config_write;
  logic capture_index_low_write;
  logic capture_index_high_write;

  assign clear_write = write_q && (write_address_q == CNT_CLEAR) && write_strobe_q[0]
                    && write_data_q[0];
  assign evm_ctrl_write = write_q && (write_address_q == REG_EVM_CTRL) && write_strobe_q[0];
  assign evm_beats_write = write_q && (write_address_q == REG_EVM_BEATS);
  assign snapshot_write = write_q && (write_address_q == REG_TAP_CTRL) && write_strobe_q[0]
                       && write_data_q[0];
  assign capture_arm = write_q && (write_address_q == REG_CAPTURE_CTRL) && write_strobe_q[0]
                    && write_data_q[0];
  assign capture_cancel = write_q && (write_address_q == REG_CAPTURE_CTRL) && write_strobe_q[0]
                       && write_data_q[1];
  assign capture_config_write = write_q && (write_address_q == REG_CAPTURE_CONFIG);
  assign capture_index_low_write = write_q && (write_address_q == REG_CAPTURE_INDEX_LO);
  assign capture_index_high_write = write_q && (write_address_q == REG_CAPTURE_INDEX_HI);

  // Status copies
  logic [COUNTERS-1:0] event_q;
  logic det_valid_q;
  evm_t evm_q;
  fe_stat_t fe_stat_q;
  tr_stat_t tr_stat_q;
  logic signed [FREQ_W-1:0] freq_q;
  logic [5:0] unit_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      det_valid_q <= 1'b0;
      evm_q <= '0;
      fe_stat_q <= '0;
      tr_stat_q <= '0;
      freq_q <= '0;
      unit_status_q <= '0;
    end else begin
      event_q <= {
        cdc_stat_i.saturated,
        ctl_status_i.committed,
        ctl_status_i.arm_cancelled,
        ctl_status_i.arm_late,
        ctl_status_i.arm_refused,
        ctl_status_i.assign_flip,
        ctl_status_i.report_mismatch,
        ctl_status_i.report,
        dif_stat_i.erased,
        dif_stat_i.overrun,
        pal_stat_i.lead_swap,
        pal_stat_i.ppm_fix,
        eq_stat_i.singular,
        cpe_stat_i.slip_y,
        cpe_stat_i.slip_x,
        tr_stat_i.slip_insert,
        tr_stat_i.slip_drop
      };
      det_valid_q <= det_side_i.valid;
      evm_q <= evm_i;
      fe_stat_q <= fe_stat_i;
      tr_stat_q <= tr_stat_i;
      freq_q <= foe_stat_i.freq;
      unit_status_q <= {
        tr_stat_i.track_lost,
        cpe_stat_i.locked,
        foe_stat_i.locked,
        eq_stat_i.converged,
        tr_stat_i.locked,
        fe_stat_i.los
      };
    end
  end

  // Event counters, saturating
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else if (clear_write) begin
      counter_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (event_q[i] && (counter_q[i] != '1)) begin
          counter_q[i] <= counter_q[i] + COUNTER_W'(1);
        end
      end
    end
  end

  // EVM windows
  logic evm_hold_q;
  logic [EVM_BEATS_W-1:0] evm_beats_q;
  logic [EVM_BEATS_W-1:0] evm_count_q;
  logic [DATA_W-1:0] evm_seq_q;
  evm_sum_t evm_acc_q;
  evm_sum_t evm_result_q;
  evm_sum_t evm_next;
  logic evm_take;
  logic evm_window_end;

  assign evm_take = det_valid_q && (evm_beats_q != '0);
  assign evm_window_end = evm_take && (evm_count_q == evm_beats_q - EVM_BEATS_W'(1));

  always_comb begin
    evm_next.error_x = evm_acc_q.error_x + EVM_W'(evm_q.error_x);
    evm_next.ref_x   = evm_acc_q.ref_x + EVM_W'(evm_q.ref_x);
    evm_next.error_y = evm_acc_q.error_y + EVM_W'(evm_q.error_y);
    evm_next.ref_y   = evm_acc_q.ref_y + EVM_W'(evm_q.ref_y);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evm_hold_q <= 1'b0;
      evm_beats_q <= EVM_BEATS_W'(1024);
      evm_count_q <= '0;
      evm_seq_q <= '0;
      evm_acc_q <= '0;
      evm_result_q <= '0;
    end else begin
      if (evm_ctrl_write) begin
        evm_hold_q <= write_data_q[0];
      end
      if (evm_beats_write) begin
        evm_beats_q <= EVM_BEATS_W'(merge(DATA_W'(evm_beats_q), write_data_q, write_strobe_q));
        evm_count_q <= '0;
        evm_acc_q   <= '0;
      end else if (evm_window_end) begin
        evm_count_q <= '0;
        evm_acc_q   <= '0;
        if (!evm_hold_q) begin
          evm_result_q <= evm_next;
          evm_seq_q <= evm_seq_q + DATA_W'(1);
        end
      end else if (evm_take) begin
        evm_count_q <= evm_count_q + EVM_BEATS_W'(1);
        evm_acc_q   <= evm_next;
      end
    end
  end

  // Tap snapshot handshake with eq
  logic snapshot_q;
  logic tap_busy_q;
  logic tap_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= 1'b0;
      tap_busy_q <= 1'b0;
      tap_done_q <= 1'b0;
    end else begin
      snapshot_q <= snapshot_write && !tap_busy_q;
      if (snapshot_write && !tap_busy_q) begin
        tap_busy_q <= 1'b1;
        tap_done_q <= 1'b0;
      end else if (tap_busy_q && eq_stat_i.snapshot_done) begin
        tap_busy_q <= 1'b0;
        tap_done_q <= 1'b1;
      end
    end
  end

  assign snapshot_o = snapshot_q;

  // Timing lock index, taken at each rise of the lock flag
  logic locked_before_q;
  logic [COUNT_W-1:0] lock_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_before_q <= 1'b0;
      lock_index_q <= '0;
    end else begin
      locked_before_q <= tr_stat_q.locked;
      if (req_i.restart) begin
        lock_index_q <= '0;
      end else if (tr_stat_q.locked && !locked_before_q) begin
        lock_index_q <= sym_count_i;
      end
    end
  end

  // Capture settings
  logic capture_source_q;
  logic [CAPTURE_SHIFT_W-1:0] capture_shift_q;
  logic [COUNT_W-1:0] capture_index_q;
  logic [DATA_W-1:0] capture_config_word;
  logic [DATA_W-1:0] capture_config_merged;
  logic [DATA_W-1:0] capture_high_merged;

  assign capture_config_word = DATA_W'({capture_shift_q, 3'b000, capture_source_q});
  assign capture_config_merged = merge(capture_config_word, write_data_q, write_strobe_q);
  assign capture_high_merged = merge(
      DATA_W'(capture_index_q[COUNT_W-1:DATA_W]), write_data_q, write_strobe_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_source_q <= 1'b0;
      capture_shift_q  <= CAPTURE_SHIFT_RESET;
      capture_index_q  <= '0;
    end else begin
      if (capture_config_write) begin
        capture_source_q <= capture_config_merged[0];
        capture_shift_q  <= capture_config_merged[4+:CAPTURE_SHIFT_W];
      end
      if (capture_index_low_write) begin
        capture_index_q[DATA_W-1:0] <=
            merge(capture_index_q[DATA_W-1:0], write_data_q, write_strobe_q);
      end
      if (capture_index_high_write) begin
        capture_index_q[COUNT_W-1:DATA_W] <= capture_high_merged[COUNT_W-DATA_W-1:0];
      end
    end
  end

  // Capture
  logic [1:0] capture_state;
  logic capture_refused;
  logic capture_cancelled;
  logic capture_readable;
  logic capture_read;
  logic capture_read_q;
  logic [CAPTURE_WORD_W-1:0] capture_data;

  assign capture_read = req_i.read && in_capture_data && capture_readable;

  tdr_mon_capture #(
      .SYM_PER_CLK(SYM_PER_CLK)
  ) u_capture (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .eq_x_i     (eq_x_i),
      .eq_y_i     (eq_y_i),
      .eq_valid_i (eq_side_i.valid),
      .cpe_x_i    (cpe_x_i),
      .cpe_y_i    (cpe_y_i),
      .cpe_valid_i(cpe_side_i.valid),
      .arm_i      (capture_arm),
      .cancel_i   (capture_cancel || req_i.restart),
      .source_i   (capture_source_q),
      .shift_i    (capture_shift_q),
      .index_i    (capture_index_q),
      .state_o    (capture_state),
      .refused_o  (capture_refused),
      .cancelled_o(capture_cancelled),
      .readable_o (capture_readable),
      .read_i     (capture_read),
      .read_word_i(address[2+:CAPTURE_WORD_INDEX_W]),
      .read_data_o(capture_data)
  );

  // Read mux
  // Padded to a power of two so that every index reads a defined word
  tap_t [(1 << TAP_INDEX_W)-1:0] tap_words;
  logic [DATA_W-1:0] read_value;
  logic mapped;
  logic read_only;
  logic [15:0] sym_count_high_q;
  logic [COUNT_W-1:0] phase_index_q;

  always_comb begin
    tap_words = '0;
    tap_words[TAP_WORDS-1:0] = taps_i;
  end

  // Counters padded to a power of two, so every index reads a defined word
  logic [(1<<COUNTER_INDEX_W)-1:0][COUNTER_W-1:0] counter_words;

  always_comb begin
    counter_words = '0;
    counter_words[COUNTERS-1:0] = counter_q;
  end

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    read_only = 1'b1;
    if (in_counters) begin
      read_value = counter_words[counter_index];
    end else if (in_taps) begin
      read_value = {tap_words[tap_index].im, tap_words[tap_index].re};
    end else if (in_capture_data) begin
      read_value = '0;
    end else if (address == CNT_CLEAR) begin
      read_only = 1'b0;
    end else begin
      unique case (address)
        REG_EVM_CTRL: begin
          read_value = DATA_W'(evm_hold_q);
          read_only  = 1'b0;
        end
        REG_EVM_BEATS: begin
          read_value = DATA_W'(evm_beats_q);
          read_only  = 1'b0;
        end
        REG_EVM_SEQ: read_value = evm_seq_q;
        REG_EVM_ERROR_X_LO: read_value = evm_result_q.error_x[DATA_W-1:0];
        REG_EVM_ERROR_X_HI: read_value = DATA_W'(evm_result_q.error_x[EVM_W-1:DATA_W]);
        REG_EVM_REF_X_LO: read_value = evm_result_q.ref_x[DATA_W-1:0];
        REG_EVM_REF_X_HI: read_value = DATA_W'(evm_result_q.ref_x[EVM_W-1:DATA_W]);
        REG_EVM_ERROR_Y_LO: read_value = evm_result_q.error_y[DATA_W-1:0];
        REG_EVM_ERROR_Y_HI: read_value = DATA_W'(evm_result_q.error_y[EVM_W-1:DATA_W]);
        REG_EVM_REF_Y_LO: read_value = evm_result_q.ref_y[DATA_W-1:0];
        REG_EVM_REF_Y_HI: read_value = DATA_W'(evm_result_q.ref_y[EVM_W-1:DATA_W]);
        REG_FREQ: read_value = DATA_W'($signed(freq_q));
        REG_SYNTH_WORD: read_value = DATA_W'(tr_stat_q.synth_word);
        REG_TIMING_ERROR: read_value = DATA_W'($signed(tr_stat_q.timing_error));
        REG_FE_POWER: read_value = DATA_W'(fe_stat_q.power);
        REG_FE_GAIN_XI: read_value = DATA_W'(fe_stat_q.gain_xi);
        REG_FE_GAIN_YI: read_value = DATA_W'(fe_stat_q.gain_yi);
        REG_UNIT_STATUS: read_value = DATA_W'(unit_status_q);
        REG_SYM_COUNT_LO: read_value = sym_count_i[DATA_W-1:0];
        REG_SYM_COUNT_HI: read_value = DATA_W'(sym_count_high_q);
        REG_FE_GAIN_XQ: read_value = DATA_W'(fe_stat_q.gain_xq);
        REG_FE_GAIN_YQ: read_value = DATA_W'(fe_stat_q.gain_yq);
        REG_TR_PHASE: read_value = DATA_W'($signed(tr_stat_q.phase));
        REG_TR_PHASE_INDEX_LO: read_value = phase_index_q[DATA_W-1:0];
        REG_TR_PHASE_INDEX_HI: read_value = DATA_W'(phase_index_q[COUNT_W-1:DATA_W]);
        REG_TR_LOCK_INDEX_LO: read_value = lock_index_q[DATA_W-1:0];
        REG_TR_LOCK_INDEX_HI: read_value = DATA_W'(lock_index_q[COUNT_W-1:DATA_W]);
        REG_TAP_CTRL: read_only = 1'b0;
        REG_TAP_STATUS: read_value = DATA_W'({tap_busy_q, tap_done_q});
        REG_CAPTURE_CTRL: read_only = 1'b0;
        REG_CAPTURE_CONFIG: begin
          read_value = capture_config_word;
          read_only  = 1'b0;
        end
        REG_CAPTURE_INDEX_LO: begin
          read_value = capture_index_q[DATA_W-1:0];
          read_only  = 1'b0;
        end
        REG_CAPTURE_INDEX_HI: begin
          read_value = DATA_W'(capture_index_q[COUNT_W-1:DATA_W]);
          read_only  = 1'b0;
        end
        REG_CAPTURE_STATUS: begin
          read_value = DATA_W'({capture_cancelled, capture_refused, 2'b00, capture_state});
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // Response
  mon_rsp_t rsp_q;
  logic error;

  // A capture data read is refused until the capture is DONE
  assign error = !mapped || (req_i.write && read_only)
              || (req_i.read && in_capture_data && !capture_readable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      capture_read_q <= 1'b0;
      sym_count_high_q <= '0;
      phase_index_q <= '0;
      write_q <= 1'b0;
      write_address_q <= reg_e'('0);
      write_data_q <= '0;
      write_strobe_q <= '0;
    end else begin
      rsp_q.ready <= access;
      write_q <= req_i.write && !error;
      if (req_i.write) begin
        write_address_q <= address;
        write_data_q <= req_i.wdata;
        write_strobe_q <= req_i.strb;
      end
      rsp_q.error <= access && error;
      rsp_q.rdata <= (req_i.read && !error) ? read_value : '0;
      capture_read_q <= capture_read;
      if (req_i.read && (address == REG_SYM_COUNT_LO)) begin
        sym_count_high_q <= sym_count_i[COUNT_W-1:DATA_W];
      end
      if (req_i.read && (address == REG_TR_PHASE)) begin
        phase_index_q <= sym_count_i;
      end
    end
  end

  // The capture word comes straight from the RAM output, in the clock after
  // the read, so the bus answer has no extra register on that path
  always_comb begin
    rsp_o = rsp_q;
    if (capture_read_q) begin
      rsp_o.rdata = capture_data;
    end
  end

  // Status fields that other registers carry
  logic unused_status;
  assign unused_status = ^{eq_side_i, cpe_side_i, det_side_i, cpe_stat_i.pair_random, fe_stat_q.los, tr_stat_q.track_lost, tr_stat_q.slip_drop,
                           tr_stat_q.slip_insert, pal_stat_i.ppm_phase, ctl_status_i, cdc_stat_i.swap_pending,
                           cdc_stat_i.swap_done, tap_offset,
                           capture_config_merged, capture_high_merged};

  `TDR_ASSERT(one_request, !(req_i.read && req_i.write), clk_i, rst_ni)
  `TDR_ASSERT(answer_next_clock, access |=> rsp_o.ready, clk_i, rst_ni)
  `TDR_ASSERT(answer_only_requests, rsp_o.ready |-> $past(access), clk_i, rst_ni)
  `TDR_ASSERT(snapshot_one_at_a_time, snapshot_o |-> !$past(tap_busy_q), clk_i, rst_ni)
  // The saturation counter counts one per beat, a clock after cdc
  localparam int CDC_SATURATED = COUNTERS - 1;

  `TDR_ASSERT(
      cdc_saturated_counted,
      (event_q[CDC_SATURATED] && !clear_write && (counter_q[CDC_SATURATED] != '1)) |=> (counter_q[CDC_SATURATED] == $past
      (counter_q[CDC_SATURATED]) + COUNTER_W'(1)), clk_i, rst_ni)
  `TDR_ASSERT(window_in_range, (evm_beats_q != '0) |-> (evm_count_q < evm_beats_q), clk_i, rst_ni)

  `TDR_ASSERT(capture_answer_known, capture_read_q |-> !$isunknown(capture_data), clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(response_known, rsp_o.ready, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(snapshot_known, snapshot_o, clk_i, rst_ni)

endmodule
