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
  import "DPI-C" function int tb_irq_upcoming();
  import "DPI-C" function int tb_irq_next_status();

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

  // Chunks of 256 clocks and two reads keep the clear clocks on the phase
  // that the attempt's gap set, so that the phase steps with the attempt.
  task automatic link_up_wait(input int mask);
    // STATUS is read whole for LINK_UP
    /* verilator lint_off UNUSEDSIGNAL */
    int status;
    /* verilator lint_on UNUSEDSIGNAL */
    longint start;
    start  = cycle;
    status = 0;
    while (status[3] == 1'b0 && cycle - start < link_timeout) begin
      irq_hammer(mask, 256, 0, 1'b0);
      irq_status_check();
      reg_read("STATUS", status);
    end
    check(status[3], $sformatf("link up again within %0d clocks", link_timeout));
  endtask

  // One attempt of a trigger, with the clears of its causes running around
  // the event. Every transfer takes four clocks, so the gap puts the clear
  // clocks on phase attempt % 4 of the cycle count. An event that keeps its
  // place on the frame grid, as link-up after a loss does, then meets a
  // clear in one of any four attempts in a row. With three gaps one phase
  // is never offered, and that is where link-up after a loss lands.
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
    gap  = (attempt % 4 + 4 - int'(cycle % 4)) % 4;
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
        link_up_wait(mask);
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
        link_up_wait(mask);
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
        link_up_wait(mask);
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
        if (!status[3]) link_up_wait(mask);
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
        if (!status[3]) link_up_wait(mask);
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

  // Tallies of the interrupt mirror
  localparam int TALLY_AGAIN = 3;

  // Bits of IRQ_STATUS
  localparam int IRQ_ARM_CANCELLED = 2;
  localparam int IRQ_COMMITTED = 3;
  localparam int IRQ_COMMIT_DONE = 4;
  localparam int IRQ_LINK_UP = 6;
  localparam int IRQ_LINK_DOWN = 7;
  localparam int IRQ_LOS = 8;
  localparam int IRQ_ASSIGN_FLIP = 10;
  localparam int IRQ_OVERRUN = 11;

  // Clocks of signal between the two parts of a loss
  localparam int LOS_GAP = 64;

  // Causes met again so far, and the enabled ones
  int irq_met;
  int irq_enabled;

  // W1C write whose setup clock is this one, so that it clears in the next
  task automatic irq_clear_next(input int mask);
    // The read data of a write is not used
    /* verilator lint_off UNUSEDSIGNAL */
    int rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    bit error;
    bit expected;
    fork
      apb_transfer(1'b1, tb_reg_addr("IRQ_STATUS"), mask, 4'hf, rdata, error);
      begin
        @(clock_done);
        expected = bit'(tb_reg_write(tb_reg_addr("IRQ_STATUS"), mask, 15));
      end
    join
    check(!error && !expected, "W1C of IRQ_STATUS ends without PSLVERR");
  endtask

  // Waits with the bus idle for a new event of a wanted cause whose bit is
  // still set from an earlier one. The model says so one clock ahead, and a
  // W1C of that bit then has its first access clock on the event. Each bit
  // met must read back set, and irq_o is held to the mirror by irq_watch.
  task automatic irq_meet(input int wanted, input longint timeout);
    longint start;
    longint again[int];
    int due;
    int data;
    start = cycle;
    while ((wanted & ~irq_met) != 0 && cycle - start < timeout) begin
      @(clock_done);
      due = tb_irq_upcoming() & tb_irq_next_status() & wanted & ~irq_met;
      if (due == 0) continue;
      for (int b = 0; b < 13; b++) if (due[b]) again[b] = tb_irq_tally(b, TALLY_AGAIN);
      irq_clear_next(due);
      check((due & irq_enabled) == 0 || irq === 1'b1, $sformatf(
            "irq_o stays high after a clear of 0x%03x met its events", due));
      reg_read("IRQ_STATUS", data);
      check((data & due) == due, $sformatf(
            "IRQ_STATUS 0x%03x keeps 0x%03x, whose clear met a new event in cycle %0d", data, due,
            cycle));
      for (int b = 0; b < 13; b++) begin
        if (!due[b]) continue;
        check(tb_irq_tally(b, TALLY_AGAIN) == again[b] + 1, $sformatf(
              "the mirror saw the event of bit %0d meet its clear with the bit set", b));
      end
      $display("%s: clear of 0x%03x met its events in cycle %0d", test_name, due, cycle);
      irq_met |= due;
    end
  endtask

  task automatic irq_enable_only(input int mask);
    reg_write("IRQ_ENABLE", mask);
    irq_enabled = mask;
  endtask

  // Link up again, with the bus reading STATUS only
  task automatic irq_link_back(input string what);
    // STATUS is read whole for LINK_UP
    /* verilator lint_off UNUSEDSIGNAL */
    int status;
    /* verilator lint_on UNUSEDSIGNAL */
    longint start;
    start  = cycle;
    status = 0;
    while (!status[3] && cycle - start < link_timeout) reg_read("STATUS", status);
    check(status[3], $sformatf("link up again %s within %0d clocks", what, link_timeout));
  endtask

  task automatic irq_arm_ahead();
    int data;
    reg_read("FRAME", data);
    reg_write("ARM_FRAME", ((data & 'hffff) + 64) & 'hffff);
    reg_write("CTRL", 32'h1);
    reg_read("STATUS", data);
    check(data[5], "an arm far ahead is pending");
  endtask

  task automatic irq_wait_bits(input int mask, input longint timeout, input string what);
    int data;
    longint start;
    start = cycle;
    data  = 0;
    while ((data & mask) != mask && cycle - start < timeout) reg_read("IRQ_STATUS", data);
    check((data & mask) == mask, $sformatf("%s sets 0x%03x, IRQ_STATUS 0x%03x", what, mask, data));
  endtask

  // Every cause that the link raises set by one event and raised again by a
  // second event in the first access clock of the W1C write that clears it,
  // where the bit must stay set and irq_o high
  task automatic test_irq_again();
    string name;
    int bit_index;
    int bus_locked;
    // The armed frame and the cause's trigger are not needed, and STATUS is
    // read whole for LINK_UP
    /* verilator lint_off UNUSEDSIGNAL */
    int trigger;
    int frame;
    int data;
    /* verilator lint_on UNUSEDSIGNAL */
    longint start;
    set("esn0_db", esn0_or(14.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    irq_checked = 0;
    irq_mismatches = 0;
    irq_met = 0;
    irq_watch();

    // LINK_UP stays set from bring-up. A disarm cancels the first arm and a
    // loss of signal the second. The signal comes back for a few beats in
    // the loss, so that LOS rises twice, and the link comes up after it.
    irq_wait_bits(1 << IRQ_LINK_UP, 64, "bring-up");
    reg_write("IRQ_STATUS", 32'h1fff & ~(1 << IRQ_LINK_UP));
    irq_enable_only((1 << IRQ_ARM_CANCELLED) | (1 << IRQ_LINK_UP) | (1 << IRQ_LINK_DOWN) |
                    (1 << IRQ_LOS));
    irq_arm_ahead();
    reg_write("CTRL", 32'h2);
    irq_wait_bits(1 << IRQ_ARM_CANCELLED, 64, "a disarm");
    irq_arm_ahead();
    set("los", 1);
    irq_meet(1 << IRQ_ARM_CANCELLED, 1000);
    irq_wait_bits((1 << IRQ_LOS) | (1 << IRQ_LINK_DOWN), 1000, "a loss of signal");
    set("los", 0);
    wait_cycles(LOS_GAP);
    set("los", 1);
    irq_meet(1 << IRQ_LOS, 1500);
    set("los", 0);
    irq_meet(1 << IRQ_LINK_UP, link_timeout);
    irq_link_back("after a loss of signal");

    // Two commits
    irq_enable_only((1 << IRQ_COMMITTED) | (1 << IRQ_COMMIT_DONE));
    arm_switch(link_format, frame);
    irq_wait_bits((1 << IRQ_COMMITTED) | (1 << IRQ_COMMIT_DONE), longint'(6 * frame_len) / SYM_L, "a commit");
    arm_switch(link_format, frame);
    irq_meet((1 << IRQ_COMMITTED) | (1 << IRQ_COMMIT_DONE), longint'(6 * frame_len) / SYM_L);

    // Two wrong framer reports in a row, which disagree with each other
    irq_enable_only(1 << IRQ_REPORT_MISMATCH);
    set("report_fault", 5);
    set("report_fault", 9);
    irq_meet(1 << IRQ_REPORT_MISMATCH, longint'(4 * frame_len) / SYM_L);
    wait_cycles(2 * frame_len / N);

    // A search of a few clocks flips the assignment over and over
    irq_enable_only(1 << IRQ_ASSIGN_FLIP);
    reg_write("LINK_FLIP_TIMEOUT", 24);
    soft_restart();
    irq_meet(1 << IRQ_ASSIGN_FLIP, link_timeout);
    reg_write("LINK_FLIP_TIMEOUT", 8 * frame_len / N);
    soft_restart();
    irq_link_back("after the flips");

    // Beyond the synthesizer's range tr drops a symbol every few hundred clocks
    irq_enable_only(1 << IRQ_OVERRUN);
    set("rate_target_ppm", SLIP_RATE_PPM);
    set("rate_slew_ppm", SLIP_RAMP_PPM);
    irq_meet(1 << IRQ_OVERRUN, 2 * SLIP_TIMEOUT);
    // The channel stops its ramp at a reached target, so the way back needs
    // its own slew
    set("rate_target_ppm", 0.0);
    set("rate_slew_ppm", SLIP_RAMP_PPM);
    start = cycle;
    while (tb_link_stat("rate_ppm") != 0.0 && cycle - start < 2 * SLIP_TIMEOUT) @(clock_done);
    wait_cycles(2000);
    reg_read("STATUS", data);
    if (!data[3]) irq_link_back("after the drops");

    // Twice the synthesizer range raises the track-lost flag, which rises
    // again while the rate stays there or on the way back
    irq_enable_only((1 << IRQ_TRACK_LOST) | (1 << IRQ_LINK_DOWN));
    set("rate_target_ppm", TRACK_FORCE_PPM);
    set("rate_slew_ppm", TRACK_FORCE_RAMP_PPM);
    irq_meet((1 << IRQ_TRACK_LOST) | (1 << IRQ_LINK_DOWN),
             longint'(TRACK_FORCE_PPM / TRACK_FORCE_RAMP_PPM / N + 8000.0));
    set("rate_target_ppm", 0.0);
    set("rate_slew_ppm", TRACK_FORCE_RAMP_PPM);
    irq_meet((1 << IRQ_TRACK_LOST) | (1 << IRQ_LINK_DOWN),
             longint'(TRACK_FORCE_PPM / TRACK_FORCE_RAMP_PPM / N));
    start = cycle;
    while (tb_link_stat("rate_ppm") != 0.0 && cycle - start < 4 * SLIP_TIMEOUT) @(clock_done);
    wait_cycles(2000);
    reg_read("STATUS", data);
    if (!data[3]) irq_link_back("after the track loss");
    irq_enable_only(0);
    wait_cycles(4);

    for (int row = 0; row < tb_irq_cause_count(); row++) begin
      tb_irq_cause(row, name, bit_index, trigger, bus_locked);
      if (bus_locked != 0) continue;
      $display("%s: %s bit %0d: %0d events, %0d met by a clear of the set bit", test_name, name,
               bit_index, tb_irq_tally(bit_index, 0), tb_irq_tally(bit_index, TALLY_AGAIN));
      check(irq_met[bit_index] && tb_irq_tally(bit_index, TALLY_AGAIN) > 0, $sformatf(
            "%s is raised again in the clock of its clear", name));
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
