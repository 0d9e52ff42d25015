// Top-level tests of the tap snapshot, the capture, the interrupt and the foe readout, included in tb

  // Tap snapshot and capture taps of the chain model, in tb_readouts.c
  import "DPI-C" function int tb_tap_word(input int word);
  import "DPI-C" function int tb_tap_snapshot_rules();
  import "DPI-C" function int tb_tap_snapshot_count();
  import "DPI-C" function longint tb_tap_snapshot_cycle();
  import "DPI-C" function void tb_capture_window(input longint from);
  import "DPI-C" function longint tb_capture_expect(
    input int source,
    input int k,
    input int shift
  );

  // Interrupt mirror, in tb_regs.c
  import "DPI-C" function longint tb_irq_status_at(input longint cycle);
  import "DPI-C" function int tb_irq_expected(input longint cycle);
  import "DPI-C" function int tb_irq_cause_count();
  import "DPI-C" function void tb_irq_cause(
    input  int    row,
    output string name,
    output int    bit_index,
    output int    trigger,
    output int    bus_locked
  );
  import "DPI-C" function longint tb_irq_tally(
    input int bit_index,
    input int which
  );

  localparam int TAP_WORDS = 36;
  localparam int TAP_BASE = 'h600;
  localparam int RULES = 7;
  localparam int CAPTURE_BASE = 'h8000;
  localparam int CAPTURE_WORDS = 4096;

  function automatic string rule_name(input int rule);
    case (rule)
      1: return "CMA";
      2: return "RDE";
      3: return "DD";
      4: return "PAIR";
      5: return "POWER";
      6: return "PSCMA";
      default: return "none";
    endcase
  endfunction

  // Rules that a format goes through from ACQ_EQUALIZE to ACQ_UP
  function automatic int format_rules(input int format);
    case (format)
      0: return 1 << 1;
      1, 3: return (1 << 1) | (1 << 2) | (1 << 3);
      2: return (1 << 1) | (1 << 6);
      4: return (1 << 4) | (1 << 5);
      default: return 0;
    endcase
  endfunction

  function automatic string rule_list(input int rules);
    string text;
    text = "";
    for (int rule = 1; rule < RULES; rule++) begin
      if (rules[rule]) text = {text, text == "" ? "" : " ", rule_name(rule)};
    end
    return text == "" ? "restart" : text;
  endfunction

  // One snapshot: request, wait for DONE, and the 36 words against the taps
  // that the model's eq shows for the same block boundary. Returns the
  // rules of the rows behind the step that the snapshot shows.
  task automatic snapshot_compare(output int rules, output int differ);
    int status;
    int data;
    int expected;
    int served;
    longint start;
    served = tb_tap_snapshot_count();
    reg_write("TAP_CTRL", 1);
    start  = cycle;
    status = 0;
    while (status[0] == 1'b0 && cycle - start < 256) reg_read("TAP_STATUS", status);
    check(status == 1, $sformatf("TAP_STATUS 0x%0x after a snapshot, expected DONE", status));
    check(tb_tap_snapshot_count() == served + 1, "the model's eq served the snapshot");
    check(tb_tap_snapshot_cycle() < cycle, "DONE is seen after eq served the snapshot");
    differ = 0;
    for (int word = 0; word < TAP_WORDS; word++) begin
      bit error;
      apb_access(1'b0, TAP_BASE + 4 * word, 0, '0, data, error);
      expected = tb_tap_word(word);
      check(!error, $sformatf("tap word %0d reads without PSLVERR", word));
      if (data != expected) begin
        if (differ < 4) begin
          $display("%s: filter %0d tap %0d reads 0x%08x, model 0x%08x", test_name, word / 9, word % 9,
                   data, expected);
        end
        differ++;
      end
    end
    rules = tb_tap_snapshot_rules();
  endtask

  // Snapshots back to back from the soft restart of bring-up to some frames
  // after link-up, each compared word for word with the model. Every rule
  // that the format goes through must be behind at least one compared step.
  task automatic test_tap_snapshot();
    int wanted;
    int covered;
    int rules;
    int differ;
    int snapshots;
    int failures;
    int per_rule[RULES];
    longint up_cycle;
    longint limit;
    // STATUS is read whole for LINK_UP
    /* verilator lint_off UNUSEDSIGNAL */
    int status;
    /* verilator lint_on UNUSEDSIGNAL */
    set("esn0_db", esn0_or(format_esn0(link_format)));
    start_link();
    wanted = format_rules(link_format);
    covered = 0;
    snapshots = 0;
    failures = 0;
    foreach (per_rule[i]) per_rule[i] = 0;
    up_cycle = -1;
    limit = cycle + link_timeout;
    while (cycle < limit && (up_cycle < 0 || cycle < up_cycle + longint'(4 * frame_len) / SYM_L ||
                             (covered & wanted) != wanted)) begin
      snapshot_compare(rules, differ);
      snapshots++;
      if (differ != 0) failures++;
      else covered |= rules;
      for (int rule = 0; rule < RULES; rule++) if (rules[rule]) per_rule[rule]++;
      if (up_cycle < 0) begin
        reg_read("STATUS", status);
        if (status[3]) up_cycle = cycle;
      end
    end
    $display("%s: %0d snapshots, %0d differ from the model, link up at cycle %0d", test_name,
             snapshots, failures, up_cycle);
    for (int rule = 1; rule < RULES; rule++) begin
      if (per_rule[rule] != 0 || wanted[rule]) begin
        $display("%s: %0d snapshots show a step of %s", test_name, per_rule[rule], rule_name(rule));
      end
    end
    check(up_cycle >= 0, "link up while taking snapshots");
    check(failures == 0, $sformatf("%0d of %0d snapshots differ from the model's taps", failures,
                                   snapshots));
    check((covered & wanted) == wanted, $sformatf(
          "compared steps of every rule of format %0d: %s, wanted %s", link_format,
          rule_list(covered & wanted), rule_list(wanted)));
    check_model();
  endtask

  // Captures of the eq output (and of the cpe output in odd rounds) from a
  // random lane, every word against the model's symbol of the same index at
  // the same tap, with a random SHIFT
  task automatic test_capture_eq();
    int rounds;
    int status;
    int data;
    int shift;
    bit source;
    int lane;
    int differ;
    int missing;
    bit error;
    longint now;
    longint index;
    longint expected;
    if (!$value$plusargs("captures=%d", rounds)) rounds = 3;
    set("esn0_db", esn0_or(16.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);

    for (int round = 0; round < rounds; round++) begin
      source = round % 2 != 0;
      shift = $urandom_range(3);
      lane = 1 + $urandom_range(N - 2);
      read_sym_count(now);
      index = now + longint'(2000) + longint'($urandom_range(4000));
      index = index - index % SYM_L + longint'(lane);
      tb_capture_window(index);
      arm_capture(index, (shift << 4) | int'(source));
      reg_read("CAPTURE_STATUS", status);
      check(status == 1, $sformatf("capture at %0d waits, CAPTURE_STATUS 0x%02x", index, status));
      wait_capture_state(3, 3 * 4096 / N + 4000, status);
      check(status == 3, $sformatf("capture at %0d is done, CAPTURE_STATUS 0x%02x", index, status));
      if (status != 3) continue;

      differ  = 0;
      missing = 0;
      for (int k = 0; k < CAPTURE_WORDS; k++) begin
        apb_access(1'b0, CAPTURE_BASE + 4 * k, 0, '0, data, error);
        check(!error, $sformatf("capture word %0d reads without PSLVERR", k));
        expected = tb_capture_expect(int'(source), k, shift);
        if (expected < 0) begin
          missing++;
        end else if (data != int'(expected)) begin
          if (differ < 4) begin
            $display("%s: %s capture word %0d (index %0d) 0x%08x, model 0x%08x", test_name,
                     source ? "cpe" : "eq", k, index + longint'(k), data, int'(expected));
          end
          differ++;
        end
      end
      $display("%s: %s capture from index %0d (lane %0d, SHIFT %0d), %0d words differ", test_name,
               source ? "cpe" : "eq", index, lane, shift, differ);
      check(missing == 0, $sformatf("the model recorded all %0d symbols, %0d missing",
                                    CAPTURE_WORDS, missing));
      check(differ == 0, $sformatf("%0d %s capture words differ from the model", differ,
                                   source ? "cpe" : "eq"));
    end
    check_frames();
    check_model();
  endtask

  // Triggers of the interrupt causes, as in the cause table of tb_regs.c
  localparam int TRIGGER_ARM_REFUSED = 0;
  localparam int TRIGGER_ARM_LATE = 1;
  localparam int TRIGGER_LOAD_NOW = 2;
  localparam int TRIGGER_REPORTS = 3;
  localparam int TRIGGER_COMMIT = 4;
  localparam int TRIGGER_LOSS = 5;
  localparam int TRIGGER_FLIP = 6;
  localparam int TRIGGER_DROP = 7;
  localparam int TRIGGER_TRACK = 8;
  localparam int TRIGGERS = 9;

  // Attempts per trigger before a cause counts as never met by a clear
  localparam int IRQ_ATTEMPTS = 12;

  // Symbol rate beyond twice the synthesizer range, and its ramp per symbol
  localparam real TRACK_FORCE_PPM = 4500.0;
  localparam real TRACK_FORCE_RAMP_PPM = 0.05;

  longint irq_checked;
  longint irq_mismatches;
  bit irq_reports_running;

  // irq_o in every clock against the mirror's status and enable
  task automatic irq_watch();
    fork
      forever begin
        int expected;
        @(clock_done);
        expected = tb_irq_expected(cycle);
        if (rst_n && expected >= 0) begin
          irq_checked++;
          if (irq !== expected[0]) begin
            if (irq_mismatches < 8) begin
              $display("%s: cycle %0d: irq_o %b, mirror %0d, IRQ_STATUS 0x%03x", test_name, cycle,
                       irq, expected, tb_irq_status_at(cycle));
            end
            irq_mismatches++;
          end
        end
      end
    join_none
  endtask

  // W1C write of IRQ_STATUS with its setup in the next clock. The mirror
  // takes it in the first access clock, where the clear acts.
  task automatic irq_clear(input int mask);
    // apb_write_mirrored checks PSLVERR against the map itself
    /* verilator lint_off UNUSEDSIGNAL */
    bit error;
    /* verilator lint_on UNUSEDSIGNAL */
    apb_write_mirrored(tb_reg_addr("IRQ_STATUS"), mask, 4'hf, error);
  endtask

  // IRQ_STATUS against the mirror's value in the first access clock
  task automatic irq_status_check();
    int data;
    bit error;
    longint first_access;
    longint expected;
    @(clock_done);
    first_access = cycle + 1;
    apb_transfer(1'b0, tb_reg_addr("IRQ_STATUS"), 0, '0, data, error);
    expected = tb_irq_status_at(first_access);
    check(!error && expected >= 0 && data == int'(expected), $sformatf(
          "IRQ_STATUS reads 0x%03x in cycle %0d, mirror 0x%03x", data, first_access, expected));
  endtask

  // Clears of the given bits back to back for a number of clocks, with a
  // status read every fourth transfer unless reads is 0, after a gap that
  // moves the clear clocks
  task automatic irq_hammer(input int mask, input longint clocks, input int gap, input bit reads = 1);
    longint stop;
    int transfers;
    stop = cycle + clocks;
    transfers = 0;
    wait_cycles(gap);
    while (cycle < stop) begin
      if (reads && transfers % 4 == 3) irq_status_check();
      else irq_clear(mask);
      transfers++;
    end
  endtask

  // Bits of the causes raised by a trigger, and whether each has been set,
  // cleared and met by a clear in its event clock
  function automatic int trigger_mask(input int trigger);
    int bit_index;
    int kind;
    int mask;
    /* verilator lint_off UNUSEDSIGNAL */
    string name;
    int bus_locked;
    /* verilator lint_on UNUSEDSIGNAL */
    mask = 0;
    for (int row = 0; row < tb_irq_cause_count(); row++) begin
      tb_irq_cause(row, name, bit_index, kind, bus_locked);
      if (kind == trigger) mask |= 1 << bit_index;
    end
    return mask;
  endfunction

  function automatic bit trigger_done(input int trigger);
    /* verilator lint_off UNUSEDSIGNAL */
    string name;
    /* verilator lint_on UNUSEDSIGNAL */
    int bit_index;
    int kind;
    int bus_locked;
    for (int row = 0; row < tb_irq_cause_count(); row++) begin
      tb_irq_cause(row, name, bit_index, kind, bus_locked);
      if (kind != trigger) continue;
      if (tb_irq_tally(bit_index, 0) == 0 || tb_irq_tally(bit_index, 1) == 0) return 1'b0;
      if (bus_locked == 0 && tb_irq_tally(bit_index, 2) == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic link_up_wait(input int mask, input int gap);
    // STATUS is read whole for LINK_UP
    /* verilator lint_off UNUSEDSIGNAL */
    int status;
    /* verilator lint_on UNUSEDSIGNAL */
    longint start;
    start  = cycle;
    status = 0;
    while (status[3] == 1'b0 && cycle - start < link_timeout) begin
      irq_hammer(mask, 256, gap, 1'b0);
      irq_status_check();
      reg_read("STATUS", status);
    end
    check(status[3], $sformatf("link up again within %0d clocks", link_timeout));
  endtask

  // One attempt of a trigger, with the clears of its causes running around
  // the event. The gap moves the clear clocks against the event by a clock.
  task automatic irq_attempt(input int trigger, input int attempt);
    int mask;
    int gap;
    int data;
    longint start;
    // The armed frame is not needed, and STATUS is read whole for a few flags
    /* verilator lint_off UNUSEDSIGNAL */
    int frame;
    int status;
    /* verilator lint_on UNUSEDSIGNAL */
    mask = trigger_mask(trigger);
    gap  = attempt % 3;
    case (trigger)
      TRIGGER_ARM_REFUSED: begin
        // A load-now is refused while the link is up
        reg_write("CTRL", 32'h4);
        irq_hammer(mask, 24, gap);
      end
      TRIGGER_ARM_LATE: begin
        reg_read("FRAME", data);
        reg_write("ARM_FRAME", (data - 1) & 'hffff);
        reg_write("CTRL", 32'h1);
        irq_hammer(mask, 24, gap);
      end
      TRIGGER_LOAD_NOW: begin
        soft_restart();
        reg_write("CTRL", 32'h4);
        irq_hammer(mask, 24, gap);
        link_up_wait(mask, gap);
      end
      TRIGGER_REPORTS: begin
        // Every report disagrees, every second one re-anchors and cancels
        // the arm kept pending far ahead
        report_changes = 4;
        report_window_reports = 0;
        if (!irq_reports_running) report_changer();
        irq_reports_running = 1'b1;
        start = cycle;
        while (report_changes > 0 && cycle - start < longint'(8 * frame_len) / SYM_L) begin
          reg_read("STATUS", status);
          if (status[3] && !status[5]) begin
            reg_read("FRAME", data);
            reg_write("ARM_FRAME", (data + 64) & 'hffff);
            reg_write("CTRL", 32'h1);
          end
          irq_hammer(mask, 96, gap);
        end
        irq_hammer(mask, longint'(4 * frame_len) / SYM_L, gap);
        reg_write("CTRL", 32'h2);
      end
      TRIGGER_COMMIT: begin
        arm_switch(link_format, frame);
        irq_hammer(mask, longint'(4 * frame_len) / SYM_L, gap);
      end
      TRIGGER_LOSS: begin
        set("los", 1);
        irq_hammer(mask, 1500, gap);
        set("los", 0);
        link_up_wait(mask, gap);
      end
      TRIGGER_FLIP: begin
        // A search of a few clocks flips the assignment over and over
        reg_write("LINK_FLIP_TIMEOUT", 24);
        soft_restart();
        start  = cycle;
        status = 0;
        while (tb_irq_tally(10, 2) == 0 && status[3] == 1'b0 && cycle - start < link_timeout) begin
          irq_hammer(mask, 128, gap);
          reg_read("STATUS", status);
        end
        reg_write("LINK_FLIP_TIMEOUT", 8 * frame_len / N);
        soft_restart();
        link_up_wait(mask, gap);
      end
      TRIGGER_DROP: begin
        // Beyond the synthesizer's range tr drops a symbol every few hundred clocks
        set("rate_target_ppm", SLIP_RATE_PPM);
        set("rate_slew_ppm", SLIP_RAMP_PPM);
        start = cycle;
        while (tb_irq_tally(11, 2) == 0 && cycle - start < 4 * SLIP_TIMEOUT) irq_hammer(mask, 256, gap);
        set("rate_target_ppm", 0.0);
        set("rate_slew_ppm", SLIP_RAMP_PPM);
        while (tb_link_stat("rate_ppm") != 0.0 && cycle - start < 8 * SLIP_TIMEOUT) begin
          irq_hammer(mask, 256, gap);
        end
        wait_cycles(2000);
        reg_read("STATUS", status);
        if (!status[3]) link_up_wait(mask, gap);
      end
      TRIGGER_TRACK: begin
        // Twice the synthesizer range is a rate that no slip keeps up with,
        // so tr raises its track-lost flag. The ramp is the one of the track
        // test, which the loop follows, so the link comes back on the way
        // down. At ten times that ramp it stayed down for 20,000 clocks.
        set("rate_target_ppm", TRACK_FORCE_PPM);
        set("rate_slew_ppm", TRACK_FORCE_RAMP_PPM);
        start = cycle;
        while (tb_irq_tally(IRQ_TRACK_LOST, 2) == 0 && tb_link_stat("model_track_lost") == 0 &&
               cycle - start < 4 * SLIP_TIMEOUT) begin
          irq_hammer(mask, 64, gap);
        end
        irq_hammer(mask, 512, gap);
        set("rate_target_ppm", 0.0);
        set("rate_slew_ppm", TRACK_FORCE_RAMP_PPM);
        while (tb_link_stat("rate_ppm") != 0.0 && cycle - start < 8 * SLIP_TIMEOUT) begin
          irq_hammer(mask, 256, gap);
        end
        wait_cycles(2000);
        reg_read("STATUS", status);
        if (!status[3]) link_up_wait(mask, gap);
      end
      default: check(1'b0, $sformatf("unknown interrupt trigger %0d", trigger));
    endcase
  endtask

  // Each cause set, cleared by a W1C write and raised again by an event in
  // the clock of its clear, with irq_o checked in every clock against the
  // mirror. A cause judged in the clock that a CTRL write reaches ctl
  // cannot meet a later clear on the same bus, so for those the clear comes
  // one clock after the event instead.
  task automatic test_interrupts();
    string name;
    int bit_index;
    int bus_locked;
    /* verilator lint_off UNUSEDSIGNAL */
    int trigger;
    /* verilator lint_on UNUSEDSIGNAL */
    int attempts;
    set("esn0_db", esn0_or(14.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    irq_checked = 0;
    irq_mismatches = 0;
    irq_watch();

    // Everything enabled, then the sticky causes of bring-up cleared
    reg_write("IRQ_ENABLE", 32'h1fff);
    wait_cycles(4);
    irq_status_check();
    reg_write("IRQ_STATUS", 32'h1fff);
    irq_status_check();

    for (int kind = 0; kind < TRIGGERS; kind++) begin
      if (trigger_mask(kind) == 0) continue;
      reg_write("IRQ_ENABLE", trigger_mask(kind) | ($urandom() & 'h1fff));
      attempts = 0;
      while (!trigger_done(kind) && attempts < IRQ_ATTEMPTS) begin
        irq_attempt(kind, attempts);
        attempts++;
      end
      $display("%s: trigger %0d took %0d attempts by cycle %0d", test_name, kind, attempts, cycle);
    end
    reg_write("IRQ_ENABLE", 0);
    wait_cycles(4);

    for (int row = 0; row < tb_irq_cause_count(); row++) begin
      tb_irq_cause(row, name, bit_index, trigger, bus_locked);
      $display("%s: %s bit %0d: %0d events, %0d clears of the set bit, %0d events in a clear clock",
               test_name, name, bit_index, tb_irq_tally(bit_index, 0), tb_irq_tally(bit_index, 1),
               tb_irq_tally(bit_index, 2));
      check(tb_irq_tally(bit_index, 0) > 0, $sformatf("%s is raised", name));
      check(tb_irq_tally(bit_index, 1) > 0, $sformatf("%s is cleared by a W1C write", name));
      if (bus_locked == 0) begin
        check(tb_irq_tally(bit_index, 2) > 0, $sformatf(
              "%s is raised by an event in the clock of its clear", name));
      end
    end
    $display("%s: irq_o checked in %0d clocks, %0d differ from the mirror", test_name, irq_checked,
             irq_mismatches);
    check(irq_checked > 0, "irq_o was compared with the mirror");
    check(irq_mismatches == 0, $sformatf("irq_o differs from the mirror in %0d clocks",
                                         irq_mismatches));
    check_model();
  endtask

  // A carrier offset drifting through the Rs/8 edge, with FREQ read all the
  // way and compared with the channel's true offset. An estimate on the
  // Rs/4 alias lies 16384 units off, so more than 8192 units is a wrong alias.
  task automatic test_offset_drift();
    real sign;
    real slew;
    real target;
    real truth;
    real error;
    real worst;
    real ber;
    real bits;
    int freq;
    int block_log2;
    int reads;
    int wrong;
    sign = ($urandom_range(1) != 0) ? 1.0 : -1.0;
    if (!$value$plusargs("carrier_slew=%f", slew)) slew = 1e-6;
    target = sign * 0.139;
    set("carrier_offset", sign * 0.09);
    set("esn0_db", esn0_or(14.0));
    start_link();
    if ($value$plusargs("foe_block_log2=%d", block_log2)) begin
      soft_restart();
      reg_write("FOE_BLOCK_LOG2", block_log2);
      reg_write("CTRL", 32'h4);
    end
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);

    set("carrier_target", target);
    set("carrier_slew", slew);
    reads = 0;
    wrong = 0;
    worst = 0.0;
    while (reads == 0 || tb_link_stat("carrier_offset") != target) begin
      truth = tb_link_stat("carrier_offset") * 65536.0;
      reg_read("FREQ", freq);
      error = real'(freq) - truth;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      if (error > 8192.0) begin
        if (wrong < 4) begin
          $display("%s: cycle %0d: FREQ %0d with the offset at %0.0f units", test_name, cycle, freq,
                   truth);
        end
        wrong++;
      end
      reads++;
    end
    wait_cycles(2 * frame_len / N);
    reg_read("FREQ", freq);
    measure(measure_symbols / 2, ber, bits);
    $display("%s: %0d FREQ reads through the drift, largest distance %0.0f units, %0d on a wrong alias",
             test_name, reads, worst, wrong);
    $display("%s: offset %0.3f Rs, FREQ %0d, BER %0.3e over %0.0f bits", test_name, target, freq, ber,
             bits);
    check(wrong == 0, $sformatf("%0d of %0d FREQ reads on a wrong alias", wrong, reads));
    check(real'(freq) * sign > 0.9 * 0.139 * 65536.0 && real'(freq) * sign < 1.1 * 0.139 * 65536.0,
          $sformatf("FREQ %0d follows the offset of %0.0f units", freq, target * 65536.0));
    check(bits >= measure_symbols / 2, "bits compared after frame sync");
    check(ber <= BER_TARGET, $sformatf("BER %0.3e within %0.1e", ber, BER_TARGET));
    check_frames();
    check_model();
  endtask
