// Top-level testbench of tdr_top over the C link models and chain model

`include "tdr_assert.svh"

// Every testbench of the project has the top module tb, whatever its file name
/* verilator lint_off DECLFILENAME */
module tb;
  /* verilator lint_on DECLFILENAME */
  import tdr_pkg::*;

  parameter int SYM_PER_CLK = 8;

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * SYM_PER_CLK;
  localparam int LANE_BITS = 2 * MAX_SYM_PER_CLK * ADC_W;
  localparam int DATA_BITS = MAX_SYM_PER_CLK * AXIS_SYM_W;
  localparam longint SYM_L = longint'(SYM_PER_CLK);

  // User word fields
  localparam int USER_OVERRUN = 0;
  localparam int USER_NOT_LOCKED = 1;
  localparam int USER_SEARCH = 2;

  // Symbol word fields
  localparam int SYM_FRAME = 12;
  localparam int SYM_ERASED = 13;
  localparam int SYM_COMMIT = 14;
  localparam int SYM_SLIP = 15;

  // APB access codes of the register table
  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;

  // Clocks from rst_ni rising to the first clock out of the internal reset
  localparam int RESET_RELEASE = 2;

  // Forced slips: rate offset beyond the synthesizer range, and the longest wait
  localparam real SLIP_RATE_PPM = 2300.0;
  // The integrator follows a ramp of at most about 122 / N^2 ppm per symbol,
  // so the ramp slows down above N = 8 to keep the loop with it until the
  // synthesizer range
  localparam real SLIP_RAMP_PPM = 6.0 / (N * N) < 0.05 ? 6.0 / (N * N) : 0.05;
  localparam longint SLIP_TIMEOUT = 40000;

  // Error window of the slips test around each slip mark and the least
  // background span, in symbols, and the clocks that a run without slips
  // holds in place of each forced one
  localparam longint SLIP_WINDOW_BEFORE = 256;
  localparam longint SLIP_WINDOW_AFTER = 2048;
  localparam longint SLIP_QUIET_SYMBOLS = 40000;
  localparam int FORCE_HOLD = 9600;

  // Clocks from the ADC input to the output, and the longest wait for a soft
  // restart to reach the output
  localparam longint LATENCY = longint'(total_latency(SYM_PER_CLK));
  localparam longint RESTART_WAIT = 2 * LATENCY + 64;

  // Longest APB transfer outside reset, in clocks
  localparam int APB_TIMEOUT = 64;

  // Bit-error target of the specification
  localparam real BER_TARGET = 3.8e-3;

  typedef bit [LANE_BITS-1:0] lane_bits_t;
  typedef bit [DATA_BITS-1:0] data_bits_t;
  typedef logic [APB_DATA_W/8-1:0] strobe_t;

  // Link, framer and chain model
  import "DPI-C" function int tb_link_open(
    input int     sym_per_clk,
    input longint seed
  );
  import "DPI-C" function int tb_link_set(
    input string name,
    input real   value
  );
  import "DPI-C" function int tb_link_start();
  import "DPI-C" function int tb_link_arm(
    input int frame,
    input int format,
    input int frame_len
  );
  import "DPI-C" function void tb_model_reset(input int active);
  import "DPI-C" function void tb_link_adc(
    input  longint     cycle,
    input  int         synth_word,
    input  int         lo_word,
    input  int         frame_valid,
    input  int         frame_number,
    input  int         frame_lane,
    output lane_bits_t xi,
    output lane_bits_t xq,
    output lane_bits_t yi,
    output lane_bits_t yq
  );
  import "DPI-C" function int tb_link_output(
    input longint     cycle,
    input int         tvalid,
    input data_bits_t tdata,
    input int         tuser,
    input int         synth_word,
    input int         lo_word
  );
  import "DPI-C" function int tb_link_report(
    input  longint cycle,
    output int     frame,
    output int     lane
  );
  import "DPI-C" function int tb_link_slip_mark(
    input longint cycle,
    input int     drop
  );
  import "DPI-C" function void tb_link_reset_counts();
  import "DPI-C" function longint tb_link_error_index(
    input int     error,
    input longint first_cycle
  );
  import "DPI-C" function real tb_timing_error(
    input longint first_cycle,
    input longint position
  );
  import "DPI-C" function void tb_capture_restart();
  import "DPI-C" function int tb_capture_decide(
    input int format,
    input int word
  );
  import "DPI-C" function real tb_link_stat(input string name);

  // Register map
  import "DPI-C" function int tb_reg_count();
  import "DPI-C" function int tb_reg_addr(input string name);
  import "DPI-C" function int tb_reg_find(input string name);
  import "DPI-C" function int tb_header_count();
  import "DPI-C" function void tb_header_row(
    input  int    row,
    output string name,
    output int    addr,
    output int    access,
    output int    reset,
    output int    mask
  );
  import "DPI-C" function void tb_reg_row(
    input  int    row,
    output string name,
    output int    addr,
    output int    access,
    output int    reset,
    output int    mask,
    output int    is_volatile
  );
  import "DPI-C" function int tb_reg_error(
    input int write,
    input int addr
  );
  import "DPI-C" function longint tb_reg_expect(input int addr);
  import "DPI-C" function int tb_reg_write(
    input int addr,
    input int data,
    input int strobe
  );
  import "DPI-C" function longint tb_reg_first(
    input int write,
    input int addr,
    input int data,
    input int strobe
  );
  import "DPI-C" function void tb_reg_read_done(input int addr);
  import "DPI-C" function int tb_reg_plain(input int row);

  // DUT ports
  bit clk;
  logic rst_n;
  adc_t [SAMPLES-1:0] adc_xi;
  adc_t [SAMPLES-1:0] adc_xq;
  adc_t [SAMPLES-1:0] adc_yi;
  adc_t [SAMPLES-1:0] adc_yq;
  logic m_axis_tvalid;
  logic [N*AXIS_SYM_W-1:0] m_axis_tdata;
  logic [AXIS_USER_W-1:0] m_axis_tuser;
  logic frame_valid;
  logic [FRAME_NUM_W-1:0] frame_number;
  lane_t frame_lane;
  logic [SYNTH_W-1:0] synth_freq;
  logic signed [LO_W-1:0] lo_offset;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // The synthesized netlist has no parameters
`ifdef TDR_NETLIST
  tdr_top dut (
`else
  tdr_top #(
      .SYM_PER_CLK(SYM_PER_CLK)
  ) dut (
`endif
      .clk_i(clk),
      .rst_ni(rst_n),
      .adc_xi_i(adc_xi),
      .adc_xq_i(adc_xq),
      .adc_yi_i(adc_yi),
      .adc_yq_i(adc_yq),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tdata_o(m_axis_tdata),
      .m_axis_tuser_o(m_axis_tuser),
      .frame_valid_i(frame_valid),
      .frame_number_i(frame_number),
      .frame_lane_i(frame_lane),
      .synth_freq_o(synth_freq),
      .lo_offset_o(lo_offset),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq)
  );

  // Cover points of the test plan. They read tdr_top's internal state, which
  // a synthesized netlist does not keep under these names.
