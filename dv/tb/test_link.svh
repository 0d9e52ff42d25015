// Timing forced beyond what tr follows: slip accounting, track loss and the way back

  import "DPI-C" function longint tb_sent_symbols(input longint cycle);
  import "DPI-C" function real tb_sent_position(input longint cycle);

  // UNIT_STATUS and STATUS fields
  localparam int UNIT_TR_LOCKED = 1;
  localparam int UNIT_TR_TRACK_LOST = 5;
  localparam int IRQ_TRACK_LOST = 12;
  localparam int IRQ_REPORT_MISMATCH = 9;
  localparam int ACQ_CARRIER_CODE = 3;
  localparam int ACQ_UP_CODE = 5;

  // The Farrow window spans a symbol and a half either way, the ADC beat
  // that samples a symbol is fixed to within a symbol, and a slide is
  // reported some beats after its symbol left, so an accounted stream keeps
  // its distance to within this many symbols
  localparam longint ACCOUNT_SLACK = 3;

  // Once the loop has settled again, the sampling phase is back near the
  // middle of the window, so the distance with its fraction returns to its
  // start. A symbol lost or repeated without a mark moves it by a whole one.
  localparam real ACCOUNT_SETTLED = 0.5;

  // Slip accounting on the output stream: the symbols the channel sent
  // before the ADC beat of each output beat, less the drops plus the inserts
  // marked so far, against the symbols out
  longint account_out;
  longint account_drops;
  longint account_inserts;
  longint account_first;
  longint account_low;
  longint account_high;
  longint account_last;
  longint account_beyond_cycle;
  real account_first_position;
  real account_last_position;
  int account_unlogged;
  bit account_running;

  task automatic account_start();
    account_out = 0;
    account_drops = 0;
    account_inserts = 0;
    account_first = -1;
    account_low = 0;
    account_high = 0;
    account_beyond_cycle = -1;
    account_first_position = 0.0;
    account_last_position = 0.0;
    account_unlogged = 0;
    account_running = 1'b1;
    fork
      while (account_running) begin
        @(clock_done);
        account_beat();
      end
    join_none
  endtask

  task automatic account_beat();
    longint sent;
    longint distance;
    real position;
    if (!rst_n || !m_axis_tvalid) return;
    for (int lane = 0; lane < N; lane++) begin
      if (m_axis_tdata[AXIS_SYM_W*lane+SYM_SLIP]) begin
        if (m_axis_tuser[USER_OVERRUN]) account_drops++;
        else account_inserts++;
      end
    end
    account_out += SYM_L;
    sent = tb_sent_symbols(cycle - LATENCY);
    position = tb_sent_position(cycle - LATENCY);
    if (sent < 0 || position < 0.0) begin
      account_unlogged++;
      return;
    end
    distance = sent - account_drops + account_inserts - account_out;
    account_last = distance;
    account_last_position = position - real'(account_drops - account_inserts + account_out);
    if (account_first < 0) begin
      account_first_position = account_last_position;
      account_first = distance;
      account_low = distance;
      account_high = distance;
    end
    if (distance < account_low) account_low = distance;
    if (distance > account_high) account_high = distance;
    if ((distance - account_first > ACCOUNT_SLACK || account_first - distance > ACCOUNT_SLACK) &&
        account_beyond_cycle < 0) begin
      account_beyond_cycle = cycle;
      $display("%s: cycle %0d: %0d symbols sent, %0d out, %0d drops, %0d inserts, distance %0d moved by %0d",
               test_name, cycle, sent, account_out, account_drops, account_inserts, distance,
               distance - account_first);
    end
  endtask

  // shift is how far the link delay itself moved, in symbols. The settled
  // distance moves by up to that much, depending on how far tr's recentring
  // has taken the sampling phase back, so the bounds widen towards it.
  task automatic account_check(input string what, input real shift = 0.0);
    real settled;
    account_running = 1'b0;
    settled = account_last_position - account_first_position;
    if (shift < 0.0 && settled < 0.0) settled = settled > shift ? 0.0 : settled - shift;
    if (shift > 0.0 && settled > 0.0) settled = settled < shift ? 0.0 : settled - shift;
    $display("%s: distance from sent to out %0d to %0d symbols, %0d at the end (%0.3f with the sampling phase), %0d drops and %0d inserts marked %s",
             test_name, account_low - account_first, account_high - account_first,
             account_last - account_first, settled, account_drops, account_inserts, what);
    check(account_first >= 0 && account_unlogged == 0, $sformatf(
          "slip accounting ran on every beat %s, %0d beats without the sent count", what,
          account_unlogged));
    check(account_high - account_first <= ACCOUNT_SLACK && account_first - account_low <= ACCOUNT_SLACK,
          $sformatf(
          "every symbol sent is accounted for by the slip marks %s, distance moved by %0d to %0d",
          what, account_low - account_first, account_high - account_first));
    check(settled < ACCOUNT_SETTLED && settled > -ACCOUNT_SETTLED, $sformatf(
          "no symbol lost or repeated without a mark %s, the settled distance moved by %0.3f symbols",
          what, settled));
  endtask

  // Link state seen through the registers while the rate is forced
  int watch_reads;
  int watch_lost_reads;
  int watch_locked_while_lost;
  longint watch_unlocked;
  longint watch_track_lost;
  longint watch_link_down;
  int watch_lowest_acq;

  // The first TR_TRACK_LOST read may trail the model's flag by the polling
  // interval and the monitor's register stage
  localparam longint TRACK_SEEN_CLOCKS = 32;

  task automatic watch_reset();
    watch_reads = 0;
    watch_lost_reads = 0;
    watch_locked_while_lost = 0;
    watch_unlocked = -1;
    watch_track_lost = -1;
    watch_link_down = -1;
    watch_lowest_acq = ACQ_UP_CODE;
  endtask

  task automatic watch_status();
    int unit;
    // Status words are read whole and only some flags are tested
    /* verilator lint_off UNUSEDSIGNAL */
    int status;
    /* verilator lint_on UNUSEDSIGNAL */
    reg_read("UNIT_STATUS", unit);
    reg_read("STATUS", status);
    watch_reads++;
    if (!unit[UNIT_TR_LOCKED] && watch_unlocked < 0) watch_unlocked = cycle;
    if (unit[UNIT_TR_TRACK_LOST]) begin
      watch_lost_reads++;
      if (unit[UNIT_TR_LOCKED]) watch_locked_while_lost++;
      if (watch_track_lost < 0) watch_track_lost = cycle;
    end
    if (status[2:0] != 3'(ACQ_UP_CODE) && watch_link_down < 0) watch_link_down = cycle;
    if (int'(status[2:0]) < watch_lowest_acq) watch_lowest_acq = int'(status[2:0]);
  endtask

  // What a track loss must have done by the end of the forcing
  task automatic check_track_loss(input string what);
    int data;
    real first;
    reg_read("IRQ_STATUS", data);
    first = tb_link_stat("model_track_first");
    $display("%s: %s: lock fell at cycle %0d, TR_TRACK_LOST read at %0d (model %0.0f, %0.0f rises, %0.0f clocks high), link down at %0d, lowest state %0d, IRQ_STATUS 0x%04x, irq %0d",
             test_name, what, watch_unlocked, watch_track_lost, first,
             tb_link_stat("model_track_rises"), tb_link_stat("model_track_high"), watch_link_down,
             watch_lowest_acq, data, irq);
    check(first >= 0, $sformatf("the model's tr loses track %s", what));
    check(watch_track_lost >= 0, $sformatf("TR_TRACK_LOST is set %s", what));
    check(watch_track_lost >= longint'(first) && watch_track_lost <= longint'(first) + TRACK_SEEN_CLOCKS,
          $sformatf("TR_TRACK_LOST first read at cycle %0d, the model's flag rose at %0.0f",
                    watch_track_lost, first));
    check(watch_unlocked >= 0, $sformatf("the lock flag falls %s", what));
    check(watch_locked_while_lost == 0, $sformatf(
          "TR_LOCKED low in every read with TR_TRACK_LOST, %0d of %0d reads had both",
          watch_locked_while_lost, watch_lost_reads));
    check(data[IRQ_TRACK_LOST], "the TRACK_LOST cause is set");
    check(irq, "irq_o follows the enabled TRACK_LOST cause");
    check(watch_lowest_acq == 1, $sformatf(
          "the link falls back to ACQ_TIMING and no further, lowest state %0d", watch_lowest_acq));
  endtask

  // A run that keeps its track: the model's flag never rose, and the
  // registers agree with it
  task automatic check_track_kept(input string what);
    int data;
    reg_read("IRQ_STATUS", data);
    $display("%s: track kept %s: TR_TRACK_LOST read at %0d, lock fell at %0d, link down at %0d, lowest state %0d, IRQ_STATUS 0x%04x, irq %0d",
             test_name, what, watch_track_lost, watch_unlocked, watch_link_down, watch_lowest_acq,
             data, irq);
    check(tb_link_stat("model_track_rises") == 0, $sformatf("the model's tr keeps its track %s",
                                                            what));
    check(watch_track_lost < 0, $sformatf("TR_TRACK_LOST is never read %s", what));
    check(!data[IRQ_TRACK_LOST], $sformatf("the TRACK_LOST cause stays clear %s", what));
    check(!data[7], $sformatf("the LINK_DOWN cause stays clear %s", what));
    check(!irq, $sformatf("irq_o stays low %s", what));
    check(watch_lowest_acq == ACQ_UP_CODE, $sformatf(
          "the link stays in ACQ_UP %s, lowest state %0d", what, watch_lowest_acq));
  endtask

  // Once the link is back, the flags are as in steady traffic
  task automatic check_track_back();
    int unit;
    reg_read("UNIT_STATUS", unit);
    check(unit[UNIT_TR_LOCKED] && !unit[UNIT_TR_TRACK_LOST], $sformatf(
          "TR_LOCKED set and TR_TRACK_LOST clear with the link back, UNIT_STATUS 0x%02x", unit));
    check(tb_link_stat("model_track_lost") == 0, "the model's flag is clear with the link back");
  endtask

  // Drives the rate to a target at a slew, watching the registers meanwhile
  task automatic drive_rate(input real target, input real slew, input longint timeout);
    longint start;
    start = cycle;
    set("rate_target_ppm", target);
    set("rate_slew_ppm", slew);
    while (tb_link_stat("rate_ppm") != target && cycle - start < timeout) watch_status();
    check(tb_link_stat("rate_ppm") == target, $sformatf(
          "the symbol rate reaches %0.0f ppm within %0d cycles", target, timeout));
  endtask

  task automatic watch_cycles(input longint clocks);
    longint start;
    start = cycle;
    while (cycle - start < clocks) watch_status();
  endtask

  // After the forcing the link must come back and meet the BER target. A
  // report window that holds more than eight slips may move the frame marks
  // while the link is up (the control specification's slip history), so the
  // marks are checked from the return on, and against the model throughout.
  task automatic check_link_back(input string what);
    real ber;
    real bits;
    real found;
    real untagged;
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);
    found = tb_link_stat("frames_found");
    untagged = tb_link_stat("frames_untagged");
    measure(measure_symbols, ber, bits);
    $display("%s: BER %0.3e over %0.0f bits %s, %0.0f found frames without a mark before", test_name,
             ber, bits, what, untagged);
    check(bits >= measure_symbols, $sformatf("bits compared %s", what));
    check(ber <= BER_TARGET, $sformatf("BER %0.3e %s within %0.1e", ber, what, BER_TARGET));
    check(tb_link_stat("frames_found") > found, $sformatf("the framer finds frames %s", what));
    check(tb_link_stat("frames_untagged") == untagged, $sformatf(
          "every frame found %s carries its mark, %0.0f do not", what,
          tb_link_stat("frames_untagged") - untagged));
    check(tb_link_stat("format_mismatches") == 0, "output format matches the transmitter");
  endtask

  // The symbol rate driven beyond twice the synthesizer range, where no
  // slip can keep up, then back. The ramp is one the loop follows, so the
  // track is lost by the rate alone.
  task automatic test_track_force();
    real force_ppm;
    real ramp;
    int hold;
    if (!$value$plusargs("force_ppm=%f", force_ppm)) force_ppm = 4500.0;
    if (!$value$plusargs("force_ramp=%f", ramp)) begin
      ramp = 0.005 * (64.0 / N) * (64.0 / N);
      if (ramp > 0.05) ramp = 0.05;
    end
    if (!$value$plusargs("force_hold=%d", hold)) hold = 2000;
    set("esn0_db", esn0_or(18.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    reg_write("IRQ_STATUS", 32'h1fff);
    reg_write("IRQ_ENABLE", 1 << IRQ_TRACK_LOST);
    account_start();
    watch_reset();

    drive_rate(force_ppm, ramp, longint'(2.0 * force_ppm / ramp / N) + 1000);
    watch_cycles(longint'(hold));
    check_track_loss($sformatf("at %0.0f ppm", force_ppm));
    drive_rate(0.0, ramp, longint'(2.0 * force_ppm / ramp / N) + 1000);
    check_link_back("after the forcing");
    check_track_back();
    account_check($sformatf("through the forcing at %0.0f ppm and back", force_ppm));
    check_model();
  endtask

  // A symbol-rate ramp ten times steeper than tr's loop follows, up to a
  // rate inside the synthesizer range, where the link must come back. At
  // N = 4 the proportional step alone holds the ramp while the integrator
  // catches up, at the cost of one slip at most, and only a slide sets
  // track_lost. So there the run may keep its track, which the model's flag
  // decides, and the link must then stay up and the arm commit on its
  // frame. At N = 4 the ramp is over in some 30 clocks and the slip comes
  // more than 200 clocks later, so the hold is longer there.
  task automatic test_track_ramp();
    real target;
    real slope;
    real commits;
    int hold;
    int data;
    int armed;
    bit kept;
    string what;
    if (!$value$plusargs("ramp_target=%f", target)) target = 1500.0;
    if (!$value$plusargs("ramp_slope=%f", slope)) slope = 10.0 * 0.005 * (64.0 / N) * (64.0 / N);
    if (!$value$plusargs("ramp_hold=%d", hold)) hold = N == 4 ? 2000 : 200;
    set("esn0_db", esn0_or(18.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    reg_write("IRQ_STATUS", 32'h1fff);
    reg_write("IRQ_ENABLE", 1 << IRQ_TRACK_LOST);
    account_start();
    watch_reset();

    // An arm eight frames ahead, which a track loss must cancel
    reg_read("FRAME", data);
    armed = ((data & 'hffff) + 8) & 'hffff;
    reg_write("ARM_FRAME", armed);
    reg_write("CTRL", 32'h1);
    reg_read("STATUS", data);
    check(data[5], "the arm before the ramp is pending");
    commits = tb_link_stat("commit_frames");

    what = $sformatf("in the ramp of %0.4f ppm per symbol to %0.0f ppm", slope, target);
    drive_rate(target, slope, longint'(2.0 * target / slope / N) + 1000);
    watch_cycles(longint'(hold));
    kept = N == 4 && tb_link_stat("model_track_first") < 0;
    if (kept) begin
      check_track_kept(what);
    end else begin
      check_track_loss(what);
      reg_read("IRQ_STATUS", data);
      check(data[2], "the track loss cancels the pending arm");
      reg_read("STATUS", data);
      check(!data[5] && !data[6], "nothing pending or in flight after the track loss");
    end
    check_link_back("after the ramp");
    if (kept) begin
      check_track_kept("through the run");
      check(tb_link_stat("commit_frames") == commits + 1 && tb_link_stat(
            "last_commit_frame") == armed, $sformatf(
            "the arm commits on frame %0d with the track kept, last commit on %0.0f", armed,
            tb_link_stat("last_commit_frame")));
    end else begin
      check(tb_link_stat("commit_frames") == commits, "the cancelled arm never commits");
    end
    check_track_back();
    account_check($sformatf("through the ramp to %0.0f ppm", target));
    if (N == 4) begin
      check(account_drops + account_inserts <= 1, $sformatf(
            "at most one slip at N = 4, %0d drops and %0d inserts marked", account_drops,
            account_inserts));
    end
    check_model();
  endtask

  // A link held up near the BER threshold of PM-2-PPM-QPSK for about 10^6
  // symbols. The averaged timing vector fades into its own noise now and
  // then while the sampling phase stands still, and tr must not take its
  // wandering angle for a slide. So no slip may be counted or marked and no
  // track loss raised while the link is up. TRACK_LOST is read from the
  // sticky cause as well, which catches a flag shorter than the polling. A
  // false slide shows in the slip accounting as a mark with no symbol moved.
  task automatic test_threshold_track();
    int drops_before;
    int inserts_before;
    int drops;
    int inserts;
    int data;
    int lost_reads;
    int down_reads;
    int reads;
    longint marks_before;
    longint symbols;
    longint start;
    real rises_before;
    if (!$test$plusargs("format=")) link_format = 4;
    symbols = $test$plusargs("measure_symbols=") ? measure_symbols : 1000000;
    use_case_impairments(esn0_or(7.8));
    start_link();
    bring_up(link_timeout);
    reg_write("IRQ_STATUS", 32'h1fff);
    reg_read("CNT_SLIP_DROP", drops_before);
    reg_read("CNT_SLIP_INSERT", inserts_before);
    marks_before = slip_marks;
    rises_before = tb_link_stat("model_track_rises");
    tb_link_reset_counts();
    account_start();

    start = cycle;
    reads = 0;
    lost_reads = 0;
    down_reads = 0;
    while (cycle - start < (symbols + SYM_L - 1) / SYM_L) begin
      reg_read("UNIT_STATUS", data);
      if (data[UNIT_TR_TRACK_LOST]) lost_reads++;
      reg_read("STATUS", data);
      if (data[2:0] != 3'(ACQ_UP_CODE)) down_reads++;
      reads++;
    end

    reg_read("CNT_SLIP_DROP", drops);
    reg_read("CNT_SLIP_INSERT", inserts);
    reg_read("IRQ_STATUS", data);
    $display("%s: %0d clocks up, %0d drops and %0d inserts counted, %0d slip marks, %0d of %0d reads with TR_TRACK_LOST and %0d out of ACQ_UP, model track losses %0.0f, BER %0.3e over %0.0f bits",
             test_name, cycle - start, drops - drops_before, inserts - inserts_before,
             slip_marks - marks_before, lost_reads, reads, down_reads,
             tb_link_stat("model_track_rises") - rises_before, tb_link_stat("ber"),
             tb_link_stat("bits"));
    check(drops == drops_before && inserts == inserts_before, $sformatf(
          "no slip counted with the link up, %0d drops and %0d inserts", drops - drops_before,
          inserts - inserts_before));
    check(slip_marks == marks_before, $sformatf(
          "no slip mark on the output with the link up, %0d marks", slip_marks - marks_before));
    check(lost_reads == 0 && !data[IRQ_TRACK_LOST], $sformatf(
          "TR_TRACK_LOST never set with the link up, %0d reads, IRQ_STATUS 0x%04x", lost_reads, data));
    check(tb_link_stat("model_track_rises") == rises_before, "the model's tr keeps its track");
    check(down_reads == 0, $sformatf("the link stays in ACQ_UP, %0d reads below", down_reads));
    account_check("with the link up");
    check(tb_link_stat("bits") >= real'(symbols), "bits compared with the link up");
    check_frames();
    check_model();
  endtask

  // Ambiguous framer reports: the test drives the reports itself, naming a
  // start on a drop, with the framer's own reports muted meanwhile
  import "DPI-C" function int tb_link_inject_report(
    input longint cycle,
    input int     frame,
    input int     lane
  );

  // Output indices of frame marks and slips, and the direction of each slip
  longint mark_log[$];
  longint slip_at[$];
  bit slip_drop_log[$];
  bit marks_running;

  task automatic marks_start();
    mark_log.delete();
    slip_at.delete();
    slip_drop_log.delete();
    marks_running = 1'b1;
    fork
      while (marks_running) begin
        @(clock_done);
        if (rst_n && m_axis_tvalid) begin
          for (int lane = 0; lane < N; lane++) begin
            longint index;
            index = SYM_L * (cycle - stream_start) + longint'(lane);
            if (m_axis_tdata[AXIS_SYM_W*lane+SYM_FRAME]) mark_log.push_back(index);
            if (m_axis_tdata[AXIS_SYM_W*lane+SYM_SLIP]) begin
              slip_at.push_back(index);
              slip_drop_log.push_back(m_axis_tuser[USER_OVERRUN]);
            end
          end
        end
      end
    join_none
  endtask

  // A start moved by every slip after a given index, as ctl moves its marks
  function automatic longint moved_start(input longint start, input longint since);
    longint position;
    position = start;
    foreach (slip_at[i]) begin
      if (slip_at[i] <= since) continue;
      if (!slip_drop_log[i] && position >= slip_at[i]) position++;
      else if (slip_drop_log[i] && position > slip_at[i]) position--;
    end
    return position;
  endfunction

  function automatic bit drop_at(input longint index);
    foreach (slip_at[i]) if (slip_at[i] == index && slip_drop_log[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit marked(input longint index);
    foreach (mark_log[i]) if (mark_log[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  // The example of the control specification: a new alignment whose first
  // report is ambiguous, because a drop fell on its start, and whose frame
  // lost its first symbol there. That report becomes an ambiguous candidate
  // one symbol late, the next report confirms it one symbol earlier, and
  // the frame after is marked on its exact symbol after two mismatches.
  task automatic test_report_ambiguous();
    real drift;
    int counted_first;
    int counted_pair;
    int restored;
    int next_frame;
    int number;
    longint drop;
    longint drop_cycle;
    longint second;
    longint expected;
    int seen_slips;
    longint start;
    real untagged;
    real found;
    if (!$value$plusargs("slip_rate_ppm=%f", drift)) drift = 2600.0;
    set("esn0_db", esn0_or(18.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);

    // Drops at a steady rate beyond the synthesizer range
    set("rate_target_ppm", drift);
    set("rate_slew_ppm", 0.2);
    start = cycle;
    while (tb_link_stat("rate_ppm") != drift && cycle - start < 4 * SLIP_TIMEOUT) @(clock_done);
    wait_cycles(4 * frame_len / N);
    marks_start();
    reg_read("CNT_REPORT_MISMATCH", counted_first);
    reg_read("FRAME", next_frame);
    number = ((next_frame & 'hffff) + 1000) & 'hffff;

    // The first report names a drop on lane 0 as the start of frame number
    seen_slips = slip_at.size();
    drop = -1;
    start = cycle;
    while (drop < 0 && cycle - start < 4 * SLIP_TIMEOUT) begin
      @(clock_done);
      if (slip_at.size() != seen_slips) begin
        seen_slips = slip_at.size();
        if (slip_drop_log[$] && slip_at[$] % SYM_L == 0) drop = slip_at[$];
      end
    end
    check(drop >= 0, "a drop to name in a report");
    if (drop < 0) begin
      check_model();
      finish_test();
    end
    set("report_mute", 1);
    drop_cycle = stream_start + drop / SYM_L;
    check(tb_link_inject_report(drop_cycle + longint'(report_delay), number, 0) == 0,
          "the ambiguous report is queued");

    // Frame number lost its first symbol, so number + 1 starts a length less
    // one after the drop, moved by the slips after it
    wait_cycles(frame_len / N + 4);
    second = moved_start(drop + longint'(frame_len) - 1, drop);
    check(!drop_at(second), $sformatf("no drop on the second reported start %0d", second));
    check(tb_link_inject_report(stream_start + second / SYM_L + longint'(report_delay), number + 1,
                                int'(second % SYM_L)) == 0, "the confirming report is queued");

    // The start of number + 2 once its beat has left
    wait_cycles(frame_len / N + int'(LATENCY) + 8);
    expected = moved_start(second + longint'(frame_len), second);
    while (SYM_L * (cycle - stream_start) < expected + 4 * SYM_L) @(clock_done);
    reg_read("CNT_REPORT_MISMATCH", counted_pair);
    $display("%s: drop at %0d named as frame %0d, frame %0d at %0d, frame %0d expected at %0d, marked %0d, a symbol early %0d, late %0d",
             test_name, drop, number, number + 1, second, number + 2, expected, marked(expected),
             marked(expected - 1), marked(expected + 1));
    check(counted_pair - counted_first == 2, $sformatf("two mismatches for the two reports, counted %0d",
                                         counted_pair - counted_first));
    check(marked(expected), $sformatf("frame %0d marked on its exact start %0d", number + 2,
                                      expected));
    check(!marked(expected - 1) && !marked(expected + 1), "no mark a symbol off that start");

    // The framer's own reports put the trackers back with two mismatches
    set("report_mute", 0);
    wait_reports(4);
    reg_read("CNT_REPORT_MISMATCH", restored);
    check(restored - counted_pair == 2, $sformatf("two mismatches to return to the framer's frames, counted %0d",
                                           restored - counted_pair));
    untagged = tb_link_stat("frames_untagged");
    found = tb_link_stat("frames_found");
    wait_cycles(3 * frame_len / N);
    marks_running = 1'b0;
    check(tb_link_stat("frames_found") > found, "frames found after the return");
    check(tb_link_stat("frames_untagged") == untagged, "every frame found after the return is marked");
    check(tb_link_stat("format_mismatches") == 0, "output format matches the transmitter");
    check_model();
  endtask

  // Drops that a row may pass over before it counts as not reached
  localparam int ROW_DROPS = 400;

  // The rows of ctl's candidate table in which a report or the candidate is
  // ambiguous (+row). The framer's reports are muted, and the test drives
  // its own on a link that drops a symbol on lane 0 about once a frame.
  // Report A names a start on a drop, or delta symbols after it, and becomes
  // the candidate. Report B names the next frame where the row needs it,
  // which rows 0 to 2 take from the first drop at the right distance after
  // A's, each other drop starting a new A:
  //   row 0: B on a drop on the candidate's start, so the candidate lies one
  //          symbol before B's implied start and the anchor is the candidate's
  //   row 1: B on a drop a symbol before the candidate's start, so the two
  //          are equal and the anchor is B's implied start
  //   row 2: A on a drop too, and B on a drop on its start, which never agree
  //   row 3: A on a drop, and B off any drop exactly on the candidate's
  //          start, which agree and anchor on B's implied start
  //   row 4: B off any drop on the candidate's start, which moves the x
  //          prediction there, and C on a drop on the next predicted start,
  //          which agrees with the prediction one symbol earlier
  task automatic test_report_rows();
    int row;
    int delta;
    int number;
    int reports;
    int counted_first;
    int counted_pair;
    int restored;
    int seen_slips;
    int data;
    longint spacing;
    longint model_first;
    longint model_counted;
    longint drop;
    longint last_drop;
    longint start_a;
    longint start_b;
    longint start_c;
    longint carried;
    longint predicted;
    longint expected;
    longint start;
    real synth_ppm;
    real untagged;
    real found;
    bit reached;
    if (!$value$plusargs("row=%d", row)) row = 0;
    case (row)
      0: delta = N;
      1, 4: delta = 1;
      default: delta = 0;
    endcase
    spacing = row == 0 ? longint'(frame_len) + SYM_L : longint'(frame_len);
    set("esn0_db", esn0_or(18.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);

    // Into the synthesizer's limit, then one drop per frame and half a beat
    set("rate_target_ppm", SLIP_RATE_PPM);
    set("rate_slew_ppm", 0.2);
    start = cycle;
    while (tb_link_stat("rate_ppm") != SLIP_RATE_PPM && cycle - start < 4 * SLIP_TIMEOUT) @(clock_done);
    wait_cycles(4000);
    reg_read("SYNTH_WORD", data);
    synth_ppm = (real'(data) - 8388608.0) * 1e6 / 4294967296.0;
    set("rate_ppm", synth_ppm + 1e6 / (real'(frame_len) + 0.5 * real'(N)));
    wait_cycles(4 * frame_len / N);

    marks_start();
    set("report_mute", 1);
    reg_read("CNT_REPORT_MISMATCH", counted_first);
    model_first = tb_irq_tally(IRQ_REPORT_MISMATCH, 0);
    untagged = tb_link_stat("frames_untagged");
    reg_read("FRAME", data);
    number = ((data & 'hffff) + 1000) & 'hffff;
    reports = 0;
    reached = 1'b0;
    last_drop = -1;
    start_b = -1;
    seen_slips = slip_at.size();
    carried = -1;
    for (int drops = 0; drops < ROW_DROPS && !reached; drops++) begin
      drop = carried;
      carried = -1;
      start = cycle;
      while (drop < 0 && cycle - start < 4 * SLIP_TIMEOUT) begin
        @(clock_done);
        for (; seen_slips < slip_at.size(); seen_slips++) begin
          if (slip_drop_log[seen_slips] && slip_at[seen_slips] % SYM_L == 0) drop = slip_at[seen_slips];
        end
      end
      if (drop < 0) break;

      // B on this drop, if it lies where the row needs it
      if (row < 3 && last_drop >= 0 && drop - last_drop == spacing) begin
        start_b = drop;
        void'(tb_link_inject_report(stream_start + drop / SYM_L + longint'(report_delay),
                                    number + 1, 0));
        reports++;
        reached = 1'b1;
        break;
      end

      // Otherwise a new A on it
      number = (number + 4) & 'hffff;
      start_a = drop + longint'(delta);
      void'(tb_link_inject_report(stream_start + start_a / SYM_L + longint'(report_delay), number,
                                  int'(start_a % SYM_L)));
      reports++;
      last_drop = drop;

      // Row 3: B on the candidate's start, a length after A's moved by the
      // drops between, unless a drop fell on it
      if (row == 3) begin
        while (SYM_L * (cycle - stream_start) < start_a + longint'(frame_len) + 2 * SYM_L) begin
          @(clock_done);
        end
        start_b = moved_start(start_a + longint'(frame_len), start_a);
        seen_slips = slip_at.size();
        if (!drop_at(start_b)) begin
          void'(tb_link_inject_report(stream_start + start_b / SYM_L + longint'(report_delay),
                                      number + 1, int'(start_b % SYM_L)));
          reports++;
          reached = 1'b1;
        end
      end

      // Row 4: B confirms the candidate on its start, off any drop, which
      // moves the x prediction there. C names the frame after B's on the
      // next drop if that falls exactly on the prediction.
      if (row == 4) begin
        while (SYM_L * (cycle - stream_start) < start_a + longint'(frame_len) + SYM_L) @(clock_done);
        for (; seen_slips < slip_at.size() && carried < 0; seen_slips++) begin
          if (slip_drop_log[seen_slips] && slip_at[seen_slips] % SYM_L == 0) carried = slip_at[seen_slips];
        end
        if (carried >= 0 && carried <= start_a + longint'(frame_len)) continue;
        start_b = start_a + longint'(frame_len);
        void'(tb_link_inject_report(stream_start + start_b / SYM_L + longint'(report_delay),
                                    number + 1, int'(start_b % SYM_L)));
        reports++;
        while (!reached && drops < ROW_DROPS) begin
          if (carried < 0) begin
            start = cycle;
            while (carried < 0 && cycle - start < 4 * SLIP_TIMEOUT) begin
              @(clock_done);
              for (; seen_slips < slip_at.size() && carried < 0; seen_slips++) begin
                if (slip_drop_log[seen_slips] && slip_at[seen_slips] % SYM_L == 0) begin
                  carried = slip_at[seen_slips];
                end
              end
            end
            if (carried < 0) break;
          end
          drops++;
          predicted = moved_start(start_b + longint'(frame_len), start_b);
          if (carried == predicted) begin
            void'(tb_link_inject_report(stream_start + carried / SYM_L + longint'(report_delay),
                                        number + 2, 0));
            start_c = carried;
            carried = -1;
            reached = 1'b1;
          end else if (carried > predicted) begin
            break;
          end else begin
            carried = -1;
          end
        end
      end
    end
    check(reached, $sformatf("row %0d reached within %0d drops", row, ROW_DROPS));
    if (!reached) begin
      check_model();
      finish_test();
    end

    // The start of the frame after the last report, moved by the drops
    // before it, once its beat has left. Row 4's last report is C.
    if (row == 4) start_b = start_c;
    while (SYM_L * (cycle - stream_start) < start_b + longint'(frame_len) + 4 * SYM_L) @(clock_done);
    expected = moved_start(start_b + longint'(frame_len) - (row == 0 || row == 4 ? 1 : 0), start_b);
    while (SYM_L * (cycle - stream_start) < expected + 4 * SYM_L) @(clock_done);
    reg_read("CNT_REPORT_MISMATCH", counted_pair);
    $display("%s: row %0d, %0d reports, A at %0d (drop %0d), the last as frame %0d at %0d, next start %0d, marked %0d, a symbol early %0d, late %0d",
             test_name, row, reports, start_a, last_drop, number + (row == 4 ? 2 : 1), start_b, expected,
             marked(expected), marked(expected - 1), marked(expected + 1));
    check(counted_pair - counted_first == reports, $sformatf(
          "%0d mismatches for %0d reports that disagree with the x prediction",
          counted_pair - counted_first, reports));
    model_counted = tb_irq_tally(IRQ_REPORT_MISMATCH, 0) - model_first;
    check(longint'(counted_pair) - longint'(counted_first) == model_counted, $sformatf(
          "%0d mismatches, the model %0d", counted_pair - counted_first, model_counted));
    if (row == 2) begin
      check(!marked(expected) && !marked(expected - 1),
            "two ambiguous reports move no mark onto B's grid");
      check(tb_link_stat("frames_untagged") == untagged,
            "every frame found is still marked after two ambiguous reports");
    end else begin
      check(marked(expected), $sformatf("frame %0d marked on its exact start %0d",
                                        number + (row == 4 ? 3 : 2), expected));
      if (row == 4) check(marked(start_c), "the frame that C names marked on its dropped start");
      check(!marked(expected - 1) && !marked(expected + 1), "no mark a symbol off that start");
    end

    // The framer's own reports put the trackers back, with two mismatches
    // where they moved
    set("report_mute", 0);
    wait_reports(4);
    reg_read("CNT_REPORT_MISMATCH", restored);
    check(restored - counted_pair == (row == 2 ? 0 : 2), $sformatf(
          "%0d mismatches to return to the framer's frames", restored - counted_pair));
    untagged = tb_link_stat("frames_untagged");
    found = tb_link_stat("frames_found");
    wait_cycles(3 * frame_len / N);
    marks_running = 1'b0;
    check(tb_link_stat("frames_found") > found, "frames found after the return");
    check(tb_link_stat("frames_untagged") == untagged, "every frame found after the return is marked");
    check(tb_link_stat("format_mismatches") == 0, "output format matches the transmitter");
    check_model();
  endtask

  // First state of the model's ctl after ACQ_UP, how many clocks it stayed
  // in ACQ_CARRIER, and the state after that
  int model_first;
  int model_next;
  int model_carrier;

  task automatic watch_model_acq(input longint start, input longint limit);
    model_first = ACQ_UP_CODE;
    model_next = ACQ_UP_CODE;
    model_carrier = 0;
    fork
      begin : watch_model
        int state;
        while (model_next == ACQ_UP_CODE && cycle - start < limit) begin
          @(clock_done);
          state = int'(tb_link_stat("model_ctl_acq"));
          if (model_first == ACQ_UP_CODE) model_first = state;
          if (model_first != ACQ_UP_CODE) begin
            if (state == ACQ_CARRIER_CODE && model_first == ACQ_CARRIER_CODE) model_carrier++;
            else model_next = state;
          end
        end
      end
    join_none
  endtask

  // A step of polarization-dependent loss on the y axis of a live PM-QPSK
  // link (+pdl_db, with +sop_rate radians per symbol of rotation after it),
  // until eq's singularity guard fires or +event_clocks pass. The weak
  // polarization sinks into the noise, so CMA draws the y output onto the x
  // source. The guard must take the state from ACQ_UP straight to
  // ACQ_CARRIER, as the model does, and once the loss is gone the link must
  // come back.
  task automatic test_pdl_step();
    real pdl;
    real rate;
    real ber;
    real bits;
    int hold;
    int singular_before;
    int singular;
    int acq;
    // STATUS and IRQ_STATUS are read whole for a few bits
    /* verilator lint_off UNUSEDSIGNAL */
    int status;
    int data;
    /* verilator lint_on UNUSEDSIGNAL */
    longint start;
    longint left_up;
    longint last_read;
    longint read_gap;
    if (!$value$plusargs("pdl_db=%f", pdl)) pdl = 30.0;
    if (!$value$plusargs("sop_rate=%f", rate)) rate = 0.0;
    if (!$value$plusargs("event_clocks=%d", hold)) hold = 40000;
    set("esn0_db", esn0_or(16.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    reg_write("IRQ_STATUS", 32'h1fff);
    reg_read("CNT_EQ_SINGULAR", singular_before);

    // STATUS read back to back, so that no state between ACQ_UP and the next
    // one can pass unseen
    set("pdl_db", pdl);
    set("sop_rate", rate);
    start = cycle;
    read_gap = 0;

    // The model's state in every clock. ACQ_CARRIER can last a single clock
    // when cpe is still locked and foe's lock counts as fresh, which no
    // STATUS poll is sure to see, so the model tells how long it lasted.
    watch_model_acq(start, longint'(hold) + 64);

    acq = ACQ_UP_CODE;
    last_read = cycle;
    while (acq == ACQ_UP_CODE && cycle - start < longint'(hold)) begin
      reg_read("STATUS", status);
      acq = status & 7;
      if (cycle - last_read > read_gap) read_gap = cycle - last_read;
      last_read = cycle;
    end
    left_up = acq == ACQ_UP_CODE ? -1 : cycle;
    while (model_next == ACQ_UP_CODE && cycle - start < longint'(hold) + 64) @(clock_done);
    reg_read("CNT_EQ_SINGULAR", singular);
    $display("%s: %0.1f dB loss, %0.1e rad per symbol: %0d singularity rebuilds, state %0d after %0d clocks",
             test_name, pdl, rate, singular - singular_before, acq, left_up < 0 ? -1 : left_up - start);
    check(left_up >= 0, $sformatf("the link leaves ACQ_UP within %0d clocks of the loss", hold));
    $display("%s: the model leaves ACQ_UP for state %0d for %0d clocks, then state %0d; STATUS read every %0d clocks",
             test_name, model_first, model_carrier, model_next, read_gap);
    check(model_first == ACQ_CARRIER_CODE, $sformatf("the model leaves ACQ_UP for ACQ_CARRIER, state %0d",
                                                     model_first));
    check(acq == ACQ_CARRIER_CODE || (longint'(model_carrier) < read_gap && acq == model_next),
          $sformatf("ACQ_UP is left for ACQ_CARRIER, STATUS.ACQ %0d (ACQ_CARRIER %0d clocks in the model)",
                    acq, model_carrier));
    check(singular - singular_before >= 1, "the singularity guard fired");
    reg_read("IRQ_STATUS", data);
    check(data[7], "LINK_DOWN is set");

    // The loss and the rotation end, and the link comes back
    set("pdl_db", 0.0);
    set("sop_rate", 0.0);
    start = cycle;
    status = 0;
    while (!status[3] && cycle - start < link_timeout) reg_read("STATUS", status);
    check(status[3], $sformatf("link up again within %0d clocks of the loss's end", link_timeout));
    $display("%s: link up again %0d clocks after the loss ended", test_name, cycle - start);
    wait_cycles(4 * frame_len / N);
    measure(measure_symbols, ber, bits);
    $display("%s: BER %0.3e over %0.0f bits after the loss", test_name, ber, bits);
    check(bits >= measure_symbols, "bits compared after frame sync");
    check(ber <= BER_TARGET, $sformatf("BER %0.3e within %0.1e", ber, BER_TARGET));
    check_frames();
    check_model();
  endtask
