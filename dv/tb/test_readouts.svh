// Readout checks against the chain model, report mismatches and frame-length switches

  // Model EVM sums of the det output, in tb_readouts.c
  import "DPI-C" function void tb_evm_start();
  import "DPI-C" function int tb_evm_sample(input longint cycle);
  import "DPI-C" function int tb_evm_recorded();
  import "DPI-C" function longint tb_evm_beat_cycle(input int beat);
  import "DPI-C" function longint tb_evm_window(
    input int first,
    input int beats,
    input int which
  );

  localparam int EVM_SUMS = 4;

  // How far, in clocks, the first beat of the first window may lie from the
  // clock that hands the EVM_BEATS write to the register block
  localparam int EVM_START_SLACK = 8;

  typedef longint evm_result_t[EVM_SUMS];

  // Every clock's model det beat goes into the EVM record
  task automatic evm_recorder();
    tb_evm_start();
    fork
      forever begin
        @(clock_done);
        void'(tb_evm_sample(cycle));
      end
    join_none
  endtask

  function automatic string evm_name(input int which);
    case (which)
      0: return "ERROR_X";
      1: return "REF_X";
      2: return "ERROR_Y";
      default: return "REF_Y";
    endcase
  endfunction

  function automatic longint register_pair(input int low, input int high);
    return ((longint'(high) & 64'hffff) << 32) | longint'(unsigned'(low));
  endfunction

  task automatic evm_read(output int serial, output evm_result_t result);
    int low;
    int high;
    reg_read("EVM_SEQ", serial);
    for (int which = 0; which < EVM_SUMS; which++) begin
      reg_read({"EVM_", evm_name(which), "_LO"}, low);
      reg_read({"EVM_", evm_name(which), "_HI"}, high);
      result[which] = register_pair(low, high);
    end
  endtask

  // Results of one window, frozen by HOLD while the eight words are read
  task automatic evm_read_held(output int serial, output evm_result_t result);
    reg_write("EVM_CTRL", 1);
    evm_read(serial, result);
    reg_write("EVM_CTRL", 0);
  endtask

  task automatic evm_wait_sequence(input int target, input int timeout);
    int serial;
    longint start;
    start = cycle;
    serial = target - 1;
    while (serial < target && cycle - start < longint'(timeout)) reg_read("EVM_SEQ", serial);
    check(serial >= target, $sformatf("EVM_SEQ reaches %0d within %0d clocks", target, timeout));
  endtask

  function automatic bit evm_matches(input int first, input int beats, input evm_result_t result);
    for (int which = 0; which < EVM_SUMS; which++) begin
      if (tb_evm_window(first, beats, which) != result[which]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic evm_check_window(input int window, input int first, input int beats,
                                  input evm_result_t result, input string when);
    longint expected;
    for (int which = 0; which < EVM_SUMS; which++) begin
      expected = tb_evm_window(first + (window - 1) * beats, beats, which);
      check(expected >= 0, $sformatf("model beats of EVM window %0d recorded", window));
      check(result[which] == expected, $sformatf(
            "EVM_%s of window %0d %s is %0d, model %0d", evm_name(which), window, when,
            result[which], expected));
    end
  endtask

  // EVM windows against the model's det sums: three in steady traffic, one
  // across a soft restart, whose gap must not count as beats, and a window
  // that ends under HOLD, which must be discarded
  task automatic test_evm();
    int beats;
    int base_sequence;
    int serial;
    int window;
    int first;
    longint write_cycle;
    longint beat_cycle;
    evm_result_t result;
    evm_result_t held;
    if (!$value$plusargs("evm_beats=%d", beats)) beats = 600;
    set("esn0_db", esn0_or(16.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);

    evm_recorder();
    reg_write("EVM_BEATS", beats);
    write_cycle = command_cycle;
    reg_read("EVM_SEQ", base_sequence);

    // The first window fixes which model beat the windows start from
    evm_wait_sequence(base_sequence + 1, 4 * beats);
    evm_read_held(serial, result);
    window = serial - base_sequence;
    first  = -1;
    for (int beat = 0; beat < tb_evm_recorded() && first < 0; beat++) begin
      beat_cycle = tb_evm_beat_cycle(beat);
      if (beat_cycle > write_cycle + longint'(EVM_START_SLACK)) break;
      if (beat_cycle >= write_cycle - longint'(EVM_START_SLACK) &&
          evm_matches(beat - (window - 1) * beats, beats, result)) begin
        first = beat - (window - 1) * beats;
      end
    end
    check(window >= 1, $sformatf("EVM window %0d read after the EVM_BEATS write", window));
    check(first >= 0, $sformatf(
          "EVM window %0d equals the model's sums over %0d beats starting within %0d clocks of the write",
          window, beats, EVM_START_SLACK));
    if (first < 0) begin
      for (int which = 0; which < EVM_SUMS; which++) begin
        $display("%s: EVM_%s %0d, model from the first beat after the write %0d", test_name,
                 evm_name(which), result[which], tb_evm_window(0, beats, which));
      end
      check_model();
      finish_test();
    end
    $display("%s: EVM windows start at model beat %0d, clock %0d, %0d clocks after the write",
             test_name, first, tb_evm_beat_cycle(first), tb_evm_beat_cycle(first) - write_cycle);
    $display("%s: EVM^2 x %0.4f y %0.4f over window %0d", test_name,
             real'(result[0]) / real'(result[1]), real'(result[2]) / real'(result[3]), window);

    // Later windows follow on beat by beat
    for (int round = 0; round < 2; round++) begin
      evm_wait_sequence(serial + 1, 4 * beats);
      evm_read_held(serial, result);
      evm_check_window(serial - base_sequence, first, beats, result, "in traffic");
    end

    // A window across a soft restart counts only the valid beats of det
    evm_wait_sequence(serial + 1, 4 * beats);
    reg_read("EVM_SEQ", serial);
    wait_cycles(beats / 3);
    soft_restart();
    evm_wait_sequence(serial + 1, 4 * beats + int'(RESTART_WAIT));
    evm_read_held(window, result);
    check(window == serial + 1, $sformatf("EVM window %0d across the soft restart is read, EVM_SEQ %0d",
                                            serial + 1 - base_sequence, window - base_sequence));
    evm_check_window(window - base_sequence, first, beats, result, "across a soft restart");
    serial = window;

    // A window that ends under HOLD is lost and the results stay
    evm_wait_sequence(serial + 1, 4 * beats);
    reg_write("EVM_CTRL", 1);
    evm_read(serial, held);
    wait_cycles(2 * beats + 16);
    evm_read(window, result);
    reg_write("EVM_CTRL", 0);
    check(window == serial, $sformatf("EVM_SEQ stays at %0d under HOLD, reads %0d", serial,
                                        window));
    for (int which = 0; which < EVM_SUMS; which++) begin
      check(result[which] == held[which], $sformatf(
            "EVM_%s holds %0d under HOLD, reads %0d", evm_name(which), held[which], result[which]));
    end
    check(tb_evm_recorded() > 0, "the model's det beats were recorded");
    check_model();
  endtask

  // A format switch that also changes the frame length, then a second switch
  // on the new length. Both trackers must take the new length at the first
  // commit, or the second one puts commit_y on the wrong y start.
  task automatic test_length_switch();
    int frame;
    int first_len;
    int second_len;
    int second_format;
    if (!$test$plusargs("pol_delay=")) pol_delay = 16;
    if (!$value$plusargs("new_len=%d", second_len)) second_len = frame_len + frame_len / 2;
    if (!$value$plusargs("new_format=%d", second_format)) second_format = 1;
    set("esn0_db", esn0_or(22.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    first_len = frame_len;

    reg_write("FRAME_LEN", second_len);
    arm_switch(link_format, frame);
    check(tb_link_arm(frame, link_format, second_len) == 0, "transmitter arms the new length");
    wait_commit(frame, 5 * first_len / N);
    check(tb_link_stat("last_commit_frame") == frame, $sformatf(
          "the length switch commits on frame %0d, last commit seen on %0.0f", frame,
          tb_link_stat("last_commit_frame")));
    wait_cycles(4 * second_len / N);

    arm_switch(second_format, frame);
    check(tb_link_arm(frame, second_format, second_len) == 0, "transmitter arms the format switch");
    tb_link_reset_counts();
    wait_commit(frame, 5 * second_len / N);
    check(tb_link_stat("last_commit_frame") == frame, $sformatf(
          "the format switch commits on frame %0d, last commit seen on %0.0f", frame,
          tb_link_stat("last_commit_frame")));
    wait_cycles(2 * second_len / N);
    $display("%s: BER %0.3e over %0.0f bits across the second switch", test_name,
             tb_link_stat("ber"), tb_link_stat("bits"));
    check(tb_link_stat("bits") > 0, "bits compared across the second switch");
    check(tb_link_stat("ber") <= BER_TARGET, $sformatf(
          "BER %0.3e across the second switch within %0.1e", tb_link_stat("ber"), BER_TARGET));
    check_frames();
    check_model();
  endtask

  // Reports with wrong frame numbers while tr slips every hundred-odd beats.
  // The link adds an offset to the number of every report, seen by the DUT
  // and the model alike, and the offset changes every second report. Each
  // pair re-anchors both trackers, always to the right start: at its first
  // report, which alone disagrees, under the plain report rule, or at its
  // second, after both have disagreed, where a report must be confirmed by
  // one that agrees with it. Some re-anchors fall on a beat with a slip,
  // whose own step the anchor must take.
  localparam int REPORT_NUMBER_ERROR = 1000;

  int report_changes;
  int report_window_reports;
  longint report_cycles[$];

  task automatic report_changer();
    real seen;
    int  offset;
    seen = tb_link_stat("reports");
    offset = REPORT_NUMBER_ERROR;
    set("report_number_offset", offset);
    fork
      forever begin
        @(clock_done);
        if (tb_link_stat("reports") != seen) begin
          seen = tb_link_stat("reports");
          if (report_changes > 0) begin
            report_cycles.push_back(cycle);
            report_window_reports++;
            report_changes--;
            if (report_window_reports % 2 == 0) begin
              offset = (offset == 0 && report_changes > 0) ? REPORT_NUMBER_ERROR : 0;
              set("report_number_offset", offset);
            end
          end
        end
      end
    join_none
  endtask

  task automatic test_report_anchor();
    real slip_rate;
    int reports;
    int mismatches;
    int reports_after;
    int mismatches_after;
    int window;
    int exact;
    int near;
    longint compare_cycle;
    longint settle_cycle;
    int compare_delay;
    int settle_clocks;
    int pairs;
    int counted;
    int anchor_report;
    int last_mismatches;
    int now_mismatches;
    real framer_reports;
    if (!$test$plusargs("frame_len=")) frame_len = N * (report_delay + int'(LATENCY) + 8);
    if (!$value$plusargs("changed_reports=%d", window)) window = 1200;
    if (!$value$plusargs("slip_rate_ppm=%f", slip_rate)) slip_rate = -3000.0;
    set("esn0_db", esn0_or(18.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);

    // Steady slips: a rate beyond the synthesizer's range, reached slowly,
    // inserts below it and drops above it. A drop on a reported start makes
    // the report ambiguous, and the re-anchor must still cost exactly the
    // two mismatches of its pair, so both directions are run.
    set("rate_target_ppm", slip_rate);
    set("rate_slew_ppm", SLIP_RAMP_PPM);
    while (tb_link_stat("rate_ppm") != slip_rate) @(clock_done);
    wait_cycles(4 * frame_len / N);

    // Counters are read well clear of any report
    framer_reports = tb_link_stat("reports");
    while (tb_link_stat("reports") == framer_reports) @(clock_done);
    wait_cycles(16);
    reg_read("CNT_REPORT", reports);
    reg_read("CNT_REPORT_MISMATCH", mismatches);
    report_changes = 4 * (window / 4);
    report_window_reports = 0;
    report_changer();
    last_mismatches = mismatches;
    settle_clocks = 4 * frame_len / N + 16;
    while (report_changes > 0 || cycle < settle_cycle) begin
      reg_read("CNT_REPORT_MISMATCH", now_mismatches);
      if (now_mismatches != last_mismatches && $test$plusargs("report_trace")) begin
        $display("%s: cycle %0d: mismatches %0d after %0d window reports", test_name, cycle,
                 now_mismatches - mismatches, report_window_reports);
      end
      last_mismatches = now_mismatches;
      if (report_changes > 0) settle_cycle = cycle + longint'(settle_clocks);
    end
    framer_reports = tb_link_stat("reports");
    while (tb_link_stat("reports") == framer_reports) @(clock_done);
    wait_cycles(16);
    reg_read("CNT_REPORT", reports_after);
    reg_read("CNT_REPORT_MISMATCH", mismatches_after);

    // Both reports of a pair disagree with the prediction, and the second one
    // confirms the candidate and re-anchors
    pairs = report_window_reports / 2;
    counted = mismatches_after - mismatches;
    check(counted == 2 * pairs, $sformatf(
          "CNT_REPORT_MISMATCH counts %0d for %0d pairs: two for each pair", counted, pairs));
    anchor_report = 1;

    // Which re-anchors fell on a beat with a slip: the compare beat is K + 4
    // beats after the reported one, which left R clocks before the report
    exact = 0;
    near  = 0;
    compare_delay = eq_latency(N) + pal_latency(N) + foe_latency(N) + cpe_latency(N) +
        det_latency(N) + dif_latency(N) + 5;
    foreach (report_cycles[i]) begin
      if (i % 2 != anchor_report) continue;
      compare_cycle = report_cycles[i] + longint'(compare_delay);
      foreach (slip_log[k]) begin
        longint beat;
        beat = slip_log[k] / SYM_L + stream_start;
        if (beat == compare_cycle) exact++;
        if (beat >= compare_cycle - 1 && beat <= compare_cycle + 1) near++;
      end
    end
    $display("%s: %0d reports in the window, %0d mismatches, %0d slip marks, %0d re-anchors on a slip beat (%0d within a beat)",
             test_name, report_window_reports, counted, slip_marks, exact, near);
    check(slip_marks >= 4, $sformatf("%0d slips while the reports were changed", slip_marks));
    check(near >= 1, "a re-anchor fell on a beat with a slip");
    check(reports_after - reports >= report_window_reports, $sformatf(
          "CNT_REPORT counts %0d reports, the framer sent at least %0d", reports_after - reports,
          report_window_reports));
    check_frames();
    check_model();
  endtask
