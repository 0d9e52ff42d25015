// Monitors: event counters, EVM windows, unit readouts and tap readback
//
// Unit status is registered once on entry, and the counters and EVM
// accumulators work from those copies. csr reaches the registers here through
// mon_req_t, and every request is answered in the next clock from a
// registered read mux. The capture is not built, and its tap point inputs are
// left unused.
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
  localparam int COUNTERS = 16;
  localparam int COUNTER_W = 32;
  localparam int EVM_W = 48;
  localparam int EVM_BEATS_W = 16;
  localparam int TAP_WORDS = FILTERS * TAPS;
  localparam int TAP_INDEX_W = $clog2(TAP_WORDS);

  localparam logic [APB_ADDR_W-1:0] COUNTER_BASE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] CNT_CLEAR = 16'h04FC;
  localparam logic [APB_ADDR_W-1:0] TAP_BASE = 16'h0600;
  localparam logic [APB_ADDR_W-1:0] TAP_END = 16'h0600 + APB_ADDR_W'(4 * TAP_WORDS);

  typedef enum logic [APB_ADDR_W-1:0] {
    REG_EVM_CTRL       = 16'h0500,
    REG_EVM_BEATS      = 16'h0504,
    REG_EVM_SEQ        = 16'h0508,
    REG_EVM_ERROR_X_LO = 16'h0510,
    REG_EVM_ERROR_X_HI = 16'h0514,
    REG_EVM_REF_X_LO   = 16'h0518,
    REG_EVM_REF_X_HI   = 16'h051C,
    REG_EVM_ERROR_Y_LO = 16'h0520,
    REG_EVM_ERROR_Y_HI = 16'h0524,
    REG_EVM_REF_Y_LO   = 16'h0528,
    REG_EVM_REF_Y_HI   = 16'h052C,
    REG_FREQ           = 16'h0540,
    REG_SYNTH_WORD     = 16'h0544,
    REG_TIMING_ERROR   = 16'h0548,
    REG_FE_POWER       = 16'h054C,
    REG_FE_GAIN_X      = 16'h0550,
    REG_FE_GAIN_Y      = 16'h0554,
    REG_UNIT_STATUS    = 16'h0558,
    REG_SYM_COUNT_LO   = 16'h0560,
    REG_SYM_COUNT_HI   = 16'h0564,
    REG_TAP_CTRL       = 16'h06F0,
    REG_TAP_STATUS     = 16'h06F4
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
  logic [$clog2(COUNTERS)-1:0] counter_index;
  logic [TAP_INDEX_W-1:0] tap_index;
  logic [APB_ADDR_W-1:0] tap_offset;

  // The two low address bits are ignored
  assign address = reg_e'({req_i.addr[APB_ADDR_W-1:2], 2'b00});
  assign access = req_i.read || req_i.write;
  assign in_counters = (address >= COUNTER_BASE)
                    && (address < COUNTER_BASE + APB_ADDR_W'(4 * COUNTERS));
  assign in_taps = (address >= TAP_BASE) && (address < TAP_END);
  assign counter_index = address[2+:$clog2(COUNTERS)];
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

  assign clear_write = write_q && (write_address_q == CNT_CLEAR) && write_strobe_q[0]
                    && write_data_q[0];
  assign evm_ctrl_write = write_q && (write_address_q == REG_EVM_CTRL) && write_strobe_q[0];
  assign evm_beats_write = write_q && (write_address_q == REG_EVM_BEATS);
  assign snapshot_write = write_q && (write_address_q == REG_TAP_CTRL) && write_strobe_q[0]
                       && write_data_q[0];

  // Status copies
  logic [COUNTERS-1:0] event_q;
  logic det_valid_q;
  evm_t evm_q;
  fe_stat_t fe_stat_q;
  tr_stat_t tr_stat_q;
  logic signed [FREQ_W-1:0] freq_q;
  logic [4:0] unit_status_q;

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
        cpe_stat_i.locked, foe_stat_i.locked, eq_stat_i.converged, tr_stat_i.locked, fe_stat_i.los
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

  // Read mux
  // Padded to a power of two so that every index reads a defined word
  tap_t [(1 << TAP_INDEX_W)-1:0] tap_words;
  logic [DATA_W-1:0] read_value;
  logic mapped;
  logic read_only;
  logic [15:0] sym_count_high_q;

  always_comb begin
    tap_words = '0;
    tap_words[TAP_WORDS-1:0] = taps_i;
  end

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    read_only = 1'b1;
    if (in_counters) begin
      read_value = counter_q[counter_index];
    end else if (in_taps) begin
      read_value = {tap_words[tap_index].im, tap_words[tap_index].re};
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
        REG_FE_GAIN_X: read_value = DATA_W'(fe_stat_q.gain_x);
        REG_FE_GAIN_Y: read_value = DATA_W'(fe_stat_q.gain_y);
        REG_UNIT_STATUS: read_value = DATA_W'(unit_status_q);
        REG_SYM_COUNT_LO: read_value = sym_count_i[DATA_W-1:0];
        REG_SYM_COUNT_HI: read_value = DATA_W'(sym_count_high_q);
        REG_TAP_CTRL: read_only = 1'b0;
        REG_TAP_STATUS: read_value = DATA_W'({tap_busy_q, tap_done_q});
        default: mapped = 1'b0;
      endcase
    end
  end

  // Response
  mon_rsp_t rsp_q;
  logic error;

  assign error = !mapped || (req_i.write && read_only);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      sym_count_high_q <= '0;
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
      if (req_i.read && (address == REG_SYM_COUNT_LO)) begin
        sym_count_high_q <= sym_count_i[COUNT_W-1:DATA_W];
      end
    end
  end

  assign rsp_o = rsp_q;

  // Inputs kept for the capture, which is not built
  logic unused_capture;
  assign unused_capture = ^{eq_x_i, eq_y_i, eq_side_i, cpe_x_i, cpe_y_i, cpe_side_i, det_side_i,
                            fe_stat_q.los, tr_stat_q.locked, tr_stat_q.slip_drop,
                            tr_stat_q.slip_insert, pal_stat_i.ppm_phase, ctl_status_i,
                            tap_offset};

  `TDR_ASSERT(one_request, !(req_i.read && req_i.write), clk_i, rst_ni)
  `TDR_ASSERT(answer_next_clock, access |=> rsp_o.ready, clk_i, rst_ni)
  `TDR_ASSERT(answer_only_requests, rsp_o.ready |-> $past(access), clk_i, rst_ni)
  `TDR_ASSERT(snapshot_one_at_a_time, snapshot_o |-> !$past(tap_busy_q), clk_i, rst_ni)
  `TDR_ASSERT(window_in_range, (evm_beats_q != '0) |-> (evm_count_q < evm_beats_q), clk_i, rst_ni)

  `TDR_ASSERT_KNOWN(response_known, rsp_o.ready, clk_i, rst_ni)
  `TDR_ASSERT_KNOWN(snapshot_known, snapshot_o, clk_i, rst_ni)

endmodule
