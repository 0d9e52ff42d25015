// Unit testbench of tdr_cdc, checked clock for clock against the C model
`include "tdr_assert.svh"

module tb
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8,
    parameter int MAX_CYCLES  = 200000
);

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * N;
  localparam int REQ_FIELDS = 6;
  localparam int STAT_FIELDS = 3;
  localparam time PERIOD = 10ns;

  import "DPI-C" function int unit_cdc_init(
    input int sym_per_clk,
    input int seed,
    input string test,
    input int latency
  );
  import "DPI-C" function int unit_cdc_drive(
    output int rst_n,
    output int valid,
    output int x_re[SAMPLES],
    output int x_im[SAMPLES],
    output int y_re[SAMPLES],
    output int y_im[SAMPLES],
    output int req[REQ_FIELDS]
  );
  import "DPI-C" function void unit_cdc_check(
    input int valid,
    input int x_re[SAMPLES],
    input int x_im[SAMPLES],
    input int y_re[SAMPLES],
    input int y_im[SAMPLES],
    input int coef[2],
    input int stat[STAT_FIELDS]
  );
  import "DPI-C" function int unit_cdc_finish();

  logic clk;
  logic rst_n;
  logic valid_in;
  smp_t [SAMPLES-1:0] x_in;
  smp_t [SAMPLES-1:0] y_in;
  cdc_req_t req;
  cdc_coef_t coef;
  logic valid_out;
  smp_t [SAMPLES-1:0] x_out;
  smp_t [SAMPLES-1:0] y_out;
  cdc_stat_t stat;

  tdr_cdc #(
      .SYM_PER_CLK(N)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .x_i    (x_in),
      .y_i    (y_in),
      .req_i  (req),
      .coef_o (coef),
      .valid_o(valid_out),
      .x_o    (x_out),
      .y_o    (y_out),
      .stat_o (stat)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Output checks
  `TDR_ASSERT_KNOWN(a_valid_known, valid_out, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_stat_known, stat, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_data_known, {x_out, y_out}, clk, rst_n)

  // Stimulus and model
  int seed;
  string test;
  // The C side returns whole ints, of which bit 0 drives the port
  /* verilator lint_off UNUSEDSIGNAL */
  int rst_value;
  int valid_value;
  /* verilator lint_on UNUSEDSIGNAL */
  int x_re[SAMPLES];
  int x_im[SAMPLES];
  int y_re[SAMPLES];
  int y_im[SAMPLES];
  int req_value[REQ_FIELDS];
  int out_x_re[SAMPLES];
  int out_x_im[SAMPLES];
  int out_y_re[SAMPLES];
  int out_y_im[SAMPLES];
  int out_coef[2];
  int out_stat[STAT_FIELDS];
  int running;
  int failures;

  task automatic apply();
    rst_n = rst_value[0];
    valid_in = valid_value[0];
    for (int j = 0; j < SAMPLES; j++) begin
      x_in[j].re = SMP_W'(x_re[j]);
      x_in[j].im = SMP_W'(x_im[j]);
      y_in[j].re = SMP_W'(y_re[j]);
      y_in[j].im = SMP_W'(y_im[j]);
    end
    req.write = req_value[0][0];
    req.swap = req_value[1][0];
    req.read_standby = req_value[2][0];
    req.index = CDC_INDEX_W'(req_value[3]);
    req.data.re = CDC_COEF_W'(req_value[4]);
    req.data.im = CDC_COEF_W'(req_value[5]);
  endtask

  task automatic sample ();
    for (int j = 0; j < SAMPLES; j++) begin
      out_x_re[j] = int'(x_out[j].re);
      out_x_im[j] = int'(x_out[j].im);
      out_y_re[j] = int'(y_out[j].re);
      out_y_im[j] = int'(y_out[j].im);
    end
    out_coef[0] = int'(coef.re);
    out_coef[1] = int'(coef.im);
    out_stat[0] = int'(stat.swap_pending);
    out_stat[1] = int'(stat.swap_done);
    out_stat[2] = int'(stat.saturated);
    unit_cdc_check(int'(valid_out), out_x_re, out_x_im, out_y_re, out_y_im, out_coef, out_stat);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = int'($urandom() & 32'h7fffffff);
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "random";
    end
    if (unit_cdc_init(N, seed, test, cdc_latency(N)) != 0) begin
      $error("unit cdc: unknown test %s or package latency differs from the model", test);
      $finish;
    end

    // Reset starts with an edge, so that the asynchronous reset acts before
    // the first clock even from a random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    valid_in = 1'b0;
    x_in = '0;
    y_in = '0;
    req = '0;

    running = 1;
    for (int cycle = 0; cycle < MAX_CYCLES && running != 0; cycle++) begin
      @(negedge clk);
      if (cycle > 0) begin
        sample ();
      end
      running = unit_cdc_drive(rst_value, valid_value, x_re, x_im, y_re, y_im, req_value);
      apply();
    end
    if (running != 0) begin
      $error("watchdog: test %s still running after %0d cycles", test, MAX_CYCLES);
    end

    failures = unit_cdc_finish();
    if (failures != 0) begin
      $error("unit cdc test %s failed", test);
    end
    $finish;
  end

endmodule
