// Unit testbench of tdr_tr, checked beat for beat against the C model
`include "tdr_assert.svh"

module tb
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8,
    parameter int MAX_CYCLES  = 200000
);

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * SYM_PER_CLK;
  localparam int STAT_FIELDS = 7;
  localparam int CFG_FIELDS = 4;
  localparam time PERIOD = 10ns;

  import "DPI-C" function int unit_tr_init(
    input int sym_per_clk,
    input int seed,
    input string test,
    input int latency,
    input int synth_delay
  );
  import "DPI-C" function int unit_tr_drive(
    output int rst_n,
    output int clear,
    output int acquire,
    output int valid,
    output int cfg_load,
    output int cfg[CFG_FIELDS],
    output int x_re[SAMPLES],
    output int x_im[SAMPLES],
    output int y_re[SAMPLES],
    output int y_im[SAMPLES]
  );
  import "DPI-C" function void unit_tr_check(
    input int valid,
    input int x_re[SAMPLES],
    input int x_im[SAMPLES],
    input int y_re[SAMPLES],
    input int y_im[SAMPLES],
    input int erase[N],
    input int slip_valid,
    input int slip_drop,
    input int slip_lane,
    input int synth_word,
    input int stat[STAT_FIELDS]
  );
  import "DPI-C" function int unit_tr_finish();

  logic clk;
  logic rst_n;
  logic clear;
  logic acquire;
  logic valid_in;
  smp_t [SAMPLES-1:0] x_in;
  smp_t [SAMPLES-1:0] y_in;
  tr_cfg_t cfg_pend;
  logic cfg_load;
  logic valid;
  smp_t [SAMPLES-1:0] x_out;
  smp_t [SAMPLES-1:0] y_out;
  logic [N-1:0] erase;
  slip_t slip;
  logic [SYNTH_W-1:0] synth_word;
  tr_stat_t stat;

  tdr_tr #(
      .SYM_PER_CLK(N)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .acquire_i   (acquire),
      .los_i       (1'b0),
      .valid_i     (valid_in),
      .x_i         (x_in),
      .y_i         (y_in),
      .cfg_pend_i  (cfg_pend),
      .cfg_load_i  (cfg_load),
      .valid_o     (valid),
      .x_o         (x_out),
      .y_o         (y_out),
      .erase_o     (erase),
      .slip_o      (slip),
      .synth_word_o(synth_word),
      .stat_o      (stat)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Output checks
  `TDR_ASSERT_KNOWN(a_valid_known, valid, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_slip_known, slip, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_synth_known, synth_word, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_data_known, {x_out, y_out, erase}, clk, rst_n)
  `TDR_ASSERT(a_erase_valid, !valid |-> erase == '0, clk, rst_n)
  `TDR_ASSERT(a_zero_invalid, !valid |-> (x_out == '0) && (y_out == '0), clk, rst_n)

  // Stimulus and model
  int seed;
  string test;
  int rst_value;
  int clear_value;
  int acquire_value;
  int valid_value;
  int load_value;
  int cfg_value[CFG_FIELDS];
  int x_re[SAMPLES];
  int x_im[SAMPLES];
  int y_re[SAMPLES];
  int y_im[SAMPLES];
  int out_x_re[SAMPLES];
  int out_x_im[SAMPLES];
  int out_y_re[SAMPLES];
  int out_y_im[SAMPLES];
  int out_erase[N];
  int stat_value[STAT_FIELDS];
  int running;
  int failures;

  task automatic apply();
    rst_n = rst_value[0];
    clear = clear_value[0];
    acquire = acquire_value[0];
    valid_in = valid_value[0];
    cfg_load = load_value[0];
    cfg_pend.kp_shift = 5'(cfg_value[0]);
    cfg_pend.ki_shift = 5'(cfg_value[1]);
    cfg_pend.kc_shift = 5'(cfg_value[2]);
    cfg_pend.preset_enable = cfg_value[3][0];
    for (int i = 0; i < SAMPLES; i++) begin
      x_in[i].re = SMP_W'(x_re[i]);
      x_in[i].im = SMP_W'(x_im[i]);
      y_in[i].re = SMP_W'(y_re[i]);
      y_in[i].im = SMP_W'(y_im[i]);
    end
  endtask

  task automatic sample ();
    for (int i = 0; i < SAMPLES; i++) begin
      out_x_re[i] = int'(x_out[i].re);
      out_x_im[i] = int'(x_out[i].im);
      out_y_re[i] = int'(y_out[i].re);
      out_y_im[i] = int'(y_out[i].im);
    end
    for (int i = 0; i < N; i++) begin
      out_erase[i] = int'(erase[i]);
    end
    stat_value[0] = int'(stat.locked);
    stat_value[1] = int'(stat.slip_drop);
    stat_value[2] = int'(stat.slip_insert);
    stat_value[3] = int'(stat.timing_error);
    stat_value[4] = int'(stat.synth_word);
    stat_value[5] = int'(stat.track_lost);
    stat_value[6] = int'(stat.phase);
    unit_tr_check(int'(valid), out_x_re, out_x_im, out_y_re, out_y_im, out_erase, int'(slip.valid),
                  int'(slip.drop), int'(slip.lane), int'(synth_word), stat_value);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = int'($urandom() & 32'h7fffffff);
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "steady";
    end
    if (unit_tr_init(N, seed, test, tr_latency(N), tr_synth_delay(N)) != 0) begin
      $error("unit tr: unknown test %s or package latency differs from the model", test);
      $finish;
    end

    rst_n = 1'b0;
    clear = 1'b0;
    acquire = 1'b0;
    valid_in = 1'b0;
    cfg_load = 1'b0;
    cfg_pend = '0;
    x_in = '0;
    y_in = '0;

    running = 1;
    for (int cycle = 0; cycle < MAX_CYCLES && running != 0; cycle++) begin
      @(negedge clk);
      if (cycle > 0) begin
        sample ();
      end
      running = unit_tr_drive(
          rst_value,
          clear_value,
          acquire_value,
          valid_value,
          load_value,
          cfg_value,
          x_re,
          x_im,
          y_re,
          y_im
      );
      apply();
    end
    if (running != 0) begin
      $error("watchdog: test %s still running after %0d cycles", test, MAX_CYCLES);
    end

    failures = unit_tr_finish();
    if (failures != 0) begin
      $error("unit tr test %s failed", test);
    end
    $finish;
  end

endmodule
