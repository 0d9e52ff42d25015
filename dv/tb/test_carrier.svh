// Top-level tests of cpe's long windows, the joint lock at a switch and tr's pull-in, included in tb

// Switch on both ends at the first frame at least two ahead, keeping the
// frame length, and wait for its commit. Returns the frame, or -1 when the
// commit does not land on it.
task automatic switch_at_frame(input int format, output int frame);
  int data;
  reg_read("FRAME", data);
  frame = (data + 2) & 'hffff;
  reg_write("FORMAT", format);
  reg_write("FRAME_LEN", frame_len);
  reg_write("ARM_FRAME", frame);
  reg_write("CTRL", 32'h1);
  check(tb_link_arm(frame, format, frame_len) == 0, "transmitter arms the switch");
  wait_commit(frame, 4 * frame_len / N);
  check(tb_link_stat("last_commit_frame") == frame, $sformatf(
        "the switch to %0d commits on frame %0d, last commit on %0.0f",
        format,
        frame,
        tb_link_stat(
            "last_commit_frame"
        )
        ));
  if (tb_link_stat("last_commit_frame") != frame) frame = -1;
endtask

// Symbol errors of one frame, with the residual of foe against the channel
// offset read at its end
task automatic frame_errors(input int frame, output real errors, output real ber,
                            output int residual);
  int freq;
  tb_link_reset_counts();
  wait_frame((frame + 1) & 'hffff, 2 * frame_len / N);
  errors = tb_link_stat("symbol_errors");
  ber = tb_link_stat("ber");
  reg_read("FREQ", freq);
  residual = freq - int'(tb_link_stat("carrier_offset") * 65536.0);
endtask

// PM-16-QAM just above its crossing with the cpe windows of a use case that
// names 200 symbols, loaded by a switch that keeps the format. foe leaves a
// residual frequency of tens of units, which turns the fourth power across a
// long window. The frames after the commit must be found and meet the BER
// target, and none may reach twice the target, which a frame at the target
// does not reach by noise. +window and +window_fine set the windows, +frames
// the frames checked.
task automatic test_cpe_window();
  int  window;
  int  window_fine;
  int  frames;
  int  frame;
  int  residual;
  int  worst_residual;
  int  missed;
  real errors;
  real ber;
  real worst;
  real worst_ber;
  real total_errors;
  real total_bits;
  real total_bit_errors;
  if (!$value$plusargs("window=%d", window)) window = 200;
  if (!$value$plusargs("window_fine=%d", window_fine)) window_fine = 200;
  if (!$value$plusargs("frames=%d", frames)) frames = 24;
  if (!$test$plusargs("format=")) link_format = 1;
  if (!$test$plusargs("frame_len=")) frame_len = 4096;
  set("random_jones", 1);
  set("carrier_offset", 0.01);
  set("linewidth", 1e-5);
  set("esn0_db", esn0_or(17.5));
  start_link();
  bring_up(link_timeout);
  wait_cycles(4 * frame_len / N);

  // Reset windows
  reg_read("FRAME", frame);
  frame = (frame + 1) & 'hffff;
  wait_frame(frame, 2 * frame_len / N);
  for (int i = 0; i < 2; i++) begin
    frame_errors(frame, errors, ber, residual);
    $display("%s: frame %0d with the reset windows: %0.0f symbol errors, BER %0.2e, FREQ %0d off",
             test_name, frame, errors, ber, residual);
    check(ber <= BER_TARGET, $sformatf("BER %0.2e with the reset windows", ber));
    frame = (frame + 1) & 'hffff;
  end

  reg_write("CPE_WINDOW", window);
  reg_write("CPE_WINDOW_FINE", window_fine);
  switch_at_frame(link_format, frame);
  if (frame < 0) begin
    check_model();
    return;
  end

  worst = 0.0;
  worst_ber = 0.0;
  worst_residual = 0;
  missed = 0;
  total_errors = 0.0;
  total_bits = 0.0;
  total_bit_errors = 0.0;
  for (int i = 0; i < frames; i++) begin
    frame_errors(frame, errors, ber, residual);
    $display("%s: frame %0d with W %0d and Wf %0d: %0.0f symbol errors, BER %0.2e, FREQ %0d off",
             test_name, frame, window, window_fine, errors, ber, residual);
    if (tb_link_stat("bits") == 0) missed++;
    total_errors += errors;
    total_bits += tb_link_stat("bits");
    total_bit_errors += tb_link_stat("bit_errors");
    if (errors > worst) begin
      worst = errors;
      worst_ber = ber;
      worst_residual = residual;
    end
    frame = (frame + 1) & 'hffff;
  end
  $display("%s: %0d frames, %0.0f symbol errors, worst frame %0.0f with FREQ %0d off, BER %0.2e",
           test_name, frames, total_errors, worst, worst_residual, total_bit_errors / total_bits);
  check(missed == 0, $sformatf("the framer finds every frame after the commit, %0d missed", missed
        ));
  check(total_bits > 0 && total_bit_errors <= BER_TARGET * total_bits, $sformatf(
        "BER %0.2e over %0d frames with the long windows", total_bit_errors / total_bits, frames));
  check(worst_ber <= 2.0 * BER_TARGET, $sformatf(
        "worst frame with the long windows at BER %0.2e, at most twice the target", worst_ber));
  check_frames();
  check_model();
endtask

// A switch into the joint-lock formats and back, before and after a
// quarter turn of transmitted y, so that one of the two rounds runs with an
// odd x/y quarter-turn parity. Every switch must cost no symbol error and
// count no slip of y.
task automatic test_joint_switch();
  int frame;
  int slips_y;
  int slips_before;
  int other;
  longint commit_index;
  longint error_index;
  real errors;
  if (!$test$plusargs("pol_delay=")) pol_delay = 16;
  if (!$value$plusargs("other_format=%d", other)) other = 2;
  set("esn0_db", esn0_or(24.0));
  start_link();
  bring_up(link_timeout);
  wait_cycles(4 * frame_len / N);

  for (int round = 0; round < 2; round++) begin
    if (round == 1) begin
      tb_link_reset_counts();
      set("rotate_y", 1);
      wait_cycles(2 * frame_len / N);
      errors = tb_link_stat("symbol_errors");
      $display("%s: %0.0f symbol errors across the quarter turn of y", test_name, errors);
      check(errors <= 4, $sformatf("%0.0f symbol errors at the quarter turn, at most 4", errors));
    end
    for (int step = 0; step < 2; step++) begin
      reg_read("CNT_CPE_SLIP_Y", slips_before);
      tb_link_reset_counts();
      switch_at_frame(step == 0 ? other : link_format, frame);
      if (frame < 0) continue;
      commit_index = N * (longint'(tb_link_stat("commit_cycle")) - stream_start) +
          longint'(tb_link_stat("commit_lane"));
      wait_frame((frame + 1) & 'hffff, 2 * frame_len / N);
      errors = tb_link_stat("symbol_errors");
      reg_read("CNT_CPE_SLIP_Y", slips_y);
      $display("%s: round %0d, switch to %0d on frame %0d: %0.0f symbol errors, %0d slips of y",
               test_name, round, step == 0 ? other : link_format, frame, errors,
               slips_y - slips_before);
      for (int i = 0; i < int'(errors) && i < 8; i++) begin
        error_index = tb_link_error_index(i, stream_start);
        $display("%s: symbol error at index %0d, %0d from the commit", test_name, error_index,
                 error_index - commit_index);
      end
      check(errors == 0, $sformatf(
            "no symbol error from the arm to the frame after the switch to %0d in round %0d, %0.0f",
            step == 0 ? other : link_format,
            round,
            errors
            ));
      check(slips_y == slips_before, $sformatf(
            "no slip of y counted at the switch to %0d in round %0d",
            step == 0 ? other : link_format,
            round
            ));
    end
  end
  check_frames();
  check_model();
endtask

// Acquisitions from a random sampling phase with the symbol-rate offset
// drawn in +/-50 ppm and the carrier within +/-2 GHz, the first from reset
// and each further one (+acquisitions) from a soft restart. No slip may be
// counted or marked in the +pullin_symbols after each start, the end of the
// boosted pull-in with some margin. With +edge_acquisition the Farrow phase
// of that acquisition must reach the window edge.
localparam int TAU_EDGE = 3 * 2 ** 17;

task automatic test_pullin();
  int acquisitions;
  int drops;
  int inserts;
  int drops_before;
  int inserts_before;
  longint symbols;
  longint marks_before;
  longint start;
  int phase;
  int low;
  int high;
  int at_edge;
  int edge_acquisition;
  real rate;
  real offset;
  if (!$value$plusargs("acquisitions=%d", acquisitions)) acquisitions = 1;
  if (!$value$plusargs("pullin_symbols=%d", symbols)) symbols = 20000;
  if (!$value$plusargs("edge_acquisition=%d", edge_acquisition)) edge_acquisition = -1;
  set("random_jones", 1);
  set("linewidth", 1e-5);
  set("esn0_db", esn0_or(9.3));
  set("start_phase", real'($urandom_range(999)) / 1000.0);
  drops   = 0;
  inserts = 0;
  for (int i = 0; i < acquisitions; i++) begin
    rate   = real'($urandom_range(100000)) / 1000.0 - 50.0;
    offset = real'($urandom_range(156000)) / 1e6 - 0.078;
    set("rate_ppm", rate);
    set("carrier_offset", offset);
    drops_before   = drops;
    inserts_before = inserts;
    marks_before   = slip_marks;
    if (i == 0) start_link();
    else soft_restart();
    while (stream_start == 0 || cycle < stream_start) @(clock_done);

    // Farrow phase through the pull-in, which stops at the window edge
    // during the boost instead of wrapping
    start = cycle;
    low = 0;
    high = 0;
    at_edge = 0;
    while ((cycle - start) * SYM_L < symbols) begin
      reg_read("TR_PHASE", phase);
      if (phase < low) low = phase;
      if (phase > high) high = phase;
      if (phase >= TAU_EDGE - 1 || phase <= -TAU_EDGE) at_edge++;
    end
    reg_read("CNT_SLIP_DROP", drops);
    reg_read("CNT_SLIP_INSERT", inserts);
    $display("%s: acquisition %0d at %0.3f ppm, offset %0.4f Rs: %0d drops, %0d inserts, %0d marks",
             test_name, i, rate, offset, drops - drops_before, inserts - inserts_before,
             slip_marks - marks_before);
    $display("%s: acquisition %0d: TR_PHASE from %0d to %0d, %0d reads at the window edge",
             test_name, i, low, high, at_edge);
    if (i == edge_acquisition) begin
      check(at_edge > 0, $sformatf("TR_PHASE reaches the window edge in acquisition %0d", i));
    end
    check(drops == drops_before && inserts == inserts_before && slip_marks == marks_before,
          $sformatf("no slip in the %0d symbols of acquisition %0d at %0.3f ppm", symbols, i, rate
          ));
  end
  check_model();
endtask