`ifndef TDR_NETLIST
  bind tdr_top tdr_cover #(
      .SYM_PER_CLK(SYM_PER_CLK)
  ) u_cover (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .acq_q_i(u_ctl.acq_q),
      .acq_d_i(u_ctl.acq_d),
      .beat_valid_i(u_ctl.beat_valid),
      .slip_i(u_ctl.slip_i),
      .active_format_i(u_ctl.active_format_q),
      .pend_format_i(u_ctl.pend_q.format),
      .pol_delay_i(u_ctl.link_i.pol_delay),
      .insert_i(u_ctl.insert),
      .x_mark_i(u_ctl.x_mark),
      .y_pending_i(u_ctl.y_pending_q),
      .side_i(u_ctl.side_o),
      .arm_q_i(u_ctl.arm_q),
      .arm_accept_i(u_ctl.arm_accept),
      .arm_refuse_i(u_ctl.arm_refuse),
      .arm_late_i(u_ctl.arm_late),
      .cancel_i(u_ctl.cancel),
      .report_valid_i(u_ctl.report_valid),
      .link_up_i(u_ctl.link_up),
      .x_agree_i(u_ctl.x_agree),
      .mismatch_i(u_ctl.mismatch),
      .report_delta_i(u_ctl.report_delta),
      .irq_event_i(u_csr.irq_event),
      .irq_clear_i(u_csr.irq_clear),
      .irq_status_q_i(u_csr.irq_status_q),
      .access_i(u_csr.access),
      .pwrite_i(u_csr.pwrite_i),
      .in_local_i(u_csr.in_local),
      .word_i(u_csr.word),
      .local_write_i(u_csr.local_write),
      .read_only_i(u_csr.read_only),
      .pstrb_i(u_csr.pstrb_i),
      .eq_meta_i(u_eq.meta[0]),
      .capture_state_q_i(u_mon.u_capture.state_q),
      .capture_arm_i(u_mon.u_capture.arm_i),
      .capture_cancel_i(u_mon.u_capture.cancel_i),
      .capture_passed_i(u_mon.u_capture.passed),
      .capture_take_first_i(u_mon.u_capture.take_first),
      .capture_lane_i(u_mon.u_capture.lane_q),
      .cdc_stat_i(cdc_stat),
      .tr_valid_i(cdc_valid)
  );
`endif

  // Units are whatever the simulator defaults to, since only clock order matters
  always #2 clk = ~clk;

  // Raised when the clock-by-clock link has handled this falling edge
  event clock_done;

  // Run state
  string test_name;
  bit test_start;
  bit test_found;
  bit test_done;
  longint seed;
  longint cycle;
  longint max_cycles;
  bit link_running;
  int passed;
  int failed;
  int restart_quiet;
  // PSLVERR that the mirror expects of a write that apb_transfer mirrors
  bit mirror_error;
  bit restart_gap;
  longint command_cycle;
  int reset_hold;
  longint link_timeout;
  longint measure_symbols;
  int frame_len;
  int link_format;
  int pol_delay;
  int report_delay;
  real esn0_db;

  // Fiber of the link in ps/nm, whose table start_link writes over APB
  // before the link starts, and the table cdc uses now
  real cdc_dispersion;
  real cdc_active_ps_nm;
  real cdc_active_gain;

  // LO loop with this slew limit and integrator shift from the start, or off
  // where the limit is negative
  int start_lo_slew;
  int start_lo_shift;

  // Output stream statistics
  longint beats_valid;
  longint beats_locked;
  longint slip_marks;
  longint drop_beats;
  longint erased_symbols;
  longint commit_marks;
  longint frame_marks;
  longint ready_in_reset;

  // Clock of the first valid output beat since reset or soft restart, which
  // has symbol index 0
  longint stream_start;
  bit last_valid;

  // Output index of the last slip mark and of the last commit mark, and of
  // every slip mark since reset or soft restart
  longint slip_log[$];
  longint last_slip_index;
  longint last_commit_index;

  // Output index of every erased symbol since reset or soft restart
  longint erased_log[$];

  // Output symbols kept for a capture window, by index
  longint keep_from;
  longint keep_to;
  int kept_bits[longint];
  bit kept_erased[longint];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: check failed: %s", test_name, what);
    end
  endtask

  task automatic finish_test();
    $display("%s: %0d valid and %0d locked output beats in %0d cycles, %0d slip marks", test_name,
             beats_valid, beats_locked, cycle, slip_marks);
    $display("%s: %0d frame marks, %0d commit marks, %0d erased symbols", test_name, frame_marks,
             commit_marks, erased_symbols);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);

    // The coverage build keeps a failing run alive so that its data is written
    if (failed != 0 && !$test$plusargs("no_fatal")) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  // Clock-by-clock link: outputs of this clock, then the inputs for it. The
  // run state is updated with blocking assignments on purpose, because the
  // test tasks woken by clock_done read it in the same time step.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    data_bits_t tdata_wide;
    lane_bits_t xi, xq, yi, yq;
    int report_frame;
    int report_lane;
    int report;

    cycle = cycle + 1;
    if (!rst_n && psel && pready) ready_in_reset++;
    if (rst_n && m_axis_tvalid && !last_valid) stream_start = cycle;
    last_valid = rst_n && m_axis_tvalid;

    if (link_running) begin
      tdata_wide = '0;
      tdata_wide[N*AXIS_SYM_W-1:0] = m_axis_tdata;
      if (rst_n) begin
        void'(tb_link_output(
            cycle,
            int'(m_axis_tvalid),
            tdata_wide,
            int'(m_axis_tuser),
            int'(synth_freq),
            int'(lo_offset)
        ));
        count_beat();
      end

      report = tb_link_report(cycle, report_frame, report_lane);
      frame_valid  <= report != 0 && rst_n;
      frame_number <= FRAME_NUM_W'(report_frame);
      frame_lane   <= lane_t'(report_lane);

      if (!rst_n) reset_hold = RESET_RELEASE - 1;
      tb_model_reset(int'(!rst_n || reset_hold > 0));
      if (rst_n && reset_hold > 0) reset_hold--;
      tb_link_adc(cycle, int'(synth_freq), int'(lo_offset), int'(report != 0 && rst_n),
                  report_frame, report_lane, xi, xq, yi, yq);
      for (int i = 0; i < SAMPLES; i++) begin
        adc_xi[i] <= xi[ADC_W*i+:ADC_W];
        adc_xq[i] <= xq[ADC_W*i+:ADC_W];
        adc_yi[i] <= yi[ADC_W*i+:ADC_W];
        adc_yq[i] <= yq[ADC_W*i+:ADC_W];
      end
    end

    // Once the stream is valid again after a reset or soft restart it must
    // stay valid, so the quiet time ends there
    if (restart_quiet == 0) restart_gap = 1'b0;
    if (restart_quiet > 0 && rst_n && !m_axis_tvalid) restart_gap = 1'b1;
    if (restart_quiet > 0 && restart_gap && rst_n && m_axis_tvalid) begin
      restart_quiet = 0;
      restart_gap   = 1'b0;
    end
    if (restart_quiet > 0) restart_quiet--;
    if (max_cycles > 0 && cycle >= max_cycles) begin
      $error("%s: watchdog, no end after %0d cycles", test_name, cycle);
      failed++;
      finish_test();
    end
    ->clock_done;
  end
  /* verilator lint_on BLKSEQ */

  task automatic count_beat();
    if (!m_axis_tvalid) return;
    beats_valid++;
    if (!m_axis_tuser[USER_NOT_LOCKED]) beats_locked++;
    if (m_axis_tuser[USER_OVERRUN]) drop_beats++;
    for (int lane = 0; lane < N; lane++) begin
      longint index;
      index = N * (cycle - stream_start) + longint'(lane);
      if (index >= keep_from && index < keep_to) begin
        kept_bits[index] = int'(m_axis_tdata[AXIS_SYM_W*lane+:8]);
        kept_erased[index] = m_axis_tdata[AXIS_SYM_W*lane+SYM_ERASED] ||
            m_axis_tuser[USER_NOT_LOCKED];
      end
      if (m_axis_tdata[AXIS_SYM_W*lane+SYM_SLIP]) begin
        slip_marks++;
        last_slip_index = N * (cycle - stream_start) + longint'(lane);
        slip_log.push_back(last_slip_index);
        $display("%s: slip mark at cycle %0d lane %0d%s", test_name, cycle, lane,
                 m_axis_tuser[USER_OVERRUN] ? ", drop" : "");
      end
      if (m_axis_tdata[AXIS_SYM_W*lane+SYM_ERASED]) begin
        erased_symbols++;
        erased_log.push_back(index);
      end
      if (m_axis_tdata[AXIS_SYM_W*lane+SYM_COMMIT]) begin
        commit_marks++;
        last_commit_index = N * (cycle - stream_start) + longint'(lane);
      end
      if (m_axis_tdata[AXIS_SYM_W*lane+SYM_FRAME]) frame_marks++;
    end
  endtask

  // Output stream invariants. The beat is passed in, so that assertions see
  // the sampled values and not the ones already updated at the edge.
  typedef logic [N*AXIS_SYM_W-1:0] beat_t;

  function automatic bit lane_flag(input beat_t beat, input int bit_index);
    for (int lane = 0; lane < N; lane++) begin
      if (beat[AXIS_SYM_W*lane+bit_index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit commit_without_frame(input beat_t beat);
    for (int lane = 0; lane < N; lane++) begin
      if (beat[AXIS_SYM_W*lane+SYM_COMMIT] && !beat[AXIS_SYM_W*lane+SYM_FRAME]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit reliability_set(input beat_t beat);
    for (int lane = 0; lane < N; lane++) begin
      if (beat[AXIS_SYM_W*lane+8+:RELIABILITY_W] != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Bits above the format's count must be zero when no commit splits the beat
  function automatic bit unused_bits_set(input beat_t beat, input logic [2:0] format);
    int count;
    case (format)
      3'd0: count = 4;
      3'd1: count = 8;
      3'd2: count = 3;
      3'd3: count = 7;
      3'd4: count = 6;
      default: return 1'b1;
    endcase
    if (lane_flag(beat, SYM_COMMIT) || count == 8) return 1'b0;
    for (int lane = 0; lane < N; lane++) begin
      if ((beat[AXIS_SYM_W*lane+:BITS_W] >> count) != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  `TDR_ASSERT_KNOWN(AxisValidKnown, m_axis_tvalid, clk, rst_n)
  `TDR_ASSERT(AxisKnown, m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tuser}), clk, rst_n)
  `TDR_ASSERT(AxisSteady, $past(m_axis_tvalid) && restart_quiet == 0 |-> m_axis_tvalid, clk, rst_n)
  `TDR_ASSERT(AxisFormatKnown, m_axis_tvalid |-> m_axis_tuser[5:3] <= 3'd4, clk, rst_n)
  `TDR_ASSERT(CommitOnFrame, m_axis_tvalid |-> !commit_without_frame(m_axis_tdata), clk, rst_n)
  `TDR_ASSERT(ReliabilityZero, m_axis_tvalid && m_axis_tuser[USER_NOT_LOCKED] |-> !reliability_set(
                               m_axis_tdata), clk, rst_n)
  `TDR_ASSERT(OverrunMarked, m_axis_tvalid && m_axis_tuser[USER_OVERRUN] |-> lane_flag(
                             m_axis_tdata, SYM_SLIP), clk, rst_n)
  `TDR_ASSERT(UnusedBitsZero, m_axis_tvalid |-> !unused_bits_set(m_axis_tdata, m_axis_tuser[5:3]),
              clk, rst_n)
  `TDR_ASSERT(SideOutputsKnown, !$isunknown({synth_freq, lo_offset, irq}), clk, rst_n)
  `TDR_ASSERT(ApbReadyKnown, psel |-> !$isunknown({pready, pslverr}), clk, rst_n)
  `TDR_ASSERT(ApbErrorWithReady, pslverr |-> pready, clk, rst_n)
  `TDR_ASSERT(ApbStable, psel && !pready && penable |=> $stable({paddr, pwrite, pwdata}), clk,
              rst_n)
  `TDR_COVER(LinkUpSeen, m_axis_tvalid && !m_axis_tuser[USER_NOT_LOCKED], clk, rst_n)
  `TDR_COVER(DropSeen, m_axis_tvalid && m_axis_tuser[USER_OVERRUN], clk, rst_n)
  `TDR_COVER(CommitSeen, m_axis_tvalid && lane_flag(m_axis_tdata, SYM_COMMIT), clk, rst_n)

  // APB master. A write reaches the register mirror in the clock that csr
  // hands it to ctl, before the model steps that clock.
  task automatic apb_access(input bit write, input int addr, input int wdata, input strobe_t strobe,
                            output int rdata, output bit error);
    @(clock_done);
    apb_transfer(write, addr, wdata, strobe, rdata, error);
  endtask

  // One transfer whose setup phase is the next clock. It returns at the
  // falling edge after PREADY, so a transfer started at once follows with no
  // idle clock between.
  task automatic apb_transfer(input bit write, input int addr, input int wdata,
                              input strobe_t strobe, output int rdata, output bit error,
                              input bit mirror = 1'b0);
    int waited;
    longint expected;
    // A table read and a swap reach cdc in the first access clock
    expected = tb_reg_first(int'(write), addr, wdata, write ? int'(strobe) : 0);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= APB_ADDR_W'(addr);
    pwdata <= wdata;
    pstrb <= write ? strobe : '0;
    @(clock_done);
    penable <= 1'b1;
    // The mirror takes a write in its second access clock, as csr does
    if (mirror) mirror_error = bit'(tb_reg_write(addr, wdata, int'(strobe)));
    waited = 0;
    forever begin
      @(posedge clk);
      if (pready || waited == APB_TIMEOUT) break;
      waited++;
    end
    check(pready, $sformatf("PREADY within %0d clocks for 0x%04x", APB_TIMEOUT, addr));
    rdata = prdata;
    error = pslverr;
    if (expected >= 0) begin
      check(!error && rdata == int'(expected), $sformatf(
            "read of 0x%04x gives 0x%08x, the model 0x%08x", addr, rdata, int'(expected)));
    end
    if (!write) tb_reg_read_done(addr);
    @(clock_done);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic reg_write(input string name, input int data, input strobe_t strobe = '1);
    int addr;
    bit error;
    addr = tb_reg_addr(name);
    check(addr >= 0, $sformatf("register %s is in the map", name));
    apb_write_mirrored(addr, data, strobe, error);
    check(!error, $sformatf("write of %s ends without PSLVERR", name));
  endtask

  // The mirror takes the write in the second access clock, as csr does. The
  // model steps that clock at the next falling edge, so the clock is noted too.
  task automatic apb_write_mirrored(input int addr, input int data, input strobe_t strobe,
                                    output bit error);
    /* verilator lint_off UNUSEDSIGNAL */
    int rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    bit expected;
    fork
      apb_access(1'b1, addr, data, strobe, rdata, error);
      begin
        @(clock_done);
        @(clock_done);
        expected = bit'(tb_reg_write(addr, data, int'(strobe)));
        command_cycle = cycle + 1;
      end
    join
    check(error == expected, $sformatf(
          "PSLVERR %0d on write of 0x%03x, expected %0d", error, addr, expected));
  endtask

  task automatic reg_read(input string name, output int data);
    int addr;
    bit error;
    addr = tb_reg_addr(name);
    check(addr >= 0, $sformatf("register %s is in the map", name));
    apb_access(1'b0, addr, 0, '0, data, error);
    check(!error, $sformatf("read of %s ends without PSLVERR", name));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(clock_done);
  endtask

  // Reset with the link running, released between clock edges
  task automatic apply_reset(input int clocks);
    @(clock_done);
    rst_n = 1'b0;
    restart_quiet = clocks + total_latency(N) + 64;
    wait_cycles(clocks);
    @(clock_done);
    rst_n = 1'b1;
  endtask

  // Bring-up on a link that differs from the reset values: link settings and
  // a soft restart first, then the far end's format by load-now.
  task automatic start_link();
    set("frame_len", frame_len);
    set("format", link_format);
    set("pol_delay", pol_delay);
    set("report_delay", report_delay);
    if (cdc_dispersion != 0.0) set("dispersion", cdc_dispersion);
    check(tb_link_start() == 0, "link models start");
    link_running = 1'b1;
    apply_reset(8);
    cdc_active_ps_nm = 0.0;
    cdc_active_gain  = 1.0;
    if (cdc_dispersion != 0.0) cdc_table_in(cdc_dispersion);
    if (start_lo_slew >= 0) begin
      reg_write("FOE_LO_SLEW", start_lo_slew);
      reg_write("FOE_LO_SHIFT", start_lo_shift);
      reg_write("FOE_LO_ENABLE", 1);
    end
    program_link();
  endtask

  // The flip timeout is cut to eight frames, so that a wrong first assignment
  // costs little. Link settings take effect at the soft restart.
  task automatic program_link();
    reg_write("LINK_POL_DELAY", pol_delay);
    reg_write("LINK_REPORT_DELAY", report_delay);
    reg_write("LINK_FLIP_TIMEOUT", 8 * frame_len / N);
    soft_restart();
    if (frame_len != 16384 || link_format != 0) begin
      reg_write("FORMAT", link_format);
      reg_write("FRAME_LEN", frame_len);
      reg_write("CTRL", 32'h4);
    end
  endtask

  // Every beat inside the datapath at the clear is dropped, so the output is
  // invalid for the total latency and one clock more, and the first new beat was tagged
  // in ACQ_RESET. Returning there keeps a later wait for the link from seeing
  // older beats.
  task automatic soft_restart();
    // Only the restart checks matter here
    /* verilator lint_off UNUSEDSIGNAL */
    int unused;
    /* verilator lint_on UNUSEDSIGNAL */
    soft_restart_then_read("", unused);
  endtask

  // With a register name, that register is read in the clock right after the
  // CTRL write completes, so the access starts in the clock of the clear.
  task automatic soft_restart_then_read(input string name, output int data);
    soft_restart_then_access(name, 1'b0, 0, data);
  endtask

  // The same with a write of a register in that clock
  task automatic soft_restart_then_access(input string name, input bit write, input int wdata,
                                          output int data);
    longint clear_cycle;
    longint first_valid;
    int ctrl;
    /* verilator lint_off UNUSEDSIGNAL */
    int rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    bit error;
    bit read_error;
    bit expected;
    ctrl = tb_reg_addr("CTRL");
    restart_quiet = total_latency(N) + 64;
    fork
      begin
        @(clock_done);
        apb_transfer(1'b1, ctrl, 32'h8, 4'hf, rdata, error);
        if (name != "") begin
          apb_transfer(write, tb_reg_addr(name), wdata, write ? 4'hf : 4'h0, data, read_error);
        end
      end
      begin
        @(clock_done);
        @(clock_done);
        expected = bit'(tb_reg_write(ctrl, 32'h8, 15));
        command_cycle = cycle + 1;
      end
    join
    check(!error && !expected, "soft restart write ends without PSLVERR");
    if (name != "") check(!read_error, $sformatf("access of %s right after a soft restart", name));
    clear_cycle = command_cycle + 1;
    first_valid = -1;
    while (first_valid < 0 && cycle - clear_cycle < RESTART_WAIT) begin
      @(clock_done);
      if (m_axis_tvalid) first_valid = cycle;
    end
    // cdc marks a beat valid only when both beats of its block are, which
    // adds one clock to the pipeline latency
    check(first_valid - clear_cycle == LATENCY + 2, $sformatf(
          "first valid beat %0d clocks after the clear in cycle %0d, expected %0d",
          first_valid - clear_cycle,
          clear_cycle,
          LATENCY + 2
          ));
    check(m_axis_tvalid && m_axis_tuser[USER_NOT_LOCKED] && !m_axis_tuser[USER_SEARCH], $sformatf(
          "the first beat after a soft restart is not locked and not searching, tuser 0x%02x",
          m_axis_tuser
          ));
  endtask

  // Cycles until the output says the link is up, or -1
  task automatic wait_link_up(input longint timeout, output longint cycles);
    longint start;
    start  = cycle;
    cycles = -1;
    while (cycle - start < timeout) begin
      @(clock_done);
      if (rst_n && m_axis_tvalid && !m_axis_tuser[USER_NOT_LOCKED]) begin
        cycles = cycle - start;
        return;
      end
    end
  endtask

  // A test whose link never comes up has failed and ends there
  task automatic bring_up(input longint timeout);
    longint cycles;
    wait_link_up(timeout, cycles);
    check(cycles >= 0, $sformatf("link up within %0d cycles", timeout));
    if (cycles < 0) begin
      check_model();
      finish_test();
    end
    $display("%s: link up after %0d cycles", test_name, cycles);
  endtask

  // Bit errors against the transmitter over a window after frame sync
  task automatic measure(input longint symbols, output real ber, output real bits);
    tb_link_reset_counts();
    wait_cycles(int'((symbols + longint'(N) - 1) / longint'(N)));
    ber  = tb_link_stat("ber");
    bits = tb_link_stat("bits");
  endtask

  task automatic check_model();
    real mismatches;
    mismatches = tb_link_stat("model_mismatches");
    check(tb_link_stat("model_beats") > 0, "the chain model ran");
    check(mismatches == 0, $sformatf("%0.0f beats differ from the chain model", mismatches));
  endtask

  task automatic check_frames();
    check(tb_link_stat("frames_found") > 0, "the framer found frames");
    check(tb_link_stat("frames_untagged") == 0, $sformatf(
          "%0.0f found frames carry no frame mark", tb_link_stat("frames_untagged")));
    check(tb_link_stat("format_mismatches") == 0, "output format matches the transmitter");
  endtask

  // Es/N0 of the run: the plusarg where given, else the test's own
  function automatic real esn0_or(input real fallback);
    return esn0_db != 0.0 ? esn0_db : fallback;
  endfunction

  task automatic set(input string name, input real value);
    check(tb_link_set(name, value) == 0, $sformatf("link setting %s", name));
  endtask

  // Impairments of the live-traffic use case
  task automatic use_case_impairments(input real target_esn0_db);
    real sign_offset;
    real sign_rate;
    sign_offset = ($urandom_range(1) != 0) ? 1.0 : -1.0;
    sign_rate   = ($urandom_range(1) != 0) ? 1.0 : -1.0;
    set("random_jones", 1);
    set("carrier_offset", sign_offset * 0.078);
    set("rate_ppm", sign_rate * 50.0);
    set("linewidth", 1e-5);
    set("esn0_db", target_esn0_db);
    set("start_phase", real'($urandom_range(999)) / 1000.0);
  endtask

  // A symbol-rate offset beyond the synthesizer's +/-1953 ppm makes the Farrow
  // phase drift until it wraps. After the counted slip the drift goes on for
  // half a slip period, which brings the phase back to mid-window. Stopping
  // at once would leave it on the window edge, where noise makes it wrap to
  // and fro. The rate then slews back to where it was at the same ramp. It
  // stays beyond the synthesizer range for a while on the way, so the phase
  // usually wraps once more in the same direction.
  task automatic force_slip(input int direction);
    longint start;
    real rate;
    real synth_ppm;
    real drift_ppm;
    int drops;
    int inserts;
    int count;
    int word;
    bit seen;
    start = cycle;
    rate  = tb_link_stat("rate_ppm");
    reg_read("CNT_SLIP_DROP", drops);
    reg_read("CNT_SLIP_INSERT", inserts);
    set("rate_target_ppm", direction * SLIP_RATE_PPM);
    set("rate_slew_ppm", SLIP_RAMP_PPM);
    seen = 1'b0;
    while (!seen && cycle - start < SLIP_TIMEOUT + longint'(SLIP_RATE_PPM / SLIP_RAMP_PPM / N)) begin
      reg_read(direction > 0 ? "CNT_SLIP_DROP" : "CNT_SLIP_INSERT", count);
      seen = count != (direction > 0 ? drops : inserts);
    end
    check(seen, $sformatf(
          "a forced slip (%0d) is counted within %0d cycles", direction, SLIP_TIMEOUT));
    reg_read("SYNTH_WORD", word);
    synth_ppm = (real'(word) - 8388608.0) * 1e6 / 4294967296.0;
    drift_ppm = tb_link_stat("rate_ppm") - synth_ppm;
    if (drift_ppm < 0.0) drift_ppm = -drift_ppm;
    if (drift_ppm > 1.0) wait_cycles(int'(0.5e6 / drift_ppm / N));
    set("rate_target_ppm", rate);
    set("rate_slew_ppm", SLIP_RAMP_PPM);
    while (tb_link_stat("rate_ppm") != rate && cycle - start < 4 * SLIP_TIMEOUT) @(clock_done);
  endtask

  // Tests
  task automatic test_traffic();
    real ber;
    real bits;
    use_case_impairments(esn0_or(12.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(int'(4 * tb_link_stat("frame_len")) / N);
    measure(measure_symbols, ber, bits);
    $display("%s: BER %0.3e over %0.0f bits at Es/N0 %0.1f dB", test_name, ber, bits, esn0_or(12.0
             ));
    check(bits >= measure_symbols, "bits compared after frame sync");
    check(ber <= BER_TARGET, $sformatf("BER %0.3e within %0.1e", ber, BER_TARGET));
    check_frames();
    check(slip_marks == 0, "no timing slip in steady traffic");
    check_model();
  endtask

  // Lock inside the required range, then drift through the Rs/8 edge to
  // 0.139 Rs, which the locked estimator follows by taking the nearest alias
  task automatic test_offset_edge();
    real ber;
    real bits;
    real sign;
    int  freq;
    sign = ($urandom_range(1) != 0) ? 1.0 : -1.0;
    set("carrier_offset", sign * 0.09);
    set("esn0_db", 14.0);
    start_link();
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);
    set("carrier_target", sign * 0.139);
    set("carrier_slew", 1e-6);
    while (tb_link_stat("carrier_offset") != sign * 0.139) @(clock_done);
    wait_cycles(2 * frame_len / N);
    measure(measure_symbols / 2, ber, bits);
    reg_read("FREQ", freq);
    $display("%s: offset %0.3f Rs, FREQ %0d, BER %0.3e over %0.0f bits", test_name, sign * 0.139,
             freq, ber, bits);
    check(bits >= measure_symbols / 2, "bits compared after frame sync");
    check(ber <= BER_TARGET, $sformatf("BER %0.3e within %0.1e", ber, BER_TARGET));
    check(real'(freq) * sign > 0.9 * 0.139 * 65536.0 && real'(freq) * sign < 1.1 * 0.139 * 65536.0,
          $sformatf("FREQ %0d follows the offset of %0.0f units", freq, sign * 0.139 * 65536.0));
    check_frames();
    check_model();
  endtask

  // A pi/2 step in one polarization costs at most four symbol errors. In
  // PS-QPSK and 128-SP-QAM the joint lock sees the step and counts it as a
  // cycle slip, in the other formats the fourth power cannot see it.
  task automatic test_rotation();
    real errors;
    int  slips_x;
    int  slips_y;
    int  before_x;
    int  before_y;
    int  settled_x;
    int  settled_y;
    int  up_x;
    int  up_y;
    bit  visible;
    visible = link_format == 2 || link_format == 3;
    set("esn0_db", esn0_or(18.0));
    start_link();
    bring_up(link_timeout);
    reg_read("CNT_CPE_SLIP_X", up_x);
    reg_read("CNT_CPE_SLIP_Y", up_y);
    wait_cycles(int'(4 * tb_link_stat("frame_len")) / N);
    reg_read("CNT_CPE_SLIP_X", settled_x);
    reg_read("CNT_CPE_SLIP_Y", settled_y);
    tb_link_reset_counts();
    wait_cycles(2000);
    check(tb_link_stat("symbol_errors") == 0, "no symbol error before the step");
    reg_read("CNT_CPE_SLIP_X", before_x);
    reg_read("CNT_CPE_SLIP_Y", before_y);
    tb_link_reset_counts();
    set("rotate_y", 1);
    wait_cycles(4000);
    errors = tb_link_stat("symbol_errors");
    $display("%s: %0.0f symbol errors across the pi/2 step", test_name, errors);
    check(tb_link_stat("symbols") > 0, "symbols compared across the step");
    check(errors <= 4, $sformatf("%0.0f symbol errors at the step, at most 4", errors));
    reg_read("CNT_CPE_SLIP_X", slips_x);
    reg_read("CNT_CPE_SLIP_Y", slips_y);
    $display(
        "%s: cycle slips counted x %0d y %0d, %0d and %0d before the step, %0d and %0d at link-up",
        test_name, slips_x, slips_y, before_x, before_y, up_x, up_y);

    if (visible) begin
      // Slips counted four frames after link-up would hide the one of the step
      check(before_x == settled_x && before_y == settled_y, $sformatf(
            "no cycle slip counted in steady traffic before the step, x %0d y %0d",
            before_x - settled_x,
            before_y - settled_y
            ));
      check(slips_x + slips_y > before_x + before_y, "the pi/2 step is counted as a cycle slip");
    end else begin
      check(slips_x == before_x && slips_y == before_y,
            "no cycle slip counted across an invisible step");
    end
    // Slips counted during acquisition are allowed, so the run is checked from link-up on
    if (link_format == 0) begin
      check(slips_x == up_x && slips_y == up_y, "no cycle slip counted from link-up on");
    end
    check_model();
  endtask

  // Slips both ways on a D = 16 link, or the link of +pol_delay. With
  // +no_slips the run holds the rate for as long as forcing takes instead,
  // which gives the background error count of the same link.
  task automatic test_slips();
    int  drops;
    int  inserts;
    real errors;
    longint first_cycle;
    longint unlocked_before;
    longint marks_before;
    longint quiet_from[$];
    longint quiet_to[$];
    bit  quiet;
    quiet = $test$plusargs("no_slips");
    if (!$test$plusargs("pol_delay=")) pol_delay = 16;
    set("esn0_db", esn0_or(18.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(int'(4 * tb_link_stat("frame_len")) / N);

    // The rate is back at its start between and after the forced slips, and
    // those stretches give the background
    tb_link_reset_counts();
    first_cycle = cycle;
    marks_before = slip_marks;
    unlocked_before = beats_valid - beats_locked;
    if (quiet) begin
      quiet_from.push_back(cycle);
      wait_cycles(FORCE_HOLD);
    end else begin
      force_slip(1);
      quiet_from.push_back(cycle);
    end
    wait_cycles(3000);
    if (quiet) begin
      wait_cycles(FORCE_HOLD);
    end else begin
      quiet_to.push_back(cycle);
      force_slip(-1);
      quiet_from.push_back(cycle);
    end
    wait_cycles(3000 + int'(2 * tb_link_stat("frame_len")) / N);
    quiet_to.push_back(cycle);
    errors = tb_link_stat("symbol_errors");
    reg_read("CNT_SLIP_DROP", drops);
    reg_read("CNT_SLIP_INSERT", inserts);
    $display(
        "%s: drops %0d inserts %0d, slip marks %0d, overrun beats %0d, erased %0d, %0.0f symbol errors in %0.0f symbols over %0d clocks",
        test_name, drops, inserts, slip_marks, drop_beats, erased_symbols, errors,
        tb_link_stat("symbols"), cycle - first_cycle);
    check(beats_valid - beats_locked == unlocked_before, "the link stays up through the run");
    if (quiet) begin
      check(drops == 0 && inserts == 0 && slip_marks == marks_before, $sformatf(
            "no slip without forcing, %0d drops and %0d inserts", drops, inserts));
    end else begin
      // Noise can make the Farrow phase wrap more than once near the window
      // edge, so every slip is checked for its marks and its cost rather
      // than a count of one
      check(drops >= 1 && inserts >= 1, "slips counted in both directions");
      check(drop_beats == longint'(drops), $sformatf(
            "%0d overrun beats for %0d drops", drop_beats, drops));
      check(erased_symbols >= longint'(inserts), $sformatf(
            "%0d erased symbols for %0d inserts", erased_symbols, inserts));
    end
    check_slip_cost(marks_before, quiet_from, quiet_to);
    check_frames();
    check_model();
  endtask

  // Output index of the symbol that the ADC beat of a clock becomes, or of
  // the next beat out where that one has not left yet
  function automatic longint output_index(input longint input_cycle);
    longint index;
    longint next;
    index = N * (input_cycle + LATENCY - stream_start);
    next  = N * (cycle + 1 - stream_start);
    return index < next ? index : next;
  endfunction

  // Symbol errors of the slips test, split into a window around each slip
  // mark, the quiet stretches (given as input clocks) outside every window,
  // and the rest. The background rate comes from the quiet stretches, and
  // every error above it is charged to the slips, those in a slip's window
  // to that slip. Marks whose windows overlap share one window.
  task automatic check_slip_cost(input longint marks_before, input longint quiet_from[$],
                                 input longint quiet_to[$]);
    longint window_first[$];
    longint window_last[$];
    int     window_slips[$];
    longint window_errors[$];
    longint window_symbols[$];
    longint quiet_symbols;
    longint quiet_errors;
    longint inside_errors;
    longint logged;
    longint slips;
    real    symbols;
    real    rate;
    real    net;

    // Windows in output indices, merged where they overlap
    for (longint mark = marks_before; mark < slip_marks; mark++) begin
      longint from;
      longint to;
      from = slip_log[mark] - SLIP_WINDOW_BEFORE;
      to   = slip_log[mark] + SLIP_WINDOW_AFTER;
      if (window_last.size() > 0 && from <= window_last[$]) begin
        window_last[$] = to;
        window_slips[$]++;
      end else begin
        window_first.push_back(from);
        window_last.push_back(to);
        window_slips.push_back(1);
        window_errors.push_back(0);
      end
    end
    slips = slip_marks - marks_before;

    // Compared symbols: every index that is not erased
    foreach (window_first[w]) begin
      longint count;
      count = window_last[w] - window_first[w];
      foreach (erased_log[e]) begin
        if (erased_log[e] >= window_first[w] && erased_log[e] < window_last[w]) count--;
      end
      window_symbols.push_back(count);
    end
    quiet_symbols = 0;
    foreach (quiet_from[q]) begin
      longint from;
      longint to;
      from = output_index(quiet_from[q]);
      to   = output_index(quiet_to[q]);
      quiet_symbols += to - from;
      foreach (window_first[w]) begin
        longint low;
        longint high;
        low  = window_first[w] > from ? window_first[w] : from;
        high = window_last[w] < to ? window_last[w] : to;
        if (high > low) quiet_symbols -= high - low;
      end
      foreach (erased_log[e]) begin
        if (erased_log[e] >= from && erased_log[e] < to && !in_window(
                erased_log[e], window_first, window_last))
          quiet_symbols--;
      end
    end

    logged = longint'(tb_link_stat("symbol_errors"));
    check(logged <= longint'(tb_link_stat("error_log")), $sformatf(
          "%0d symbol errors fit the log of %0.0f", logged, tb_link_stat("error_log")));
    quiet_errors  = 0;
    inside_errors = 0;
    for (int i = 0; i < int'(logged) && i < int'(tb_link_stat("error_log")); i++) begin
      longint index;
      bit     counted;
      index   = tb_link_error_index(i, stream_start);
      counted = 1'b0;
      foreach (window_first[w]) begin
        if (index >= window_first[w] && index < window_last[w]) begin
          window_errors[w]++;
          inside_errors++;
          counted = 1'b1;
        end
      end
      foreach (quiet_from[q]) begin
        if (!counted && index >= output_index(quiet_from[q]) && index < output_index(quiet_to[q]))
          quiet_errors++;
      end
    end

    check(quiet_symbols >= SLIP_QUIET_SYMBOLS, $sformatf(
          "%0d symbols in the quiet stretches, at least %0d", quiet_symbols, SLIP_QUIET_SYMBOLS));
    rate = quiet_symbols > 0 ? real'(quiet_errors) / real'(quiet_symbols) : 1.0;
    symbols = tb_link_stat("symbols");
    $display(
        "%s: background %0d symbol errors in %0d quiet symbols (rate %0.2e), %0d in the slip windows, %0d elsewhere",
        test_name, quiet_errors, quiet_symbols, rate, inside_errors,
        logged - inside_errors - quiet_errors);
    foreach (window_first[w]) begin
      net = real'(window_errors[w]) - rate * real'(window_symbols[w]);
      $display("%s: window %0d to %0d, %0d slips, %0d symbol errors in %0d symbols, %0.1f net",
               test_name, window_first[w], window_last[w], window_slips[w], window_errors[w],
               window_symbols[w], net);
      check(net <= 8.0 * window_slips[w], $sformatf(
            "%0.1f symbol errors net of the background in the window of %0d slips at %0d, at most 8 each",
            net,
            window_slips[w],
            window_first[w] + SLIP_WINDOW_BEFORE
            ));
    end
    net = real'(logged) - rate * symbols;
    $display("%s: %0.1f symbol errors net of the background for %0d slips", test_name, net, slips);
    check(net <= 8.0 * real'(slips), $sformatf(
          "%0.1f symbol errors net of the background over the run for %0d slips, at most 8 each",
          net,
          slips
          ));
  endtask

  function automatic bit in_window(input longint index, input longint first[$],
                                   input longint last[$]);
    foreach (first[w]) begin
      if (index >= first[w] && index < last[w]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every register's reset value, access type and error cases
  task automatic test_registers();
    int count;
    string name;
    int addr;
    int access;
    int reset;
    int mask;
    int is_volatile;
    int data;
    bit error;
    longint expected;
    int unchanged;
    int illegal_delays[8] = '{1, 7, 33, 40, 63, 'h48, 'h108, 'h8000_0010};
    int legal_delays[5] = '{8, 9, 31, 32, 0};

    link_running = 1'b1;
    check(tb_link_start() == 0, "link models start");
    @(clock_done);
    rst_n = 1'b0;
    wait_cycles(4);

    // A transfer started during reset must not complete before reset ends
    fork
      apb_access(1'b0, tb_reg_addr("ID"), 0, '0, data, error);
      begin
        wait_cycles(6);
        @(clock_done);
        rst_n = 1'b1;
      end
    join
    check(ready_in_reset == 0, "PREADY stays low in reset");
    check(data == 32'h54445210 && !error, $sformatf("ID read across reset gives 0x%08x", data));

    // Setup phase in the first clock after the internal reset ends
    apply_reset(4);
    wait_cycles(RESET_RELEASE - 1);
    apb_access(1'b0, tb_reg_addr("FRAME_LEN"), 0, '0, data, error);
    check(data == 16384 && !error, $sformatf("first read after reset gives %0d", data));

    count = tb_reg_count();
    for (int row = 0; row < count; row++) begin
      tb_reg_row(row, name, addr, access, reset, mask, is_volatile);
      apb_access(1'b0, addr, 0, '0, data, error);
      check(!error, $sformatf("read of %s", name));
      expected = tb_reg_expect(addr);
      if (expected >= 0 && is_volatile == 0) begin
        check(data == int'(expected), $sformatf(
              "%s reads 0x%08x, expected 0x%08x", name, data, int'(expected)));
      end
      check((data & ~mask) == 0, $sformatf("%s has bits set outside its fields", name));

      case (access)
        ACCESS_RO: begin
          apb_write_mirrored(addr, ~data, 4'hf, error);
        end
        ACCESS_RW: begin
          if (tb_reg_plain(row) == 0) continue;
          apb_write_mirrored(addr, 32'h5a5a5a5a & mask, 4'hf, error);
          apb_access(1'b0, addr, 0, '0, data, error);
          check(data == (32'h5a5a5a5a & mask), $sformatf("%s holds a written value", name));
          apb_write_mirrored(addr, 32'hffffffff, 4'h1, error);
          apb_access(1'b0, addr, 0, '0, data, error);
          check(data == int'(tb_reg_expect(addr)), $sformatf("%s honours PSTRB", name));
          apb_write_mirrored(addr, 32'hffffffff, 4'h0, error);
          apb_access(1'b0, addr, 0, '0, unchanged, error);
          check(unchanged == data, $sformatf("%s ignores a write with no strobe", name));
          apb_write_mirrored(addr, reset, 4'hf, error);
        end
        default: ;
      endcase
    end

    // Every RW register holds its own value: all written with distinct
    // values first, then all read back, so a write that reaches a neighbour
    // shows up
    for (int row = 0; row < count; row++) begin
      tb_reg_row(row, name, addr, access, reset, mask, is_volatile);
      if (access != ACCESS_RW || tb_reg_plain(row) == 0) continue;
      data = (32'h1f3a_5c69 * (row + 1)) & mask;
      if (name == "LINK_POL_DELAY") data = 8 + row % 25;
      apb_write_mirrored(addr, data, 4'hf, error);
    end
    for (int row = 0; row < count; row++) begin
      tb_reg_row(row, name, addr, access, reset, mask, is_volatile);
      if (access != ACCESS_RW || tb_reg_plain(row) == 0) continue;
      data = (32'h1f3a_5c69 * (row + 1)) & mask;
      if (name == "LINK_POL_DELAY") data = 8 + row % 25;
      expected = longint'(data);
      apb_access(1'b0, addr, 0, '0, data, error);
      check(!error && data == int'(expected), $sformatf(
            "%s reads 0x%08x after every RW register was written, expected 0x%08x",
            name,
            data,
            int'(expected)
            ));
    end
    for (int row = 0; row < count; row++) begin
      tb_reg_row(row, name, addr, access, reset, mask, is_volatile);
      if (access == ACCESS_RW && tb_reg_plain(row) != 0) apb_write_mirrored(addr, reset, 4'hf, error);
    end

    // Every strobe pattern on every RW register, each write read back
    // against the mirror, which also predicts a refused LINK_POL_DELAY word
    for (int strobe = 0; strobe < 16; strobe++) begin
      for (int row = 0; row < count; row++) begin
        tb_reg_row(row, name, addr, access, reset, mask, is_volatile);
        if (access != ACCESS_RW || tb_reg_plain(row) == 0) continue;
        data = 32'h9e37_79b9 * (strobe * 128 + row + 1);
        apb_write_mirrored(addr, data, strobe_t'(strobe), error);
        expected = tb_reg_expect(addr);
        apb_access(1'b0, addr, 0, '0, data, error);
        check(!error && data == int'(expected), $sformatf(
              "%s reads 0x%08x after a write with strobe %04b, mirror 0x%08x", name, data,
              strobe, int'(expected)));
      end
    end
    for (int row = 0; row < count; row++) begin
      tb_reg_row(row, name, addr, access, reset, mask, is_volatile);
      if (access == ACCESS_RW && tb_reg_plain(row) != 0) apb_write_mirrored(addr, reset, 4'hf, error);
    end

    // The software header agrees with the register map, and so with the design
    check(tb_header_count() == count, $sformatf(
          "header lists %0d registers, the map %0d", tb_header_count(), count));
    for (int row = 0; row < tb_header_count(); row++) begin
      string header_name;
      int header_addr;
      int header_access;
      int header_reset;
      int header_mask;
      int map_row;
      tb_header_row(row, header_name, header_addr, header_access, header_reset, header_mask);
      map_row = tb_reg_find(header_name);
      check(map_row >= 0, $sformatf("header register %s is in the map", header_name));
      if (map_row < 0) continue;
      tb_reg_row(map_row, name, addr, access, reset, mask, is_volatile);
      check(header_addr == addr && header_access == access && header_mask == mask, $sformatf(
            "header entry of %s matches the map", header_name));
      // The header gives the N = 8 value of the build-dependent resets
      if (header_name == "TR_KI_SHIFT" || header_name == "TR_KC_SHIFT" ||
          header_name == "FOE_BLOCK_LOG2") begin
        if (N == 8) check(header_reset == reset, $sformatf("header reset of %s", header_name));
      end else if (header_name != "PARAM" && header_name != "LATENCY") begin
        check(header_reset == reset, $sformatf(
              "header reset of %s is 0x%08x, map 0x%08x", header_name, header_reset, reset));
      end
    end

    // Holes, tap writes and the capture regions
    apb_write_mirrored(32'h00c, 1, 4'hf, error);
    check(error, "write to a hole ends with PSLVERR");
    apb_access(1'b0, 32'h0800, 0, '0, data, error);
    check(error, "read outside every region ends with PSLVERR");
    apb_access(1'b0, 32'h0314, 0, '0, data, error);
    check(error, "read of the hole after CDC_SWAP_COUNT ends with PSLVERR");
    apb_access(1'b0, 32'h0714, 0, '0, data, error);
    check(error, "read of a hole in the capture control ends with PSLVERR");
    apb_access(1'b0, 32'h8000, 0, '0, data, error);
    check(error, "a capture data read before any capture ends with PSLVERR");
    apb_access(1'b0, 32'hbffc, 0, '0, data, error);
    check(error, "the last capture data word is not readable before a capture");
    apb_write_mirrored(32'h8000, 1, 4'hf, error);
    check(error, "write to the capture data ends with PSLVERR");
    apb_access(1'b0, 32'hc000, 0, '0, data, error);
    check(error, "read above the capture data ends with PSLVERR");
    apb_write_mirrored(32'h0600, 1, 4'hf, error);
    check(error, "write to a tap word ends with PSLVERR");
    apb_access(1'b0, tb_reg_addr("ID") | 2, 0, '0, data, error);
    check(data == 32'h54445210, "the two low address bits are ignored");

    // D outside 0 and 8 to 32 is refused and changes nothing
    addr = tb_reg_addr("LINK_POL_DELAY");
    reg_write("LINK_POL_DELAY", 12);
    foreach (illegal_delays[i]) begin
      apb_write_mirrored(addr, illegal_delays[i], 4'hf, error);
      check(error, $sformatf("LINK_POL_DELAY refuses 0x%0h", illegal_delays[i]));
      reg_read("LINK_POL_DELAY", data);
      check(data == 12, $sformatf(
            "a refused word 0x%0h leaves LINK_POL_DELAY at 12, reads %0d", illegal_delays[i], data
            ));
    end
    apb_write_mirrored(addr, 'h3f, 4'h0, error);
    check(!error, "a write of LINK_POL_DELAY with no strobe is not refused");
    apb_write_mirrored(addr, 'h3f20, 4'he, error);
    check(error, "LINK_POL_DELAY refuses a nonzero strobed upper byte");
    apb_write_mirrored(addr, 'hff00_0020, 4'h1, error);
    check(!error, "LINK_POL_DELAY takes a D of 32 with the upper strobes low");
    reg_read("LINK_POL_DELAY", data);
    check(data == 32, $sformatf("LINK_POL_DELAY reads %0d after a byte write of 32", data));
    foreach (legal_delays[i]) begin
      reg_write("LINK_POL_DELAY", legal_delays[i]);
      reg_read("LINK_POL_DELAY", data);
      check(data == legal_delays[i], $sformatf("LINK_POL_DELAY takes %0d", legal_delays[i]));
    end

    cdc_registers();

    // Interrupt enable drives irq_o from a sticky cause
    reg_write("IRQ_ENABLE", 32'hfff);
    reg_write("CTRL", 32'h1);
    wait_cycles(4);
    reg_read("IRQ_STATUS", data);
    check(data[0], "an arm before link up sets ARM_REFUSED");
    check(irq, "irq_o follows an enabled cause");
    reg_write("IRQ_STATUS", data);
    wait_cycles(2);
    reg_read("IRQ_STATUS", data);
    check(data[0] == 1'b0, "W1C clears ARM_REFUSED");
    reg_write("IRQ_ENABLE", 0);
    wait_cycles(2);
    check(!irq, "irq_o falls with its enable");
    check_model();
  endtask

  // Reset and soft restart in mid-traffic
  task automatic test_restart();
    int data;
    bit error;
    set("esn0_db", 14.0);
    start_link();
    bring_up(link_timeout);
    wait_cycles(1000);

    apply_reset(5);
    wait_cycles(RESET_RELEASE - 1);
    apb_access(1'b0, tb_reg_addr("FRAME_LEN"), 0, '0, data, error);
    check(data == 16384 && !error, "register access in the first clock after reset");
    program_link();
    bring_up(link_timeout);
    wait_cycles(1000);

    soft_restart_then_read("STATUS", data);
    check(data[2:0] == 3'd0 && data[3] == 1'b0, $sformatf(
          "STATUS 0x%02x in the clock after the soft restart, ACQ_RESET and link down", data));
    reg_read("FRAME_LEN", data);
    check(data == frame_len, "a soft restart keeps the registers");
    bring_up(link_timeout);
    wait_cycles(int'(2 * tb_link_stat("frame_len")) / N);
    check_frames();
    check_model();
  endtask

  // Loss of signal and reacquisition
  task automatic test_los();
    // Status words are read whole and only some flags are tested
    /* verilator lint_off UNUSEDSIGNAL */
    int data;
    /* verilator lint_on UNUSEDSIGNAL */
    set("esn0_db", 14.0);
    start_link();
    bring_up(link_timeout);
    wait_cycles(1000);
    set("los", 1);
    wait_cycles(3000);
    reg_read("STATUS", data);
    check(data[4] == 1'b1, "STATUS.LOS is set while the signal is gone");
    check(data[3] == 1'b0, "the link is down while the signal is gone");
    reg_read("IRQ_STATUS", data);
    check(data[8] && data[7], "LOS and LINK_DOWN causes are set");
    set("los", 0);
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);
    tb_link_reset_counts();
    wait_cycles(3 * frame_len / N);
    check(tb_link_stat("bits") > 0 && tb_link_stat("ber") <= BER_TARGET, $sformatf(
          "BER %0.2e after reacquisition", tb_link_stat("ber")));
    check_frames();
    check_model();
  endtask

  // Separate losses of signal, +outages of +los_cycles clocks each, the next
  // one starting +los_gap clocks after the signal returns. The link must come
  // back after each loss and carry traffic at the BER target with its frame
  // marks. A gap shorter than the time to come up lands the next loss inside
  // acquisition.
  task automatic test_los_repeat();
    int data;
    int units;
    int outages;
    int los_cycles;
    int los_gap;
    longint start;
    longint cycles;
    longint gap;
    int settle;
    int window;
    if (!$value$plusargs("outages=%d", outages)) outages = 2;
    if (!$value$plusargs("los_cycles=%d", los_cycles)) los_cycles = 1500;
    if (!$value$plusargs("los_gap=%d", los_gap)) los_gap = 24000;
    gap = longint'(los_gap);
    settle = 2 * frame_len / N;
    window = 3 * frame_len / N;
    set("esn0_db", esn0_or(link_format == 0 ? 14.0 : 20.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(1000);

    for (int outage = 1; outage <= outages; outage++) begin
      $display("%s: loss %0d of %0d clocks from cycle %0d", test_name, outage, los_cycles, cycle);
      set("los", 1);
      wait_cycles(los_cycles);
      reg_read("STATUS", data);
      check(data[4] && !data[3], $sformatf("loss %0d: LOS set and the link down, STATUS 0x%02x",
                                           outage, data));
      set("los", 0);
      start = cycle;
      if (outage == outages) break;

      // Up again, then traffic for the rest of the gap
      wait_link_up(gap, cycles);
      reg_read("STATUS", data);
      reg_read("UNIT_STATUS", units);
      $display("%s: loss %0d: link up after %0d cycles, STATUS 0x%02x UNIT_STATUS 0x%02x",
               test_name, outage, cycles, data, units);
      if (cycles >= 0 && gap - (cycle - start) > longint'(settle) + longint'(window)) begin
        wait_cycles(settle);
        tb_link_reset_counts();
        wait_cycles(int'(gap - (cycle - start)));
        check(tb_link_stat("bits") > 0 && tb_link_stat("ber") <= BER_TARGET, $sformatf(
              "loss %0d: BER %0.2e before the next loss", outage, tb_link_stat("ber")));
      end else begin
        // Only a gap of a whole link timeout must see the link up
        if (cycles < 0) begin
          check(gap < link_timeout, $sformatf(
                "loss %0d: link up within the gap of %0d cycles", outage, los_gap));
        end
        if (cycle - start < gap) wait_cycles(int'(gap - (cycle - start)));
      end
    end

    wait_link_up(link_timeout, cycles);
    reg_read("STATUS", data);
    reg_read("UNIT_STATUS", units);
    check(cycles >= 0, $sformatf(
          "link up within %0d cycles of the last loss, STATUS 0x%02x UNIT_STATUS 0x%02x",
          link_timeout, data, units));
    if (cycles >= 0) begin
      $display("%s: last loss: link up after %0d cycles", test_name, cycles);
      wait_cycles(settle);
      tb_link_reset_counts();
      wait_cycles(window);
      check(tb_link_stat("bits") > 0 && tb_link_stat("ber") <= BER_TARGET, $sformatf(
            "BER %0.2e after the last loss", tb_link_stat("ber")));
      check_frames();
    end
    check_model();
  endtask

  // Format switches in a given order, by default through all 20 ordered
  // pairs and back to PM-QPSK. Each switch is armed for the frame whose
  // first symbol falls on a chosen lane, five lanes on from the last (or
  // +lane_step), so that runs starting at +lane_offset of 0, 36, 8 and 44
  // reach every lane of N = 64 between them. A PM-2-PPM-QPSK frame is even,
  // the others are odd, so every lane can be reached. With +exact_lane the
  // commit must fall on the aimed lane itself. Each commit must land
  // on the first symbol of its frame, keep the latency, and the frame after
  // it must be within the BER target.
  task automatic test_switch();
    string order_text;
    int order[$];
    int base;
    int length;
    int next_length;
    int frame;
    int data;
    int slips;
    int lane;
    int target;
    int lane_offset;
    int lane_step;
    int slips_y;
    int slips_y_armed;
    int same_beat;
    int next_beat;
    real earlier;
    real errors;
    bit [MAX_SYM_PER_CLK-1:0] lanes_seen;
    if (!$value$plusargs("slips=%d", slips)) slips = 0;
    if (!$value$plusargs("lane_offset=%d", lane_offset)) lane_offset = 0;
    if (!$value$plusargs("lane_step=%d", lane_step)) lane_step = 5;
    if (!$value$plusargs("order=%s", order_text)) order_text = "010203041213142324340";
    foreach (order_text[i]) order.push_back(int'(order_text[i]) - int'("0"));

    base = N * (report_delay + int'(LATENCY) + 24);
    frame_len = base + (order[0] == 4 ? 2 : 1);
    link_format = order[0];
    if (pol_delay == 0 && order.size() > 1) pol_delay = 8;
    set("esn0_db", esn0_or(24.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    length = frame_len;
    lanes_seen = '0;
    same_beat = 0;
    next_beat = 0;
    tb_link_reset_counts();
    set("latency_reset", 1);

    for (int step = 1; step < order.size(); step++) begin
      // The first frame at least two ahead whose start falls on the target lane,
      // or on the next lane when the current length cannot reach it
      target = (lane_offset + lane_step * (step - 1)) % N;
      next_length = base + (order[step] == 4 ? 2 : 1);
      reg_read("FRAME", data);
      frame = (data + 2) & 'hffff;
      lane = int'((tb_link_stat("last_frame_lane") +
                   real'((frame - int'(tb_link_stat("last_frame"))) & 'hffff) * length)) % N;
      // An odd length reaches every lane, so an exact aim takes no neighbour.
      // Which of the two comes first depends on the link's latency.
      for (
          int tries = 0;
          tries < N && lane != target &&
          (lane != (target + 1) % N || ($test$plusargs("exact_lane") && length % 2 == 1));
          tries++
      ) begin
        frame = (frame + 1) & 'hffff;
        lane  = (lane + length) % N;
      end

      reg_write("FORMAT", order[step]);
      reg_write("FRAME_LEN", next_length);
      reg_write("ARM_FRAME", frame);
      reg_write("CTRL", 32'h1);
      check(tb_link_arm(frame, order[step], next_length) == 0, "transmitter arms the switch");
      reg_read("STATUS", data);
      check(data[5], $sformatf(
            "switch %0d to %0d at frame %0d is pending", order[step-1], order[step], frame));
      // The commit may come while the slip is forced, so the counts start first
      earlier = tb_link_stat("latency");
      tb_link_reset_counts();
      reg_read("CNT_CPE_SLIP_Y", slips_y_armed);
      if (slips != 0) force_slip((step % 2 != 0) ? 1 : -1);

      // A change of cpe's joint lock at a switch counts as a slip of y
      wait_commit(frame, (N + 4) * length / N);
      reg_read("CNT_CPE_SLIP_Y", slips_y);
      $display("%s: %0d cycle slips of y counted from the arm of frame %0d", test_name,
               slips_y - slips_y_armed, frame);
      check(tb_link_stat("last_commit_frame") == frame, $sformatf(
            "commit of %0d to %0d lands on the first symbol of frame %0d, last commit on %0.0f",
            order[step-1],
            order[step],
            frame,
            tb_link_stat(
                "last_commit_frame"
            )
            ));
      if (tb_link_stat("last_commit_frame") != frame) begin
        reg_read("IRQ_STATUS", data);
        $display(
            "%s: no commit found on frame %0d: %0d commit marks, last at %0d, IRQ_STATUS 0x%03x",
            test_name, frame, commit_marks, last_commit_index, data);
        reg_read("FRAME", data);
        $display("%s: NEXT_FRAME %0d, PEND_FRAME %0d, framer last found frame %0.0f on lane %0.0f",
                 test_name, data & 'hffff, (data >> 16) & 'hffff, tb_link_stat("last_frame"),
                 tb_link_stat("last_frame_lane"));
        reg_read("STATUS", data);
        $display("%s: STATUS 0x%02x", test_name, data);
        $display("%s: %0.0f symbols, %0.0f symbol errors, %0.0f format mismatches since the arm",
                 test_name, tb_link_stat("symbols"), tb_link_stat("symbol_errors"), tb_link_stat(
                 "format_mismatches"));
        length = next_length;
        wait_cycles(2 * length / N);
        continue;
      end
      lane = int'(tb_link_stat("commit_lane"));
      lanes_seen[lane] = 1'b1;
      if ($test$plusargs("exact_lane")) begin
        check(lane == target, $sformatf(
              "the switch from %0d to %0d commits on lane %0d, aimed at %0d",
              order[step-1],
              order[step],
              lane,
              target
              ));
      end
      if (lane + pol_delay < N) same_beat++;
      else next_beat++;
      check_commit_record(frame);
      if (slips == 0) begin
        check_commit_latency(earlier, $sformatf(
                             "the switch from %0d to %0d", order[step-1], order[step]));
      end

      // The frame after the switch
      tb_link_reset_counts();
      wait_frame((frame + 1) & 'hffff, 2 * next_length / N);
      errors = tb_link_stat("ber");
      $display("%s: %0d to %0d on frame %0d, lane %0d, latency %0.3f clocks, BER %0.2e", test_name,
               order[step-1], order[step], frame, lane, tb_link_stat("commit_latency"), errors);
      check(tb_link_stat("bits") > 0 && errors <= BER_TARGET, $sformatf(
            "BER %0.2e in the frame after the switch to %0d", errors, order[step]));
      check(tb_link_stat("format_mismatches") == 0, $sformatf(
            "the frame after the switch to %0d is decided in that format", order[step]));
      length = next_length;
    end
    $display("%s: commits on lanes 0x%0h, y boundary in the same beat %0d times, in the next %0d",
             test_name, lanes_seen, same_beat, next_beat);
    if (slips == 0) check_latency_window("across every switch");
    check_frames();
    check_model();
  endtask

  // One point of the BER curve of a format
  task automatic test_ber_point();
    real ber;
    real bits;
    if (link_format == 2 && pol_delay == 0) pol_delay = 16;
    use_case_impairments(esn0_db);
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    measure(measure_symbols, ber, bits);
    $display("ber_point: format %0d esn0 %0.1f ber %0.4e bits %0.0f", link_format, esn0_db, ber,
             bits);
    check(bits >= measure_symbols, "bits compared after frame sync");
    check_model();
  endtask

  // Timing lock from a random phase through a Doppler ramp. Every readout
  // of TR_PHASE gives the instant at which tr sampled a symbol, which the
  // channel's own sample and symbol times turn into a timing error. Symbol
  // index 0 lies in the ADC beat a total latency before the first output
  // beat, as the latency of the frame starts shows.
  task automatic test_timing_lock();
    int data;
    int slips;
    int low;
    int high;
    int phase;
    int samples;
    int settled;
    longint start;
    longint index;
    longint first_cycle;
    longint lock_index;
    longint indices[$];
    real errors[$];
    real sum;
    real square;
    real mean;
    real rms;
    real bound;
    longint total;
    if (!$value$plusargs("lock_bound=%f", bound)) bound = 0.15;
    if (!$value$plusargs("timing_symbols=%d", total)) total = 1000000;
    set("start_phase", real'($urandom_range(999)) / 1000.0);
    set("rate_ppm", real'($urandom_range(100)) - 50.0);
    set("rate_ramp_ppm", 2e-4);
    set("esn0_db", esn0_or(11.0));
    start_link();
    start = cycle;
    while (stream_start == 0 || cycle < stream_start) @(clock_done);
    first_cycle = stream_start - LATENCY;

    // Readouts over 10^6 symbols, or +timing_symbols
    while ((cycle - start) * SYM_L < total) begin
      reg_read("TR_PHASE", phase);
      reg_read("TR_PHASE_INDEX_LO", low);
      reg_read("TR_PHASE_INDEX_HI", high);
      index = ((longint'(high) & 64'hffff) << 32) | longint'(unsigned'(low));
      indices.push_back(index);
      errors.push_back(tb_timing_error(first_cycle, 256 * index + (longint'(phase) >>> 11)));
      wait_cycles(8);
    end

    // Steady offset and RMS over the second half, then the lock: the first
    // readout after which every error stays within the bound of that offset
    sum = 0.0;
    square = 0.0;
    samples = 0;
    for (int i = errors.size() / 2; i < errors.size(); i++) begin
      sum += errors[i];
      square += errors[i] * errors[i];
      samples++;
    end
    mean = sum / samples;
    rms = $sqrt(square / samples - mean * mean);
    lock_index = -1;
    settled = 0;
    for (int i = errors.size() - 1; i >= 0; i--) begin
      if (errors[i] - mean > bound || mean - errors[i] > bound) break;
      lock_index = indices[i];
      settled++;
    end
    $display("%s: %0d readouts, steady offset %0.4f symbol, RMS %0.4f symbol", test_name,
             errors.size(), mean, rms);
    $display("%s: within %0.2f symbol of the offset from symbol %0d on, %0d readouts", test_name,
             bound, lock_index, settled);
    check(settled > errors.size() / 2, "the timing error settles");
    check(lock_index >= 0 && lock_index <= 16384, $sformatf(
          "timing lock within 16384 symbols, took %0d", lock_index));
    check(rms <= 0.02, $sformatf("steady RMS timing error %0.4f symbol, at most 0.02", rms));
    reg_read("CNT_SLIP_DROP", slips);
    reg_read("CNT_SLIP_INSERT", data);
    check(slips == 0 && data == 0, $sformatf("no slip in %0d symbols", total));
    check(slip_marks == 0, "no slip mark on the output");
    check_model();
  endtask

  // Arm the next switch two frames ahead on both ends; returns the frame
  task automatic arm_switch(input int format, output int frame);
    int data;
    reg_read("FRAME", data);
    frame = (data + 2) & 'hffff;
    reg_write("FORMAT", format);
    reg_write("ARM_FRAME", frame);
    reg_write("CTRL", 32'h1);
  endtask

  // A D = 16 link at 18 dB unless +esn0_db is given, up for four frames.
  // 18 dB is the Es/N0 of the PM-16-QAM traffic run, because the chain
  // itself crosses the BER target near 17.3 dB.
  task automatic start_switch_link();
    pol_delay = 16;
    set("esn0_db", esn0_or(18.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
  endtask

  // Link up again, then the format and the BER over three frames
  task automatic check_reacquired(input string what);
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);
    tb_link_reset_counts();
    wait_cycles(3 * frame_len / N);
    check(tb_link_stat("format_mismatches") == 0, $sformatf("the receiver runs %s", what));
    check(tb_link_stat("bits") > 0 && tb_link_stat("ber") <= BER_TARGET, $sformatf(
          "BER %0.2e after reacquisition", tb_link_stat("ber")));
  endtask

  // Soft restart or loss of signal while the commit token is in flight
  task automatic test_inflight();
    string cause;
    // Status words are read whole and only some flags are tested
    /* verilator lint_off UNUSEDSIGNAL */
    int data;
    /* verilator lint_on UNUSEDSIGNAL */
    int frame;
    int waited;
    if (!$value$plusargs("cause=%s", cause)) cause = "restart";
    start_switch_link();

    // A short hold in the new set lets loss of signal act inside the flight
    reg_write("FE_LOS_HOLD", 4);
    arm_switch(1, frame);
    check(tb_link_arm(frame, 1, frame_len) == 0, "transmitter arms the switch");
    data   = 0;
    waited = 0;
    while (!data[6] && waited < 4 * frame_len / N) begin
      reg_read("STATUS", data);
      waited += 4;
    end
    check(data[6], "the token is seen in flight");
    if (cause == "los") begin
      set("los", 1);
      wait_cycles(200);
      set("los", 0);
    end else begin
      soft_restart();
    end
    reg_read("IRQ_STATUS", data);
    check(data[3] && !data[2], "the switch counts as committed and is not cancelled");
    check_reacquired("the new format after the restart");
    check_frames();
    check_model();
  endtask

  // A slip between a frame start and its report must not move the prediction
  task automatic test_late_report();
    int  mismatches;
    real seen;
    report_delay = 200;
    if (!$test$plusargs("frame_len=")) frame_len = 4096;
    set("esn0_db", 18.0);
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);

    // Each slip is timed from a frame start seen by the framer, so that it
    // falls between that start and its report when the report window is long
    for (int slip = 0; slip < 4; slip++) begin
      seen = tb_link_stat("frames_found");
      while (tb_link_stat("frames_found") == seen) @(clock_done);
      force_slip((slip % 2 == 0) ? 1 : -1);
      wait_cycles(2 * frame_len / N);
    end
    reg_read("CNT_REPORT_MISMATCH", mismatches);
    check(mismatches == 0, $sformatf(
          "%0d report mismatches after slips inside the report window", mismatches));
    check(slip_marks >= 4, "the forced slips reached the output");
    check_frames();
    check_model();
  endtask

  // Re-arm before insertion replaces, during flight is refused, after exit is accepted
  task automatic test_rearm();
    // Status words are read whole and only some flags are tested
    /* verilator lint_off UNUSEDSIGNAL */
    int data;
    /* verilator lint_on UNUSEDSIGNAL */
    int frame;
    int second;
    set("esn0_db", 24.0);
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    reg_write("IRQ_STATUS", 32'hfff);

    arm_switch(3, frame);
    reg_write("FORMAT", 1);
    reg_write("CTRL", 32'h1);
    check(tb_link_arm(frame, 1, frame_len) == 0, "transmitter arms the replacement");
    reg_read("IRQ_STATUS", data);
    check(!data[2] && !data[0], "a replaced arm is neither cancelled nor refused");

    data = 0;
    while (!data[6]) reg_read("STATUS", data);
    arm_switch(0, second);
    reg_read("IRQ_STATUS", data);
    check(data[0], "an arm during the flight is refused");
    wait_commit(frame, 5 * frame_len / N);
    check(tb_link_stat("last_commit_frame") == frame, $sformatf(
          "the replacement commits on frame %0d, last commit seen on %0.0f",
          frame,
          tb_link_stat(
              "last_commit_frame"
          )
          ));

    reg_write("IRQ_STATUS", 32'hfff);
    arm_switch(0, second);
    check(tb_link_arm(second, 0, frame_len) == 0, "transmitter arms the switch back");
    reg_read("STATUS", data);
    check(data[5] || data[6], "an arm after the flight is accepted");
    wait_commit(second, 5 * frame_len / N);
    check(tb_link_stat("last_commit_frame") == second, $sformatf(
          "the later arm commits on frame %0d, last commit seen on %0.0f",
          second,
          tb_link_stat(
              "last_commit_frame"
          )
          ));
    check_frames();
    check_model();
  endtask

  // Clocks from the clock_done at which a CTRL write starts to the clock in
  // which ctl takes its command
  localparam int COMMAND_LEAD = 3;

  // Clocks from the insertion of the token to the clock in which it is on
  // det's output
  localparam int DET_DELAY = ctl_latency(N) + eq_latency(N) + pal_latency(N) + foe_latency(N) +
      cpe_latency(N) + det_latency(N);

  // Clock in which the model's x tracker will process the start of a frame,
  // from its prediction once the frame is the next one, or -1. The link
  // must not slip before then.
  task automatic predict_start(input int frame, output longint at);
    longint start;
    longint countdown;
    at = -1;
    start = cycle;
    while (at < 0 && cycle - start <= 4 * longint'(frame_len) / SYM_L) begin
      countdown = longint'(tb_link_stat("model_ctl_x_countdown"));
      if (int'(tb_link_stat("model_ctl_x_number")) == frame && countdown >= SYM_L) begin
        at = cycle + 1 + countdown / SYM_L;
      end else begin
        @(clock_done);
      end
    end
    check(at >= 0, $sformatf("the model predicts the start of frame %0d", frame));
  endtask

  // A CTRL write whose command reaches ctl in the clock in which the model's
  // x tracker processes the start of a frame. The model's prediction held
  // for that clock is checked there. Returns the clock, or -1.
  task automatic ctrl_at_start(input int frame, input int value, output longint at);
    longint countdown;
    bit error;
    predict_start(frame, at);
    if (at < 0) return;
    wait_cycles(int'(at - longint'(COMMAND_LEAD) - cycle));
    fork
      apb_write_mirrored(tb_reg_addr("CTRL"), value, 4'hf, error);
      begin
        wait_cycles(COMMAND_LEAD - 1);
        countdown = longint'(tb_link_stat("model_ctl_x_countdown"));
        $display("%s: model ctl for cycle %0d: x frame %0.0f, countdown %0d, arm pending %0.0f",
                 test_name, cycle + 1, tb_link_stat("model_ctl_x_number"), countdown,
                 tb_link_stat("model_ctl_arm_pending"));
        check(int'(tb_link_stat("model_ctl_x_number")) == frame && countdown >= 0 &&
                  countdown < SYM_L && tb_link_stat("model_ctl_arm_pending") != 0,
              $sformatf("the start of armed frame %0d is in the beat of cycle %0d", frame, at));
        wait_cycles(1);
        $display("%s: model ctl status after cycle %0d: committed %0.0f, refused %0.0f, late %0.0f",
                 test_name, cycle, tb_link_stat("model_ctl_committed"),
                 tb_link_stat("model_ctl_arm_refused"), tb_link_stat("model_ctl_arm_late"));
      end
    join
    check(!error && command_cycle == at, $sformatf(
          "the CTRL write reaches ctl in cycle %0d, aimed at %0d", command_cycle, at));
  endtask

  // A second arm whose command reaches ctl in the clock in which the token
  // of a pending arm is inserted is refused, and the token still goes on the
  // start of the armed frame. The second arm names a frame ahead, then the
  // armed frame itself.
  task automatic test_arm_insertion();
    // Status words are read whole and only some flags are tested
    /* verilator lint_off UNUSEDSIGNAL */
    int data;
    /* verilator lint_on UNUSEDSIGNAL */
    int frame;
    int format;
    int second;
    longint at;
    start_switch_link();

    format = 0;
    for (int round = 0; round < 2; round++) begin
      reg_write("IRQ_STATUS", 32'hfff);
      format = 1 - format;
      arm_switch(format, frame);
      check(tb_link_arm(frame, format, frame_len) == 0, "transmitter arms the switch");
      second = round == 0 ? (frame + 2) & 'hffff : frame;
      reg_write("ARM_FRAME", second);
      ctrl_at_start(frame, 1, at);
      if (at < 0) break;
      irq_status_check();
      reg_read("IRQ_STATUS", data);
      check(data[0] && !data[1] && data[3], $sformatf(
            "an arm of frame %0d at the insertion of frame %0d is refused, IRQ_STATUS 0x%03x",
            second, frame, data));
      wait_commit(frame, 2 * frame_len / N);
      check(tb_link_stat("last_commit_frame") == frame, $sformatf(
            "frame %0d starts with the commit mark, last commit on %0.0f", frame,
            tb_link_stat("last_commit_frame")));
      wait_cycles(2 * frame_len / N);
      reg_read("STATUS", data);
      check(!data[5] && !data[6], "nothing pending or in flight after the commit");
      tb_link_reset_counts();
      wait_cycles(3 * frame_len / N);
      check(tb_link_stat("format_mismatches") == 0, "the receiver runs the armed format");
    end
    check_frames();
    check_model();
  endtask

  // Soft restarts (or losses of signal, +cause=los) that take the link out of
  // ACQ_UP in the clock in which the token is on det's output and in each
  // later clock while it is in dif. The flight ends by the force, with no
  // COMMIT_DONE. A loss of signal is aimed by its delay to the exit, which
  // the model shows on a first loss before the switches.
  task automatic test_exit_in_dif();
    // Status words are read whole and only some flags are tested
    /* verilator lint_off UNUSEDSIGNAL */
    int data;
    /* verilator lint_on UNUSEDSIGNAL */
    string cause;
    int frame;
    int format;
    int done_pulses;
    longint start;
    longint lead;
    longint insert_cycle;
    longint det_cycle;
    longint exit_cycle;
    if (!$value$plusargs("cause=%s", cause)) cause = "restart";
    start_switch_link();

    lead = longint'(COMMAND_LEAD);
    if (cause == "los") begin
      start = cycle;
      set("los", 1);
      while (tb_link_stat("model_ctl_acq") != 0 && cycle - start < longint'(link_timeout)) begin
        @(clock_done);
      end
      lead = cycle - start;
      $display("%s: the model leaves ACQ_UP %0d clocks after the signal is removed", test_name,
               lead);
      wait_cycles(200);
      set("los", 0);
      bring_up(link_timeout);
      wait_cycles(4 * frame_len / N);
    end

    format = 0;
    for (int offset = 0; offset < dif_latency(N); offset++) begin
      reg_write("IRQ_STATUS", 32'hfff);
      format = 1 - format;
      arm_switch(format, frame);
      check(tb_link_arm(frame, format, frame_len) == 0, "transmitter arms the switch");
      predict_start(frame, insert_cycle);
      det_cycle = insert_cycle + longint'(DET_DELAY);
      exit_cycle = det_cycle + longint'(offset);
      check(insert_cycle >= 0 && exit_cycle - lead > cycle, $sformatf(
            "the exit in cycle %0d can be aimed from cycle %0d", exit_cycle, cycle));
      if (insert_cycle < 0 || exit_cycle - lead <= cycle) break;
      done_pulses = 0;
      fork
        begin
          wait_cycles(int'(exit_cycle - lead - cycle));
          if (cause == "los") begin
            set("los", 1);
            wait_cycles(int'(lead) + 200);
            set("los", 0);
          end else begin
            soft_restart();
            check(command_cycle == exit_cycle, $sformatf(
                  "the soft restart reaches ctl in cycle %0d, aimed at %0d", command_cycle,
                  exit_cycle));
          end
        end
        while (cycle < exit_cycle + longint'(dif_latency(N)) + 2) begin
          @(clock_done);
          if (cycle == insert_cycle - 1 || cycle == insert_cycle) begin
            check(tb_link_stat("model_ctl_in_flight") == (cycle == insert_cycle ? 1 : 0), $sformatf(
                  "the model inserts the token of frame %0d in cycle %0d", frame, insert_cycle));
          end
          if (cycle >= det_cycle - 2 && cycle <= exit_cycle) begin
            $display("%s: model after cycle %0d: det commit %0.0f, in flight %0.0f, acq %0.0f",
                     test_name, cycle, tb_link_stat("model_ctl_det_commit"),
                     tb_link_stat("model_ctl_in_flight"), tb_link_stat("model_ctl_acq"));
          end
          if (cycle == det_cycle - 2) begin
            check(tb_link_stat("model_ctl_det_commit") == 0, $sformatf(
                  "the token is not on det's output in cycle %0d", det_cycle - 1));
          end
          if (cycle == det_cycle - 1) begin
            check(tb_link_stat("model_ctl_det_commit") != 0 &&
                      tb_link_stat("model_ctl_in_flight") != 0,
                  $sformatf("the token is on det's output in cycle %0d", det_cycle));
          end
          if (cycle == exit_cycle - 1) begin
            check(tb_link_stat("model_ctl_acq") == 5 && tb_link_stat("model_ctl_in_flight") != 0,
                  "the link is up with the token in flight before the exit");
          end
          if (cycle == exit_cycle) begin
            check(tb_link_stat("model_ctl_acq") == 0, $sformatf(
                  "the link leaves ACQ_UP in cycle %0d, %0d after the token is on det's output",
                  exit_cycle, offset));
          end
          if (tb_link_stat("model_ctl_commit_done") != 0) done_pulses++;
        end
      join
      check(done_pulses == 0, "the model pulses no commit_done");
      irq_status_check();
      reg_read("IRQ_STATUS", data);
      check(data[3] && !data[4] && !data[2], $sformatf(
            "an exit %0d clocks after det's output commits, no COMMIT_DONE, IRQ_STATUS 0x%03x",
            offset, data));
      check_reacquired("the new format after the exit");
    end
    check_frames();
    check_model();
  endtask

  // Waits up to a number of clocks for the framer to find a frame
  task automatic wait_frame(input int frame, input int timeout);
    longint start;
    start = cycle;
    while (int'(tb_link_stat(
        "last_frame"
    )) != frame && cycle - start < longint'(timeout)) begin
      @(clock_done);
    end
  endtask

  // Waits up to a number of clocks for a commit mark on a frame
  task automatic wait_commit(input int frame, input int timeout);
    longint start;
    start = cycle;
    while (tb_link_stat(
        "last_commit_frame"
    ) != frame && cycle - start < longint'(timeout)) begin
      @(clock_done);
    end
  endtask

  // The commit record of csr against the output stream: the lane where the
  // framer found the committed frame, and N times its beat index since the
  // stream started plus that lane
  task automatic check_commit_record(input int frame);
    int lane;
    int index_lo;
    int index_hi;
    longint index;
    longint expected;
    reg_read("COMMIT_LANE", lane);
    reg_read("COMMIT_INDEX_LO", index_lo);
    reg_read("COMMIT_INDEX_HI", index_hi);
    index = ((longint'(index_hi) & 64'hffff) << 32) | longint'(unsigned'(index_lo));
    expected = N * (longint'(tb_link_stat("commit_cycle")) - stream_start) +
        longint'(tb_link_stat("commit_lane"));
    check(lane == int'(tb_link_stat("commit_lane")), $sformatf(
          "COMMIT_LANE %0d, frame %0d found on lane %0.0f", lane, frame, tb_link_stat("commit_lane")
          ));
    check(index == expected, $sformatf(
          "COMMIT_INDEX %0d, frame %0d found at output index %0d", index, frame, expected));
  endtask

  // A commit must not move the output by a symbol: the latency of the
  // committed frame start against the frame before it
  task automatic check_commit_latency(input real earlier, input string what);
    real after;
    real delta;
    after = tb_link_stat("commit_latency");
    delta = (after - earlier) * N;
    if (delta < 0.0) delta = -delta;
    check(delta <= 0.5, $sformatf(
          "latency %0.3f clocks across %s, %0.3f before", after, what, earlier));
  endtask

  // Latency of the found frames over the window, against LATENCY
  task automatic check_latency_window(input string what);
    real low;
    real high;
    low  = tb_link_stat("latency_min");
    high = tb_link_stat("latency_max");
    $display("%s: latency %0.3f to %0.3f clocks over %0.0f frames %s", test_name, low, high,
             tb_link_stat("latency_frames"), what);
    check(tb_link_stat("latency_frames") > 0, $sformatf("latency measured %s", what));
    check((high - low) * N <= 0.5, $sformatf(
          "latency steady within half a symbol %s, %0.3f to %0.3f clocks", what, low, high));
    check(low >= real'(LATENCY) - 1.0 && high <= real'(LATENCY) + 1.0, $sformatf(
          "latency %0.3f to %0.3f clocks %s, LATENCY %0d", low, high, what, LATENCY));
  endtask

  // Commits of a new frame length in PM-QPSK, each on the first symbol of
  // its frame, until the frame start has been on every lane
  task automatic test_commit();
    int base;
    int length;
    int frame;
    int next;
    int data;
    int lane;
    int target;
    int arms;
    real earlier;
    bit [MAX_SYM_PER_CLK-1:0] lanes_seen;

    // Every length is 1 mod N, so frame f + 1 starts one lane after frame f
    base = N * (report_delay + int'(LATENCY) + 24);
    frame_len = base + 1;
    set("esn0_db", esn0_or(16.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    tb_link_reset_counts();
    set("latency_reset", 1);

    lanes_seen = '0;
    for (arms = 0; arms < 3 * N && lanes_seen[N-1:0] != {N{1'b1}}; arms++) begin
      length = (arms % 2 == 0) ? base + 1 + N : base + 1;
      target = arms % N;
      reg_read("FRAME", data);
      next = data & 'hffff;
      frame = (next + 2) & 'hffff;
      lane = (int'(tb_link_stat("last_frame_lane")) + (frame - int'(tb_link_stat("last_frame")))) %
          N;
      while (lane != target) begin
        frame = (frame + 1) & 'hffff;
        lane  = (lane + 1) % N;
      end
      reg_write("FRAME_LEN", length);
      reg_write("FORMAT", 0);
      reg_write("ARM_FRAME", frame);
      reg_write("CTRL", 32'h1);
      check(tb_link_arm(frame, 0, length) == 0, "transmitter arms the new length");
      reg_read("STATUS", data);
      check(data[5], $sformatf("arm of frame %0d is pending", frame));
      earlier = tb_link_stat("latency");
      wait_commit(frame, (N + 4) * (frame_len + N) / N);
      check(tb_link_stat("last_commit_frame") == frame, $sformatf(
            "commit lands on the first symbol of frame %0d, last commit on %0.0f",
            frame,
            tb_link_stat(
                "last_commit_frame"
            )
            ));
      if (tb_link_stat("last_commit_frame") != frame) break;
      lanes_seen[int'(tb_link_stat("commit_lane"))] = 1'b1;
      check_commit_record(frame);
      check_commit_latency(earlier, $sformatf("the commit on frame %0d", frame));
      wait_cycles(2 * length / N);
    end
    check(lanes_seen[N-1:0] == {N{1'b1}}, $sformatf(
          "commits on every start lane, seen 0x%0h after %0d arms", lanes_seen, arms));
    check_latency_window("across the commits");
    check_frames();
    check_model();
  endtask

  // Arm rules in PM-QPSK: a re-arm before insertion replaces, an arm in
  // flight is refused, an arm after the flight is accepted, an arm for a
  // passed or imminent frame is late, and a disarm cancels
  task automatic test_arm_rules();
    int  data;
    int  frame;
    int  late;
    int  count;
    int  length_a;
    int  length_b;
    int  waited;
    real commits;
    length_a = frame_len + 2 * N;
    length_b = frame_len + N + 1;
    set("esn0_db", esn0_or(16.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    reg_write("IRQ_STATUS", 32'hfff);

    // Replacement of a pending arm
    reg_write("FRAME_LEN", length_a);
    arm_switch(0, frame);
    reg_write("FRAME_LEN", length_b);
    reg_write("CTRL", 32'h1);
    check(tb_link_arm(frame, 0, length_b) == 0, "transmitter arms the replacement");
    reg_read("IRQ_STATUS", data);
    check(data[2:0] == 3'b000, $sformatf(
          "a replaced arm is neither cancelled, late nor refused, IRQ_STATUS 0x%03x", data));

    // A late arm leaves the pending one
    reg_write("FRAME_LEN", frame_len);
    reg_read("FRAME", data);
    late = (data - 1) & 'hffff;
    reg_write("ARM_FRAME", late);
    reg_write("CTRL", 32'h1);
    reg_read("IRQ_STATUS", data);
    check(data[1] && !data[0], $sformatf("an arm of passed frame %0d is late", late));
    reg_read("STATUS", data);
    check(data[5], "the earlier arm stays pending after a late arm");
    reg_read("FRAME", data);
    check(((data >> 16) & 'hffff) == frame, $sformatf(
          "PEND_FRAME %0d stays on frame %0d after a late arm", (data >> 16) & 'hffff, frame));

    // An arm in flight is refused
    reg_write("IRQ_STATUS", 32'hfff);
    reg_write("ARM_FRAME", (frame + 2) & 'hffff);
    data   = 0;
    waited = 0;
    while (!data[6] && waited < 4 * frame_len / N) begin
      reg_read("STATUS", data);
      waited += 4;
    end
    check(data[6], "the token is seen in flight");
    reg_write("CTRL", 32'h1);
    reg_read("IRQ_STATUS", data);
    check(data[0] && data[3], $sformatf(
          "an arm during the flight is refused, IRQ_STATUS 0x%03x", data));
    reg_read("CNT_ARM_REFUSED", count);
    check(count >= 1, "the refused arm is counted");
    wait_commit(frame, 2 * frame_len / N);
    check(tb_link_stat("last_commit_frame") == frame, $sformatf(
          "the replacement commits on frame %0d, last commit on %0.0f",
          frame,
          tb_link_stat(
              "last_commit_frame"
          )
          ));
    wait_cycles(2 * length_b / N);
    reg_read("STATUS", data);
    check(!data[5] && !data[6], "nothing pending or in flight after the refused arm");

    // After the flight an arm is accepted and commits
    reg_write("IRQ_STATUS", 32'hfff);
    arm_switch(0, frame);
    check(tb_link_arm(frame, 0, frame_len) == 0, "transmitter arms the switch back");
    reg_read("IRQ_STATUS", data);
    check(data[2:0] == 3'b000, "an arm after the flight is accepted");
    wait_commit(frame, 3 * length_b / N);
    check(tb_link_stat("last_commit_frame") == frame, $sformatf(
          "the later arm commits on frame %0d", frame));

    // An arm for the next frame inside the pipeline latency is late
    wait_cycles(frame_len / N);
    reg_write("IRQ_STATUS", 32'hfff);
    reg_read("FRAME", data);
    late = data & 'hffff;
    while ((data & 'hffff) == late) reg_read("FRAME", data);
    late = data & 'hffff;
    reg_write("ARM_FRAME", late);
    wait_cycles(frame_len / N - int'(LATENCY) / 2 - 16);
    reg_write("CTRL", 32'h1);
    reg_read("IRQ_STATUS", data);
    check(data[1] && !data[0], $sformatf(
          "an arm of frame %0d inside the latency is late, IRQ_STATUS 0x%03x", late, data));
    reg_read("CNT_ARM_LATE", count);
    check(count >= 2, $sformatf("both late arms are counted, CNT_ARM_LATE %0d", count));

    // A disarm cancels, and the frame passes without a commit
    reg_write("IRQ_STATUS", 32'hfff);
    commits = tb_link_stat("commit_frames");
    arm_switch(0, frame);
    reg_write("CTRL", 32'h2);
    reg_read("IRQ_STATUS", data);
    check(data[2], "a disarm cancels the pending arm");
    wait_cycles(4 * frame_len / N);
    check(tb_link_stat("commit_frames") == commits, "no commit after a disarm");
    reg_read("IRQ_STATUS", data);
    check(!data[3], "no COMMITTED after a disarm");
    check_frames();
    check_model();
  endtask

  // An outage while an arm is pending and the far end changes its setting:
  // the arm is cancelled, and load-now brings the link up on the new setting
  task automatic test_outage();
    int  data;
    int  frame;
    int  new_format;
    int  new_len;
    real commits;
    if (!$value$plusargs("new_format=%d", new_format)) new_format = 0;
    new_len = new_format == 0 ? frame_len + N + 3 : frame_len;
    set("esn0_db", esn0_or(new_format == 0 ? 14.0 : 20.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    reg_write("IRQ_STATUS", 32'hfff);

    // A stale arm far ahead
    reg_read("FRAME", data);
    frame = (data + 8) & 'hffff;
    reg_write("ARM_FRAME", frame);
    reg_write("CTRL", 32'h1);
    commits = tb_link_stat("commit_frames");

    set("los", 1);
    wait_cycles(1000);
    reg_read("IRQ_STATUS", data);
    check(data[2] && data[7] && data[8], $sformatf(
          "loss of signal cancels the arm and takes the link down, IRQ_STATUS 0x%03x", data));

    // The far end changes during the outage
    frame = (int'(tb_link_stat("tx_frame")) + 1) & 'hffff;
    check(tb_link_arm(frame, new_format, new_len) == 0, "far end changes its setting");
    while (int'(tb_link_stat("tx_frame")) != ((frame + 1) & 'hffff)) @(clock_done);
    reg_write("FORMAT", new_format);
    reg_write("FRAME_LEN", new_len);
    reg_write("CTRL", 32'h4);
    reg_read("IRQ_STATUS", data);
    check(data[5] && !data[0], $sformatf(
          "load-now in the outage is applied, IRQ_STATUS 0x%03x", data));
    set("los", 0);
    bring_up(link_timeout);
    wait_cycles(2 * new_len / N);
    tb_link_reset_counts();
    wait_cycles(3 * new_len / N);
    check(tb_link_stat("format_mismatches") == 0, "the receiver runs the far end's format");
    check(tb_link_stat("bits") > 0 && tb_link_stat("ber") <= BER_TARGET, $sformatf(
          "BER %0.2e after reacquisition", tb_link_stat("ber")));
    check(tb_link_stat("commit_frames") == commits, "the cancelled arm never commits");
    check_frames();
    check_model();
  endtask

  // Output index of the beat leaving tr now, from the output beat of this clock
  function automatic longint tr_index();
    longint stages;
    stages = longint'(total_latency(N)) - longint'(fe_latency(N)) - longint'(cdc_latency(N)) -
        longint'(tr_latency(N));
    return SYM_L * (cycle - stream_start + stages);
  endfunction

  // Waits for the next slip mark on the output; returns its index or -1
  task automatic wait_slip(input longint timeout, output longint index);
    longint count;
    longint start;
    count = slip_marks;
    start = cycle;
    while (slip_marks == count && cycle - start < timeout) @(clock_done);
    index = slip_marks == count ? -1 : last_slip_index;
  endtask

  // Switches armed across slips on a delayed link. The symbol rate is held
  // beyond the synthesizer range, so the Farrow phase drifts at a steady
  // rate and tr slips once per period, which is measured from the output.
  // Each switch frame gets the length that puts the start of the next one at
  // a chosen distance from the next predicted slip. The distances cycle
  // through the beats before the boundary beat, the boundary beat itself,
  // the D symbols up to the y boundary, and the beats after it.
  task automatic test_slip_switch();
    int direction;
    int max_slips;
    bit [1:0] kind;
    int next_kind;
    int data;
    int count;
    int frame;
    int length;
    int seen[4];
    longint offsets[4];
    longint need;
    longint period;
    longint boundary;
    longint next_boundary;
    longint predicted;
    longint slip_index;
    longint commit_index;
    longint previous_commit;
    longint previous_length;
    longint shift;
    longint either;
    longint expected;
    longint anchor;
    longint periods;
    longint aimed;
    longint late;
    longint late_sum;
    longint late_count;
    longint aimed_next;
    longint correction;
    longint start;
    longint first;
    longint second;
    longint commits_before;
    bit header_hit;
    bit all_slips;
    real synth_ppm;
    real excess;
    real errors;
    string kinds[4] = '{"before the boundary beat", "in the boundary beat", "inside D", "after D"};

    if (!$value$plusargs("slip_direction=%d", direction)) direction = 1;
    if (!$value$plusargs("max_slips=%d", max_slips)) max_slips = 32;
    if (!$test$plusargs("pol_delay=")) pol_delay = 32;
    all_slips = $test$plusargs("all_slips");

    // Consecutive switch frames must leave room for the flight and the arm
    need = SYM_L * (2 * LATENCY + 60);
    frame_len = N * (report_delay + int'(LATENCY) + 8);
    offsets = '{-2 * SYM_L, 0, (longint'(pol_delay) + 1) / 2, longint'(pol_delay) + 2 * SYM_L};
    set("esn0_db", esn0_or(30.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);

    // Into the synthesizer's limit, then a steady drift of one slip per 1.5
    // times the room a switch needs
    set("rate_target_ppm", direction * SLIP_RATE_PPM);
    set("rate_slew_ppm", 0.2);
    start = cycle;
    while (tb_link_stat(
        "rate_ppm"
    ) != direction * SLIP_RATE_PPM && cycle - start < 4 * SLIP_TIMEOUT)
      @(clock_done);
    wait_cycles(4000);
    reg_read("SYNTH_WORD", data);
    synth_ppm = (real'(data) - 8388608.0) * 1e6 / 4294967296.0;
    excess = 1e6 / (1.5 * real'(need));
    set("rate_ppm", synth_ppm + direction * excess);
    wait_slip(4 * SLIP_TIMEOUT, first);
    wait_slip(4 * SLIP_TIMEOUT, first);
    wait_slip(4 * SLIP_TIMEOUT, second);
    check(first >= 0 && second >= 0, "the steady drift slips");
    if (first < 0 || second < 0) return;
    period = second - first;
    slip_index = second;
    anchor = second;
    $display("%s: synthesizer at %0.1f ppm, drift %0.1f ppm, one slip per %0d symbols", test_name,
             synth_ppm, excess, period);

    // The first switch frame is any far enough ahead
    boundary = N * (longint'(tb_link_stat("last_frame_cycle")) - stream_start) +
        longint'(tb_link_stat("last_frame_lane"));
    frame = int'(tb_link_stat("last_frame"));
    while (boundary < tr_index() + SYM_L * LATENCY + 40 * SYM_L) begin
      boundary += longint'(frame_len);
      frame = (frame + 1) & 'hffff;
    end
    previous_commit = -1;
    previous_length = 0;
    late_sum = 0;
    late_count = 0;
    aimed = 0;
    aimed_next = 0;
    seen = '{0, 0, 0, 0};

    for (int step = 0; step < max_slips; step++) begin
      if (!all_slips && seen[0] != 0 && seen[1] != 0 && seen[2] != 0 && seen[3] != 0) break;

      // The next switch frame starts at the target distance before the
      // next slip that leaves room, and this frame's length puts it there
      next_kind = step % 4;
      for (int other = 0; other < 4 && seen[next_kind] != 0 && !all_slips; other++) begin
        next_kind = (next_kind + 1) % 4;
      end
      // The slips so far came late_sum / late_count symbols after the plain
      // period predicted them
      correction = late_count > 0 ? late_sum / late_count : 0;
      predicted  = slip_index + period + correction;
      while (predicted - offsets[next_kind] - boundary < need) predicted += period;
      next_boundary = predicted - offsets[next_kind];
      shift = 0;
      for (longint slip = slip_index; slip <= next_boundary; slip += period) begin
        if (slip > boundary) shift++;
      end
      length = int'(next_boundary - boundary + shift * longint'(direction));
      aimed_next = predicted - correction;

      reg_write("FRAME_LEN", length);
      reg_write("FORMAT", 0);
      reg_write("ARM_FRAME", frame);
      reg_write("CTRL", 32'h1);
      check(tb_link_arm(frame, 0, length) == 0, "transmitter arms the switch");
      reg_read("STATUS", data);
      if (!data[5]) begin
        reg_read("IRQ_STATUS", data);
        reg_read("CNT_REPORT_MISMATCH", count);
        check(1'b0, $sformatf(
              "arm of frame %0d is pending, IRQ_STATUS 0x%03x, %0d report mismatches",
              frame,
              data,
              count
              ));
        break;
      end
      tb_link_reset_counts();

      // The commit, then the output past the slip near it
      commits_before = commit_marks;
      start = cycle;
      while (commit_marks == commits_before && cycle - start < 2 * need / SYM_L + 1000) begin
        @(clock_done);
      end
      check(commit_marks == commits_before + 1, $sformatf(
            "the commit of frame %0d reaches the output", frame));
      if (commit_marks != commits_before + 1) break;
      commit_index = last_commit_index;
      wait_cycles(int'(offsets[3] / SYM_L) + 8);

      // The commit against the last one, the transmitter's length and the
      // slips between them
      if (previous_commit >= 0) begin
        // A drop marked on a frame start may have taken the frame's first
        // symbol or the one before it, so either count is right there
        shift  = 0;
        either = 0;
        foreach (slip_log[i]) begin
          if (slip_log[i] > previous_commit && slip_log[i] < commit_index) shift++;
          if (direction > 0 && (slip_log[i] == previous_commit || slip_log[i] == commit_index)) begin
            either++;
          end
        end
        expected = previous_commit + previous_length - shift * longint'(direction);
        check(commit_index <= expected && commit_index >= expected - either, $sformatf(
              "commit of frame %0d at %0d, %0d after the last with %0d slips between, length %0d",
              frame,
              commit_index,
              commit_index - previous_commit,
              shift,
              previous_length
              ));
      end

      // Where the nearest slip fell against the x boundary beat and the y boundary
      slip_index = -1;
      foreach (slip_log[i]) begin
        if (slip_index < 0 || (slip_log[i] - commit_index) * (slip_log[i] - commit_index) <
            (slip_index - commit_index) * (slip_index - commit_index)) begin
          slip_index = slip_log[i];
        end
      end
      if (slip_index / SYM_L < commit_index / SYM_L) kind = 0;
      else if (slip_index / SYM_L == commit_index / SYM_L) kind = 1;
      else if (slip_index <= commit_index + longint'(pol_delay)) kind = 2;
      else kind = 3;
      if (slip_index - commit_index >= -4 * SYM_L &&
          slip_index - commit_index <= longint'(pol_delay) + 4 * SYM_L) begin
        seen[kind]++;
      end
      $display("%s: slip at %0d, commit of frame %0d at %0d (predicted %0d), offset %0d, %s",
               test_name, slip_index, frame, commit_index, boundary, slip_index - commit_index,
               kinds[kind]);

      // The framer finds the frame with the commit mark on its first
      // symbol, unless a drop or the pair erased D symbols before a drop fell
      // inside its 64-bit header
      header_hit = direction > 0 && ((slip_index >= commit_index && slip_index < commit_index + 16) ||
                                     (slip_index - longint'(pol_delay) >= commit_index &&
                                      slip_index - longint'(pol_delay) < commit_index + 16));
      if (!header_hit) begin
        check(tb_link_stat("last_commit_frame") == frame, $sformatf(
              "the framer finds frame %0d with the commit mark, slip %0d symbols away",
              frame,
              slip_index - commit_index
              ));
      end
      errors = tb_link_stat("symbol_errors");
      check(errors <= 16, $sformatf("%0.0f symbol errors around a slip and a switch", errors));

      // A slip that comes later than the marks seen so far leaves the one a
      // period before as the nearest, so the lateness is taken modulo the
      // period. Otherwise one such step drags the mean a whole period early.
      if (step > 0) begin
        late = slip_index - aimed;
        while (late > period / 2) late -= period;
        while (late < -period / 2) late += period;
        late_sum += late;
        late_count++;
      end

      // The period from every slip since the first, which the marks give to
      // within a beat
      periods = (slip_index - anchor + period / 2) / period;
      if (periods > 0) period = (slip_index - anchor + periods / 2) / periods;

      // The next switch frame, from where this one really started
      previous_commit = commit_index;
      previous_length = longint'(length);
      shift = 0;
      if (slip_index > commit_index) shift = longint'(direction);
      boundary = commit_index + longint'(length) - shift;
      frame = (frame + 1) & 'hffff;
      aimed = aimed_next;
    end
    foreach (seen[i]) begin
      $display("%s: %0d slips %s", test_name, seen[i], kinds[i]);
      check(seen[i] > 0, $sformatf("a slip %s of a switch", kinds[i]));
    end
    check_frames();
    check_model();
  endtask

  // Symbol index of the beat on ctl's output now, from SYM_COUNT
  task automatic read_sym_count(output longint count);
    int low;
    int high;
    reg_read("SYM_COUNT_LO", low);
    reg_read("SYM_COUNT_HI", high);
    count = ((longint'(high) & 64'hffff) << 32) | longint'(unsigned'(low));
  endtask

  task automatic arm_capture(input longint index, input int config_word);
    reg_write("CAPTURE_CONFIG", config_word);
    reg_write("CAPTURE_INDEX_LO", int'(index));
    reg_write("CAPTURE_INDEX_HI", int'(index >> 32));
    reg_write("CAPTURE_CTRL", 32'h1);
  endtask

  // Waits for STATE to reach a value; returns the last status read
  task automatic wait_capture_state(input int state, input int timeout, output int status);
    longint start;
    start  = cycle;
    status = -1;
    while (cycle - start < longint'(timeout)) begin
      reg_read("CAPTURE_STATUS", status);
      if ((status & 3) == state) return;
    end
  endtask

  // Captured cpe output against the output stream: the words are decided by
  // the reference demapper and must give the output's bits symbol for
  // symbol. Words 1 to words - 1 are read, word 0 sets the references.
  task automatic check_capture(input longint index, input int words, input string what);
    int data;
    int bits;
    bit error;
    bit skip;
    int compared;
    int differ;
    tb_capture_restart();
    compared = 0;
    differ = 0;
    skip = 1'b1;
    for (int k = 0; k < words; k++) begin
      longint at;
      at = index + longint'(k);
      apb_access(1'b0, 32'h8000 + 4 * k, 0, '0, data, error);
      check(!error, $sformatf("capture word %0d reads without PSLVERR", k));
      bits = tb_capture_decide(link_format, data);

      // A zero component has no sign, and an erased symbol was never sent, so
      // neither they nor the symbol after them are compared
      if (!kept_bits.exists(
              at
          ) || kept_erased[at] || data[7:0] == 0 || data[15:8] == 0 || data[23:16] == 0 ||
              data[31:24] == 0) begin
        skip = 1'b1;
        continue;
      end
      if (!skip) begin
        compared++;
        if (bits != kept_bits[at]) begin
          if (differ < 4) begin
            $display("%s: capture word %0d (index %0d) 0x%08x decides 0x%02x, output 0x%02x",
                     test_name, k, at, data, bits, kept_bits[at]);
          end
          differ++;
        end
      end
      skip = 1'b0;
    end
    $display("%s: %0d captured symbols compared with the output %s, %0d differ", test_name,
             compared, what, differ);
    check(compared > words * 9 / 10, $sformatf("most captured symbols compared %s", what));
    check(differ == 0, $sformatf("%0d captured symbols differ from the output %s", differ, what));
  endtask

  // The capture of the cpe output at random indices with the trigger off
  // lane 0, a past index, and reset and soft restart in mid-capture, each
  // with an access in the first clock after it
  task automatic test_capture();
    int status;
    int data;
    int rounds;
    bit error;
    longint now;
    longint index;
    if (!$value$plusargs("captures=%d", rounds)) rounds = 2;
    if (!$test$plusargs("pol_delay=")) pol_delay = 16;
    set("esn0_db", esn0_or(16.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);

    // Captures compared with the output, the first read whole
    for (int round = 0; round < rounds; round++) begin
      read_sym_count(now);
      index = now + longint'(2000) + longint'($urandom_range(4000));
      if (index % SYM_L == 0) index += longint'(1) + longint'($urandom_range(N - 2));
      keep_from = index;
      keep_to   = index + 4096;
      kept_bits.delete();
      kept_erased.delete();

      // The first capture replaces one that still waits far ahead
      if (round == 0) begin
        arm_capture(now + 100000, 32'h01);
        reg_read("CAPTURE_STATUS", status);
        check(status == 1, $sformatf("capture at %0d waits, CAPTURE_STATUS 0x%02x", now + 100000,
                                     status));
      end
      arm_capture(index, 32'h01);
      reg_read("CAPTURE_STATUS", status);
      check(status == 1, $sformatf("capture at %0d waits, CAPTURE_STATUS 0x%02x", index, status));
      wait_capture_state(3, 3 * 4096 / N + 4000, status);
      check(status == 3, $sformatf("capture at %0d is done, CAPTURE_STATUS 0x%02x", index, status));
      if (status != 3) continue;
      wait_cycles(int'(LATENCY) + 8);
      check_capture(index, round == 0 ? 4096 : 256, $sformatf(
                    "from index %0d, lane %0d", index, index % SYM_L));
    end
    keep_to = 0;

    // An index already past the tap is refused, and the data is then unreadable
    // SYM_COUNT is ctl's index, which runs ahead of the cpe tap by the
    // latency from ctl to cpe, so the past index lies the whole latency back
    read_sym_count(now);
    arm_capture(now - SYM_L * LATENCY, 32'h01);
    reg_read("CAPTURE_STATUS", status);
    check(status == 'h10, $sformatf("a past index is refused, CAPTURE_STATUS 0x%02x", status));
    apb_access(1'b0, 32'h8000, 0, '0, data, error);
    check(error, "capture data after a refusal ends with PSLVERR");

    // Soft restart while waiting and while filling
    read_sym_count(now);
    arm_capture(now + 100000, 32'h01);
    wait_capture_state(1, 64, status);
    apb_access(1'b0, 32'h8000, 0, '0, data, error);
    check(error, "capture data while waiting ends with PSLVERR");
    soft_restart_then_read("CAPTURE_STATUS", status);
    check(status == 'h20, $sformatf(
          "a soft restart while waiting cancels, CAPTURE_STATUS 0x%02x in the next clock", status));
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);
    read_sym_count(now);
    arm_capture(now + 2000, 32'h01);
    wait_capture_state(2, 2000 / N + 200, status);
    check(status == 2, $sformatf("the capture fills, CAPTURE_STATUS 0x%02x", status));
    soft_restart_then_read("CAPTURE_STATUS", status);
    check(status == 'h20, $sformatf(
          "a soft restart while filling cancels, CAPTURE_STATUS 0x%02x in the next clock", status));

    // An arm in the gap after a restart counts from the first beat
    reg_write("CAPTURE_INDEX_LO", 0);
    reg_write("CAPTURE_INDEX_HI", 0);
    soft_restart_then_access("CAPTURE_CTRL", 1'b1, 1, data);
    reg_read("CAPTURE_STATUS", status);
    check(status == 1 || status == 2, $sformatf(
          "an arm of index 0 in the gap after a restart is accepted, 0x%02x", status));
    wait_capture_state(3, 3 * 4096 / N + 4000, status);
    check(status == 3, $sformatf("the capture from index 0 is done, 0x%02x", status));

    // A completed capture stays readable through a soft restart
    soft_restart_then_read("CAPTURE_STATUS", status);
    check(status == 3, $sformatf("DONE survives a soft restart, CAPTURE_STATUS 0x%02x", status));
    apb_access(1'b0, 32'h8000 + 4 * 4095, 0, '0, data, error);
    check(!error, "the last captured word is readable after the restart");
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);

    // Reset while waiting, and an access in the first clock after it
    read_sym_count(now);
    arm_capture(now + 100000, 32'h01);
    apply_reset(5);
    wait_cycles(RESET_RELEASE - 1);
    apb_access(1'b0, tb_reg_addr("CAPTURE_STATUS"), 0, '0, data, error);
    check(data == 0 && !error, $sformatf(
          "CAPTURE_STATUS 0x%02x in the first clock after reset, expected 0", data));
    reg_read("CAPTURE_CONFIG", data);
    check(data == 'h20, "reset returns CAPTURE_CONFIG to 0x20");
    program_link();
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);
    check_frames();
    check_model();
  endtask

  `include "../dv/tb/test_formats.svh"
  `include "../dv/tb/test_link.svh"
  `include "../dv/tb/test_reports.svh"
  `include "../dv/tb/test_readouts.svh"
  `include "../dv/tb/test_monitors.svh"
  `include "../dv/tb/test_cdc.svh"
  `include "../dv/tb/test_acquire.svh"
  `include "../dv/tb/test_carrier.svh"

  initial begin
    rst_n = 1'b1;
    frame_valid = 1'b0;
    frame_number = '0;
    frame_lane = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("link_timeout=%d", link_timeout)) link_timeout = 20000;
    if (!$value$plusargs("measure_symbols=%d", measure_symbols)) measure_symbols = 200000;
    if (!$value$plusargs("format=%d", link_format)) link_format = 0;
    if (!$value$plusargs("pol_delay=%d", pol_delay)) pol_delay = 0;
    if (!$value$plusargs("report_delay=%d", report_delay)) report_delay = 16;
    // Above N = 8 the default frame is the tracker's shortest, rounded up to 1,024 symbols
    if (!$value$plusargs("frame_len=%d", frame_len)) begin
      frame_len = N <= 8 ? 2048 : 1024 * ((N * (report_delay + int'(LATENCY) + 4) + 1023) / 1024);
    end
    if (!$value$plusargs("esn0_db=%f", esn0_db)) esn0_db = 0.0;
    if (!$value$plusargs("dispersion=%f", cdc_dispersion)) cdc_dispersion = 0.0;
    start_lo_slew = -1;
    $display("%s: SYM_PER_CLK %0d, seed %0d", test_name, N, seed);

    // Reset starts with an edge so that the asynchronous reset acts before the first clock
    #1 rst_n = 1'b0;
    void'($urandom(int'(seed)));
    cycle  = 0;
    adc_xi = '0;
    adc_xq = '0;
    adc_yi = '0;
    adc_yq = '0;
    check(tb_link_open(N, seed) == 0, "link models open");
    if ($test$plusargs("reach")) cdc_dispersion = cdc_reach();

    test_start = 1'b1;
    @(posedge clk);
    check(test_found, $sformatf("unknown test %s", test_name));
    if (test_found) wait (test_done);
    finish_test();
  end

  // One process per test. Every task a test calls is expanded into the
  // process that calls it, so one process for all tests would compile as a
  // single function of some hundred thousand lines in the coverage build.
`define TB_TEST(name) \
  initial begin \
    wait (test_start); \
    if (test_name == `"name`") begin \
      test_found = 1'b1; \
      test_``name(); \
      test_done = 1'b1; \
    end \
  end

  `TB_TEST(traffic)
  `TB_TEST(offset_edge)
  `TB_TEST(rotation)
  `TB_TEST(slips)
  `TB_TEST(registers)
  `TB_TEST(restart)
  `TB_TEST(los)
  `TB_TEST(switch)
  `TB_TEST(ber_point)
  `TB_TEST(timing_lock)
  `TB_TEST(inflight)
  `TB_TEST(late_report)
  `TB_TEST(rearm)
  `TB_TEST(arm_insertion)
  `TB_TEST(exit_in_dif)
  `TB_TEST(commit)
  `TB_TEST(arm_rules)
  `TB_TEST(outage)
  `TB_TEST(los_repeat)
  `TB_TEST(slip_switch)
  `TB_TEST(capture)
  `TB_TEST(singularity)
  `TB_TEST(swap_acquire)
  `TB_TEST(offset_switch)
  `TB_TEST(ppm_slips)
  `TB_TEST(ppm_false_mark)
  `TB_TEST(search_restart)
  `TB_TEST(wrong_report)
  `TB_TEST(track_force)
  `TB_TEST(track_ramp)
  `TB_TEST(threshold_track)
  `TB_TEST(report_ambiguous)
  `TB_TEST(evm)
  `TB_TEST(length_switch)
  `TB_TEST(report_anchor)
  `TB_TEST(tap_snapshot)
  `TB_TEST(capture_eq)
  `TB_TEST(interrupts)
  `TB_TEST(offset_drift)
  `TB_TEST(pdl_step)
  `TB_TEST(report_rows)
  `TB_TEST(irq_again)
  `TB_TEST(cdc_swap)
  `TB_TEST(cdc_reach)
  `TB_TEST(cdc_restart)
  `TB_TEST(cdc_saturate)
  `TB_TEST(cdc_contention)
  `TB_TEST(cdc_carrier_step)
  `TB_TEST(guard_block)
  `TB_TEST(guard_mixture)
  `TB_TEST(qam16_diagonal)
  `TB_TEST(los_zero)
  `TB_TEST(cpe_window)
  `TB_TEST(joint_switch)
  `TB_TEST(pullin)

  `undef TB_TEST

endmodule
