// Unit testbench of tdr_cpe, checked beat for beat against the C model
`include "tdr_assert.svh"

module tb
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8,
    parameter int MAX_CYCLES  = 400000
);

  localparam int N = SYM_PER_CLK;
  localparam int UPDATE_LANES = eq_update_lanes(SYM_PER_CLK);
  localparam int SIDE_FIELDS = 12;
  localparam int CFG_FIELDS = 3;
  localparam int STAT_FIELDS = 5;
  localparam time PERIOD = 10ns;

  import "DPI-C" function int unit_cpe_init(
    input int sym_per_clk,
    input int seed,
    input string test,
    input int latency,
    input int return_delay,
    input int pal_latency,
    input int foe_latency,
    input real esn0_db,
    input int window,
    input int window_fine,
    input int symbols
  );
  import "DPI-C" function int unit_cpe_drive(
    output int rst_n,
    output int clear,
    output int x_re[N],
    output int x_im[N],
    output int y_re[N],
    output int y_im[N],
    output int erase[N],
    output int side[SIDE_FIELDS],
    output int ramp_x[N],
    output int ramp_y[N],
    output int format,
    output int cfg[CFG_FIELDS],
    output int force_load,
    output int pol_delay
  );
  import "DPI-C" function void unit_cpe_check(
    input int x_re[N],
    input int x_im[N],
    input int y_re[N],
    input int y_im[N],
    input int erase[N],
    input int side[SIDE_FIELDS],
    input int phase_x[UPDATE_LANES],
    input int phase_y[UPDATE_LANES],
    input int phase_valid,
    input int turn[N],
    input int stat[STAT_FIELDS]
  );
  import "DPI-C" function int unit_cpe_finish();

  logic clk;
  logic rst_n;
  logic clear;
  sym_t [N-1:0] x_in;
  sym_t [N-1:0] y_in;
  logic [N-1:0] erase_in;
  side_t side_in;
  phase_t [N-1:0] ramp_x;
  phase_t [N-1:0] ramp_y;
  format_e format_pend;
  cpe_cfg_t cfg_pend;
  logic cfg_force;
  link_cfg_t link;
  sym_t [N-1:0] x_out;
  sym_t [N-1:0] y_out;
  logic [N-1:0] erase_out;
  side_t side_out;
  phase_t [UPDATE_LANES-1:0] phase_x;
  phase_t [UPDATE_LANES-1:0] phase_y;
  logic phase_valid;
  logic [N-1:0] turn;
  logic signed [FREQ_W-1:0] freq;
  logic freq_valid;
  cpe_stat_t stat;

  tdr_cpe #(
      .SYM_PER_CLK(N)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .x_i          (x_in),
      .y_i          (y_in),
      .erase_i      (erase_in),
      .side_i       (side_in),
      .ramp_x_i     (ramp_x),
      .ramp_y_i     (ramp_y),
      .format_pend_i(format_pend),
      .cfg_pend_i   (cfg_pend),
      .cfg_force_i  (cfg_force),
      .link_i       (link),
      .x_o          (x_out),
      .y_o          (y_out),
      .erase_o      (erase_out),
      .side_o       (side_out),
      .phase_x_o    (phase_x),
      .phase_y_o    (phase_y),
      .phase_valid_o(phase_valid),
      .turn_o       (turn),
      .freq_o       (freq),
      .freq_valid_o (freq_valid),
      .stat_o       (stat)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Output checks
  `TDR_ASSERT_KNOWN(a_side_known, side_out, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_stat_known, stat, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_phase_valid_known, phase_valid, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_freq_known, {freq, freq_valid}, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_data_known, side_out.valid ? {x_out, y_out, erase_out} : '0, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_phase_known, phase_valid ? {phase_x, phase_y} : '0, clk, rst_n)

  // Stimulus and model
  int seed;
  string test;
  real esn0_db;
  int window;
  int window_fine;
  int symbols;
  int rst_value;
  int clear_value;
  int x_re[N];
  int x_im[N];
  int y_re[N];
  int y_im[N];
  int erase_value[N];
  int side_value[SIDE_FIELDS];
  int ramp_x_value[N];
  int ramp_y_value[N];
  int format_value;
  int cfg_value[CFG_FIELDS];
  int force_value;
  int delay_value;
  int out_x_re[N];
  int out_x_im[N];
  int out_y_re[N];
  int out_y_im[N];
  int out_erase[N];
  int out_side[SIDE_FIELDS];
  int out_phase_x[UPDATE_LANES];
  int out_phase_y[UPDATE_LANES];
  int out_stat[STAT_FIELDS];
  int out_turn[N];
  int running;
  int failures;

  function automatic mark_t to_mark(int valid, int lane);
    mark_t mark;
    mark.valid = valid[0];
    mark.lane  = LANE_W'(lane);
    return mark;
  endfunction

  task automatic apply();
    rst_n = rst_value[0];
    clear = clear_value[0];
    for (int k = 0; k < N; k++) begin
      x_in[k].re  = SYM_W'(x_re[k]);
      x_in[k].im  = SYM_W'(x_im[k]);
      y_in[k].re  = SYM_W'(y_re[k]);
      y_in[k].im  = SYM_W'(y_im[k]);
      erase_in[k] = erase_value[k][0];
      ramp_x[k]   = PHASE_W'(ramp_x_value[k]);
      ramp_y[k]   = PHASE_W'(ramp_y_value[k]);
    end
    side_in.valid = side_value[0][0];
    side_in.commit_x = to_mark(side_value[1], side_value[2]);
    side_in.commit_y = to_mark(side_value[3], side_value[4]);
    side_in.frame_x = to_mark(side_value[5], side_value[6]);
    side_in.frame_y = to_mark(side_value[7], side_value[8]);
    side_in.slip = to_mark(side_value[9], side_value[10]);
    side_in.slip_drop = side_value[11][0];
    side_in.pair_phase = side_value[11][1];
    side_in.acq = acq_e'(side_value[11] >> 2);
    format_pend = format_e'(format_value);
    cfg_pend.window = 9'(cfg_value[0]);
    cfg_pend.window_fine = 9'(cfg_value[1]);
    cfg_pend.slip_threshold = PHASE_W'(cfg_value[2]);
    cfg_force = force_value[0];
    link = '0;
    link.pol_delay = DELAY_W'(delay_value);
  endtask

  task automatic sample ();
    for (int k = 0; k < N; k++) begin
      out_x_re[k]  = int'(x_out[k].re);
      out_x_im[k]  = int'(x_out[k].im);
      out_y_re[k]  = int'(y_out[k].re);
      out_y_im[k]  = int'(y_out[k].im);
      out_erase[k] = int'(erase_out[k]);
    end
    out_side[0] = int'(side_out.valid);
    out_side[1] = int'(side_out.commit_x.valid);
    out_side[2] = int'(side_out.commit_x.lane);
    out_side[3] = int'(side_out.commit_y.valid);
    out_side[4] = int'(side_out.commit_y.lane);
    out_side[5] = int'(side_out.frame_x.valid);
    out_side[6] = int'(side_out.frame_x.lane);
    out_side[7] = int'(side_out.frame_y.valid);
    out_side[8] = int'(side_out.frame_y.lane);
    out_side[9] = int'(side_out.slip.valid);
    out_side[10] = int'(side_out.slip.lane);
    out_side[11] = int'(side_out.slip_drop) | (int'(side_out.pair_phase) << 1) |
        (int'(side_out.acq) << 2);
    for (int u = 0; u < UPDATE_LANES; u++) begin
      out_phase_x[u] = int'(phase_x[u]);
      out_phase_y[u] = int'(phase_y[u]);
    end
    out_stat[0] = int'(stat.locked);
    out_stat[1] = int'(stat.slip_x);
    out_stat[2] = int'(stat.slip_y);
    out_stat[3] = int'(freq_valid);
    out_stat[4] = int'(freq);
    for (int k = 0; k < N; k++) out_turn[k] = int'(turn[k]);
    unit_cpe_check(out_x_re, out_x_im, out_y_re, out_y_im, out_erase, out_side, out_phase_x,
                   out_phase_y, int'(phase_valid), out_turn, out_stat);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = int'($urandom() & 32'h7fffffff);
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "qam";
    end
    // A negative setting keeps the test's own
    if (!$value$plusargs("esn0_db=%f", esn0_db)) esn0_db = -1.0;
    if (!$value$plusargs("window=%d", window)) window = -1;
    if (!$value$plusargs("window_fine=%d", window_fine)) window_fine = -1;
    if (!$value$plusargs("symbols=%d", symbols)) symbols = -1;
    if (unit_cpe_init(
            N,
            seed,
            test,
            cpe_latency(
                N
            ),
            return_delay(
                N
            ),
            pal_latency(
                N
            ),
            foe_latency(
                N
            ),
            esn0_db,
            window,
            window_fine,
            symbols
        ) != 0) begin
      $error("unit cpe: unknown test %s or package latencies differ from the model", test);
      $finish;
    end

    // Reset starts with an edge, so that the asynchronous reset acts before
    // the first clock even from a random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear = 1'b0;
    x_in = '0;
    y_in = '0;
    erase_in = '0;
    side_in = SIDE_IDLE;
    ramp_x = '0;
    ramp_y = '0;
    format_pend = FMT_PM_16QAM;
    cfg_pend = '0;
    cfg_force = 1'b0;
    link = '0;

    running = 1;
    for (int cycle = 0; cycle < MAX_CYCLES && running != 0; cycle++) begin
      @(negedge clk);
      if (cycle > 0) begin
        sample ();
      end
      running = unit_cpe_drive(
          rst_value,
          clear_value,
          x_re,
          x_im,
          y_re,
          y_im,
          erase_value,
          side_value,
          ramp_x_value,
          ramp_y_value,
          format_value,
          cfg_value,
          force_value,
          delay_value
      );
      apply();
    end
    if (running != 0) begin
      $error("watchdog: test %s still running after %0d cycles", test, MAX_CYCLES);
    end

    failures = unit_cpe_finish();
    if (failures != 0) begin
      $error("unit cpe test %s failed", test);
    end
    $finish;
  end

endmodule
