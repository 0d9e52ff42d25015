// Top-level tests of repeated acquisitions: the singularity guard, PM-16-QAM near 45 degrees and
// the gain preset at a zero LOS threshold, included in tb

// Search timeout of these runs, about three frames of 2,048 symbols at N = 8
localparam int ACQUIRE_FLIP_TIMEOUT = 1500;

// Outcome of the acquisitions of a run
int acquire_up;
int acquire_down;

// Channel of the acquisition runs: a fixed rotation with random phases,
// carrier offset and laser phase noise
task automatic acquire_channel(input real theta, input real default_esn0);
  set("jones_theta", theta);
  set("jones_phi", 2.0 * PI * real'($urandom_range(999)) / 1000.0);
  set("carrier_offset", 0.02);
  set("linewidth", 1e-5);
  set("esn0_db", esn0_or(default_esn0));
  set("start_phase", real'($urandom_range(999)) / 1000.0);
endtask

// Symbol errors over a window once the framer has synced again
task automatic acquire_clean(input string what);
  wait_cycles(3 * frame_len / N);
  tb_link_reset_counts();
  wait_cycles(2 * frame_len / N);
  $display("%s: %0.0f symbol errors in %0.0f symbols %s", test_name,
           tb_link_stat("symbol_errors"), tb_link_stat("symbols"), what);
  check(tb_link_stat("symbols") > 0, $sformatf("symbols compared %s", what));
  check(tb_link_stat("symbol_errors") == 0, $sformatf("no symbol error %s", what));
endtask

// Polls the state for a number of clocks and prints each change of the
// acquisition state, with the rebuild count at that point
task automatic acquire_watch(input int clocks, input string what);
  longint start;
  int status;
  int rebuilds;
  int last;
  start = cycle;
  last = -1;
  while (cycle - start < longint'(clocks)) begin
    reg_read("STATUS", status);
    if ((status & 'h8f) != last) begin
      reg_read("CNT_EQ_SINGULAR", rebuilds);
      $display("%s: cycle %0d %s, STATUS 0x%02x, %0d rebuilds", test_name, cycle - start, what,
               status & 'h8f, rebuilds);
      last = status & 'h8f;
    end
    wait_cycles(16);
  end
endtask

// With +trace, every change of the model's state until link-up or for a
// number of clocks
task automatic acquire_trace(input int attempt, input longint clocks);
  fork
    begin : trace_model
      longint start;
      int state;
      int last;
      start = cycle;
      last = -1;
      while (cycle - start < clocks && last != ACQ_UP_CODE) begin
        @(clock_done);
        state = int'(tb_link_stat("model_ctl_acq"));
        if (state != last) begin
          $display("%s: acquisition %0d, cycle %0d, model ACQ %0d, eq converged %0.0f", test_name,
                   attempt, cycle - start, state, tb_link_stat("model_eq_converged"));
        end
        last = state;
      end
    end
  join_none
endtask

// One acquisition by soft restart and load-now, with the state and the rebuild count on the way
task automatic acquire_once(input int attempt, input longint bound);
  longint cycles;
  int rebuilds_before;
  int rebuilds;
  int flips;
  /* verilator lint_off UNUSEDSIGNAL */
  int status;
  int units;
  /* verilator lint_on UNUSEDSIGNAL */
  reg_read("CNT_EQ_SINGULAR", rebuilds_before);
  soft_restart();
  reg_write("CTRL", 32'h4);
  if ($test$plusargs("trace")) acquire_trace(attempt, bound);
  wait_link_up(bound, cycles);
  reg_read("STATUS", status);
  reg_read("UNIT_STATUS", units);
  reg_read("CNT_EQ_SINGULAR", rebuilds);
  reg_read("CNT_ASSIGN_FLIP", flips);
  $display("%s: acquisition %0d: link up after %0d clocks, STATUS 0x%02x, UNIT_STATUS 0x%02x, %0d rebuilds, %0d flips in all",
           test_name, attempt, cycles, status, units, rebuilds - rebuilds_before, flips);
  check(cycles >= 0, $sformatf("acquisition %0d: link up within %0d clocks", attempt, bound));
  if (cycles >= 0) acquire_up++;
  else acquire_down++;
endtask

// The singularity guard at a one-clock gradient block. PM-QPSK near 45 degrees
// (+jones_theta, 0.8 rad unless given) with EQ_BLOCK_LOG2 = 0, and
// +acquisitions soft restarts with load-now (five unless given). A rebuild
// must not leave the guard firing on the same taps, so every acquisition must
// come up within +acquire_clocks (12,000 unless given) and run clean.
task automatic test_guard_block();
  real theta;
  int rounds;
  int bound;
  if (!$value$plusargs("jones_theta=%f", theta)) theta = 0.8;
  if (!$value$plusargs("acquisitions=%d", rounds)) rounds = 5;
  if (!$value$plusargs("acquire_clocks=%d", bound)) bound = 12000;
  acquire_channel(theta, 20.0);
  start_link();
  reg_write("LINK_FLIP_TIMEOUT", ACQUIRE_FLIP_TIMEOUT);
  reg_write("EQ_BLOCK_LOG2", 0);
  for (int attempt = 0; attempt < rounds; attempt++) begin
    acquire_once(attempt, longint'(bound));
    if (acquire_down == 0) acquire_clean($sformatf("after acquisition %0d", attempt));
  end
  $display("%s: %0d of %0d acquisitions up at %0.3f rad", test_name, acquire_up, rounds, theta);
  check_model();
endtask

// The singularity guard after a mixture left by a loss. PM-QPSK near a swap
// (+jones_theta, pi/2 - 0.15 unless given) comes up, then transmitted y is
// weakened by +loss_db (12 dB unless given) ahead of the rotation for
// +loss_clocks (3,000 unless given). Once the loss ends the link must come
// back within +acquire_clocks (12,000 unless given) and run clean.
task automatic test_guard_mixture();
  real theta;
  real loss;
  int hold;
  int bound;
  int rebuilds_before;
  int rebuilds;
  int status;
  if (!$value$plusargs("jones_theta=%f", theta)) theta = PI / 2.0 - 0.15;
  if (!$value$plusargs("loss_db=%f", loss)) loss = 12.0;
  if (!$value$plusargs("loss_clocks=%d", hold)) hold = 3000;
  if (!$value$plusargs("acquire_clocks=%d", bound)) bound = 32 * ACQUIRE_FLIP_TIMEOUT;
  acquire_channel(theta, 22.0);
  start_link();
  reg_write("LINK_FLIP_TIMEOUT", ACQUIRE_FLIP_TIMEOUT);
  soft_restart();
  bring_up(link_timeout);
  acquire_clean("before the loss");

  reg_read("CNT_EQ_SINGULAR", rebuilds_before);
  set("tx_loss_y_db", loss);
  acquire_watch(hold, "with y weakened");
  set("tx_loss_y_db", 0.0);

  // The link may fall only after the loss has ended, so it must be up at the
  // end of the bound rather than at some point in it
  acquire_watch(bound, "after the loss");
  reg_read("STATUS", status);
  reg_read("CNT_EQ_SINGULAR", rebuilds);
  $display("%s: %0d clocks after the loss ended: STATUS 0x%02x, %0d rebuilds in all", test_name,
           bound, status, rebuilds - rebuilds_before);
  check(status[3], $sformatf("link up %0d clocks after the loss's end", bound));
  if (status[3]) acquire_clean("after the loss");
  check_model();
endtask

// PM-16-QAM at exactly 45 degrees (+jones_theta, pi/4 unless given), where
// the 16-QAM rules can settle on a mixture. +acquisitions soft restarts with
// load-now (eight unless given) must each come up within +acquire_clocks and
// run clean. The bound is two of ctl's escape times of 16 search timeouts,
// so an acquisition may escape once but not twice.
task automatic test_qam16_diagonal();
  real theta;
  int rounds;
  int bound;
  if (!$value$plusargs("jones_theta=%f", theta)) theta = PI / 4.0;
  if (!$value$plusargs("acquisitions=%d", rounds)) rounds = 8;
  if (!$value$plusargs("acquire_clocks=%d", bound)) bound = 32 * ACQUIRE_FLIP_TIMEOUT;
  if (!$test$plusargs("format=")) link_format = 1;
  acquire_channel(theta, 24.0);
  start_link();
  reg_write("LINK_FLIP_TIMEOUT", ACQUIRE_FLIP_TIMEOUT);
  for (int attempt = 0; attempt < rounds; attempt++) begin
    acquire_once(attempt, longint'(bound));
  end
  $display("%s: %0d of %0d acquisitions up at %0.3f rad", test_name, acquire_up, rounds, theta);
  if (acquire_down == 0) acquire_clean("after the last acquisition");
  check_model();
endtask

// PM-2-PPM-QPSK with FE_LOS_THRESHOLD = 0, which only turns loss of signal
// off. The first acquisition loads the setting, and +acquisitions soft
// restarts after it (four unless given) must each come up within
// +acquire_clocks (15,000 unless given), where fe must not preset its gains
// from the zero beats of the cleared pipeline.
task automatic test_los_zero();
  int rounds;
  int bound;
  longint cycles;
  /* verilator lint_off UNUSEDSIGNAL */
  int status;
  /* verilator lint_on UNUSEDSIGNAL */
  int gain;
  if (!$value$plusargs("acquisitions=%d", rounds)) rounds = 4;
  if (!$value$plusargs("acquire_clocks=%d", bound)) bound = 15000;
  if (!$test$plusargs("format=")) link_format = 4;
  if (!$test$plusargs("pol_delay=")) pol_delay = 16;
  acquire_channel(0.3, 24.0);
  start_link();
  reg_write("LINK_FLIP_TIMEOUT", ACQUIRE_FLIP_TIMEOUT);
  soft_restart();
  reg_write("FE_LOS_THRESHOLD", 0);
  reg_write("CTRL", 32'h4);
  wait_link_up(longint'(bound), cycles);
  check(cycles >= 0, $sformatf("first acquisition: link up within %0d clocks", bound));
  for (int attempt = 0; attempt < rounds; attempt++) begin
    soft_restart();
    reg_read("FE_GAIN_XI", gain);
    $display("%s: acquisition %0d: FE_GAIN_XI %0d after the restart", test_name, attempt, gain);
    wait_link_up(longint'(bound), cycles);
    reg_read("STATUS", status);
    $display("%s: acquisition %0d: link up after %0d clocks, STATUS 0x%02x", test_name, attempt,
             cycles, status);
    check(cycles >= 0, $sformatf("acquisition %0d: link up within %0d clocks", attempt, bound));
    if (cycles < 0) break;
  end
  if (cycles >= 0) acquire_clean("after the last acquisition");
  check_model();
endtask
