// Start of tdr_top from unknown register state, for the gate-level netlist

// Every flop starts unknown, as in a four-state simulation of the netlist. The
// test holds reset, releases it with random samples on the ADC lanes, reads
// the ID register in the first cycle after reset and checks that every control
// output is known on each clock from the end of reset on.

/* verilator lint_off DECLFILENAME */
module tb;
  /* verilator lint_on DECLFILENAME */
  import tdr_pkg::*;

  parameter int SYM_PER_CLK = 8;

  localparam int SAMPLES = 2 * SYM_PER_CLK;
  localparam int RESET_CLOCKS = 8;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5444_5210;

  bit clk;
  logic rst_n;
  adc_t [SAMPLES-1:0] adc_xi;
  adc_t [SAMPLES-1:0] adc_xq;
  adc_t [SAMPLES-1:0] adc_yi;
  adc_t [SAMPLES-1:0] adc_yq;
  logic m_axis_tvalid;
  logic [SYM_PER_CLK*AXIS_SYM_W-1:0] m_axis_tdata;
  logic [AXIS_USER_W-1:0] m_axis_tuser;
  logic frame_valid = 1'b0;
  logic [FRAME_NUM_W-1:0] frame_number = '0;
  lane_t frame_lane = '0;
  logic [SYNTH_W-1:0] synth_freq;
  logic signed [LO_W-1:0] lo_offset;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // The netlist has no parameters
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

  always #2 clk = ~clk;

  // Random samples from time 0, so only the registers start unknown
  task automatic draw_samples();
    foreach (adc_xi[i]) begin
      adc_xi[i] = adc_t'($urandom);
      adc_xq[i] = adc_t'($urandom);
      adc_yi[i] = adc_t'($urandom);
      adc_yq[i] = adc_t'($urandom);
    end
  endtask

  initial draw_samples();
  always @(posedge clk) draw_samples();

  int check_clocks;
  bit read_done;
  int passed;
  int failed;
  int unknown_clocks[string];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("xstart: check failed: %s", what);
    end
  endtask

  // Each output's unknown clocks, with the first one reported
  task automatic check_known(input bit known, input string name, input int clock);
    if (known) return;
    if (!unknown_clocks.exists(name)) begin
      unknown_clocks[name] = 0;
      $display("xstart: %s unknown %0d clocks after reset", name, clock);
    end
    unknown_clocks[name]++;
  endtask

  // One read in the first cycle after reset, then the outputs for the rest
  // of the run
  initial begin
    // Reset falls from unknown after time 0, so that it is an edge. The
    // outputs are unknown until then, which shows that the run starts from X.
    #1;
    check($isunknown({m_axis_tvalid, m_axis_tuser, irq, synth_freq, lo_offset}),
          "control outputs unknown before the first reset");
    rst_n = 1'b0;
    if (!$value$plusargs("check_clocks=%d", check_clocks)) check_clocks = 400;
    $display("xstart: SYM_PER_CLK %0d, %0d clocks checked", SYM_PER_CLK, check_clocks);

    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;

    psel  = 1'b1;
    paddr = '0;
    for (int clock = 0; clock < check_clocks; clock++) begin
      // Drive on the falling edge, sample just before the rising one
      @(negedge clk);
      if (read_done) begin
        psel = 1'b0;
        penable = 1'b0;
      end else if (psel) begin
        penable = 1'b1;
      end
      #1;
      check_known(!$isunknown(m_axis_tvalid), "m_axis_tvalid_o", clock);
      check_known(!$isunknown(m_axis_tuser), "m_axis_tuser_o", clock);
      check_known(!(m_axis_tvalid === 1'b1) || !$isunknown(m_axis_tdata), "m_axis_tdata_o", clock);
      check_known(!$isunknown(pready), "pready_o", clock);
      check_known(!$isunknown(pslverr), "pslverr_o", clock);
      check_known(!$isunknown(irq), "irq_o", clock);
      check_known(!$isunknown(synth_freq), "synth_freq_o", clock);
      check_known(!$isunknown(lo_offset), "lo_offset_o", clock);
      if (psel && penable && pready === 1'b1) begin
        check(prdata === ID_VALUE && pslverr === 1'b0, $sformatf(
              "ID read gives %h, PSLVERR %b", prdata, pslverr));
        read_done = 1'b1;
      end
    end

    check(read_done, "ID read completed");
    foreach (unknown_clocks[name]) begin
      check(0, $sformatf("%s unknown on %0d of %0d clocks", name, unknown_clocks[name],
                         check_clocks));
    end
    check(unknown_clocks.num() == 0 && failed == 0, "every control output known");
    $display("xstart: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "xstart failed");
    $finish;
  end
endmodule
