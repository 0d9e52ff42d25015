// Unit testbench of tdr_eq, checked beat for beat against the C model
`include "tdr_assert.svh"

module tb
  import tdr_pkg::*;
#(
    parameter int SYM_PER_CLK = 8,
    parameter int MAX_CYCLES  = 200000
);

  localparam int N = SYM_PER_CLK;
  localparam int SAMPLES = 2 * SYM_PER_CLK;
  localparam int UPDATE_LANES = eq_update_lanes(SYM_PER_CLK);
  localparam int SIDE_FIELDS = 12;
  localparam int CFG_FIELDS = 4;
  localparam int TAP_FIELDS = 2 * FILTERS * TAPS;
  localparam int STAT_FIELDS = 3;
  localparam time PERIOD = 10ns;

  import "DPI-C" function int unit_eq_init(
    input int sym_per_clk,
    input int seed,
    input string test,
    input int latency,
    input int return_delay
  );
  import "DPI-C" function int unit_eq_drive(
    output int rst_n,
    output int clear,
    output int x_re[SAMPLES],
    output int x_im[SAMPLES],
    output int y_re[SAMPLES],
    output int y_im[SAMPLES],
    output int erase[N],
    output int side[SIDE_FIELDS],
    output int format,
    output int cfg[CFG_FIELDS],
    output int force_load,
    output int pol_swap,
    output int phase_x[UPDATE_LANES],
    output int phase_y[UPDATE_LANES],
    output int phase_valid,
    output int snapshot
  );
  import "DPI-C" function void unit_eq_check(
    input int x_re[N],
    input int x_im[N],
    input int y_re[N],
    input int y_im[N],
    input int erase[N],
    input int side[SIDE_FIELDS],
    input int taps[TAP_FIELDS],
    input int stat[STAT_FIELDS]
  );
  import "DPI-C" function int unit_eq_finish();

  logic clk;
  logic rst_n;
  logic clear;
  smp_t [SAMPLES-1:0] x_in;
  smp_t [SAMPLES-1:0] y_in;
  logic [N-1:0] erase_in;
  side_t side_in;
  format_e format_pend;
  eq_cfg_t cfg_pend;
  logic cfg_force;
  logic pol_swap;
  link_cfg_t link;
  phase_t [UPDATE_LANES-1:0] phase_x;
  phase_t [UPDATE_LANES-1:0] phase_y;
  logic phase_valid;
  logic snapshot;
  sym_t [N-1:0] x_out;
  sym_t [N-1:0] y_out;
  logic [N-1:0] erase_out;
  side_t side_out;
  tap_set_t taps;
  eq_stat_t stat;

  tdr_eq #(
      .SYM_PER_CLK(N)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .x_i          (x_in),
      .y_i          (y_in),
      .erase_i      (erase_in),
      .side_i       (side_in),
      .format_pend_i(format_pend),
      .cfg_pend_i   (cfg_pend),
      .cfg_force_i  (cfg_force),
      .link_i       (link),
      .pol_swap_i   (pol_swap),
      .phase_x_i    (phase_x),
      .phase_y_i    (phase_y),
      .phase_valid_i(phase_valid),
      .snapshot_i   (snapshot),
      .start_i(START_DIRECT),
      .x_o          (x_out),
      .y_o          (y_out),
      .erase_o      (erase_out),
      .side_o       (side_out),
      .taps_o       (taps),
      .stat_o       (stat)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Output checks
  `TDR_ASSERT_KNOWN(a_side_known, side_out, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_stat_known, stat, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_taps_known, taps, clk, rst_n)
  `TDR_ASSERT_KNOWN(a_data_known, side_out.valid ? {x_out, y_out, erase_out} : '0, clk, rst_n)
  `TDR_ASSERT(a_singular_pulse, stat.singular |=> !stat.singular, clk, rst_n)

  // Stimulus and model
  int seed;
  string test;
  int rst_value;
  int clear_value;
  int x_re[SAMPLES];
  int x_im[SAMPLES];
  int y_re[SAMPLES];
  int y_im[SAMPLES];
  int erase_value[N];
  int side_value[SIDE_FIELDS];
  int format_value;
  int cfg_value[CFG_FIELDS];
  int force_value;
  int swap_value;
  int phase_x_value[UPDATE_LANES];
  int phase_y_value[UPDATE_LANES];
  int phase_valid_value;
  int snapshot_value;
  int out_x_re[N];
  int out_x_im[N];
  int out_y_re[N];
  int out_y_im[N];
  int out_erase[N];
  int out_side[SIDE_FIELDS];
  int out_taps[TAP_FIELDS];
  int out_stat[STAT_FIELDS];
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
    for (int i = 0; i < SAMPLES; i++) begin
      x_in[i].re = SMP_W'(x_re[i]);
      x_in[i].im = SMP_W'(x_im[i]);
      y_in[i].re = SMP_W'(y_re[i]);
      y_in[i].im = SMP_W'(y_im[i]);
    end
    for (int k = 0; k < N; k++) begin
      erase_in[k] = erase_value[k][0];
    end
    side_in.valid = side_value[0][0];
    side_in.commit_x = to_mark(side_value[1], side_value[2]);
    side_in.commit_y = to_mark(side_value[3], side_value[4]);
    side_in.frame_x = to_mark(side_value[5], side_value[6]);
    side_in.frame_y = to_mark(side_value[7], side_value[8]);
    side_in.slip = to_mark(side_value[9], side_value[10]);
    side_in.slip_drop = side_value[11][0];
    side_in.acq = acq_e'(side_value[11] >> 1);
    format_pend = format_e'(format_value);
    cfg_pend.mu_shift = 4'(cfg_value[0]);
    cfg_pend.block_log2 = 4'(cfg_value[1]);
    cfg_pend.radius = 16'(cfg_value[2]);
    cfg_pend.converge_threshold = 16'(cfg_value[3]);
    cfg_force = force_value[0];
    pol_swap = swap_value[0];
    for (int u = 0; u < UPDATE_LANES; u++) begin
      phase_x[u] = PHASE_W'(phase_x_value[u]);
      phase_y[u] = PHASE_W'(phase_y_value[u]);
    end
    phase_valid = phase_valid_value[0];
    snapshot = snapshot_value[0];
  endtask

  task automatic sample ();
    for (int k = 0; k < N; k++) begin
      out_x_re[k]  = int'(x_out[k].re);
      out_x_im[k]  = int'(x_out[k].im);
      out_y_re[k]  = int'(y_out[k].re);
      out_y_im[k]  = int'(y_out[k].im);
      out_erase[k] = int'(erase_out[k]);
    end
    out_side[0]  = int'(side_out.valid);
    out_side[1]  = int'(side_out.commit_x.valid);
    out_side[2]  = int'(side_out.commit_x.lane);
    out_side[3]  = int'(side_out.commit_y.valid);
    out_side[4]  = int'(side_out.commit_y.lane);
    out_side[5]  = int'(side_out.frame_x.valid);
    out_side[6]  = int'(side_out.frame_x.lane);
    out_side[7]  = int'(side_out.frame_y.valid);
    out_side[8]  = int'(side_out.frame_y.lane);
    out_side[9]  = int'(side_out.slip.valid);
    out_side[10] = int'(side_out.slip.lane);
    out_side[11] = int'(side_out.slip_drop) | (int'(side_out.acq) << 1);
    for (int f = 0; f < FILTERS; f++) begin
      for (int j = 0; j < TAPS; j++) begin
        out_taps[2*(f*TAPS+j)]   = int'(taps[f][j].re);
        out_taps[2*(f*TAPS+j)+1] = int'(taps[f][j].im);
      end
    end
    out_stat[0] = int'(stat.converged);
    out_stat[1] = int'(stat.singular);
    out_stat[2] = int'(stat.snapshot_done);
    unit_eq_check(out_x_re, out_x_im, out_y_re, out_y_im, out_erase, out_side, out_taps, out_stat);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = int'($urandom() & 32'h7fffffff);
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "cma";
    end
    if (unit_eq_init(N, seed, test, eq_latency(N), return_delay(N)) != 0) begin
      $error("unit eq: unknown test %s or package latencies differ from the model", test);
      $finish;
    end

    rst_n = 1'b0;
    clear = 1'b0;
    x_in = '0;
    y_in = '0;
    erase_in = '0;
    side_in = SIDE_IDLE;
    format_pend = FMT_PM_QPSK;
    cfg_pend = '0;
    cfg_force = 1'b0;
    pol_swap = 1'b0;
    link = '0;
    phase_x = '0;
    phase_y = '0;
    phase_valid = 1'b0;
    snapshot = 1'b0;

    running = 1;
    for (int cycle = 0; cycle < MAX_CYCLES && running != 0; cycle++) begin
      @(negedge clk);
      if (cycle > 0) begin
        sample ();
      end
      running = unit_eq_drive(
          rst_value,
          clear_value,
          x_re,
          x_im,
          y_re,
          y_im,
          erase_value,
          side_value,
          format_value,
          cfg_value,
          force_value,
          swap_value,
          phase_x_value,
          phase_y_value,
          phase_valid_value,
          snapshot_value
      );
      apply();
    end
    if (running != 0) begin
      $error("watchdog: test %s still running after %0d cycles", test, MAX_CYCLES);
    end

    failures = unit_eq_finish();
    if (failures != 0) begin
      $error("unit eq test %s failed", test);
    end
    $finish;
  end

endmodule
