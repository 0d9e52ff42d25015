// Dispersion equalizer in the chain: tables over APB, swaps, reach and restarts

  import "DPI-C" function int tb_cdc_table_word(
    input real dispersion_ps_nm,
    input real gain,
    input int  bin
  );
  import "DPI-C" function real tb_cdc_reach_ps_nm();

  // Share of the coefficient function's reach that the reach runs take,
  // the one place to change when the reach moves
  localparam real CDC_REACH_FRACTION = 1.0;

  // Largest carrier offset either way, in symbol rates (2.5 GHz at 25.6 GBd)
  localparam real CDC_OFFSET_EDGE = 0.098;

  localparam int CDC_BINS = 4 * N;

  // CDC_STATUS and CDC_INDEX fields
  localparam int CDC_SWAP_PENDING = 0;
  localparam int CDC_SWAP_DONE = 1;
  localparam int CDC_STANDBY = 32'h100;

  // Word of the zero-dispersion table in bin k, (-j)^k
  function automatic int cdc_zero_word(input int bin);
    case (bin % 4)
      0: return 32'h0000_4000;
      1: return 32'hc000_0000;
      2: return 32'h0000_c000;
      default: return 32'h4000_0000;
    endcase
  endfunction

  function automatic real cdc_reach();
    return CDC_REACH_FRACTION * tb_cdc_reach_ps_nm();
  endfunction

  // Es/N0 of each format's own traffic run
  function automatic real traffic_esn0(input int format);
    return (format == 1 || format == 3) ? 18.0 : 12.0;
  endfunction

  // The standby table from bin 0 on, 4N consecutive writes
  task automatic cdc_load(input real dispersion, input real gain = 1.0);
    reg_write("CDC_INDEX", 0);
    for (int bin = 0; bin < CDC_BINS; bin++) begin
      reg_write("CDC_COEF", tb_cdc_table_word(dispersion, gain, bin));
    end
  endtask

  // A whole table read back. Every CDC_COEF read is also checked against
  // the model's table in apb_transfer, and here against the words written.
  task automatic cdc_verify(input bit standby, input real dispersion, input real gain,
                            input string what);
    int data;
    int differ;
    int expected;
    differ = 0;
    reg_write("CDC_INDEX", standby ? CDC_STANDBY : 0);
    for (int bin = 0; bin < CDC_BINS; bin++) begin
      reg_read("CDC_COEF", data);
      expected = dispersion == 0.0 && gain == 1.0 ? cdc_zero_word(bin) :
          tb_cdc_table_word(dispersion, gain, bin);
      if (data != expected) begin
        if (differ < 4) begin
          $display("%s: %s bin %0d reads 0x%08x, expected 0x%08x", test_name, what, bin, data,
                   expected);
        end
        differ++;
      end
    end
    check(differ == 0, $sformatf("%0d bins of %0d differ in %s", differ, CDC_BINS, what));
  endtask

  // A swap and its status: done, not pending, counted once
  task automatic cdc_swap(input string what);
    int status;
    int count_before;
    int count_after;
    reg_read("CDC_SWAP_COUNT", count_before);
    reg_write("CDC_STATUS", 1 << CDC_SWAP_DONE);
    reg_write("CDC_CTRL", 1);
    reg_read("CDC_STATUS", status);
    check(status[CDC_SWAP_DONE] && !status[CDC_SWAP_PENDING], $sformatf(
          "CDC_STATUS 0x%0x after the swap %s, SWAP_DONE and not pending", status, what));
    reg_read("CDC_SWAP_COUNT", count_after);
    check(count_after == count_before + 1 && count_after == int'(tb_link_stat("model_cdc_swaps")),
          $sformatf("CDC_SWAP_COUNT %0d after the swap %s, %0d before, the model counts %0.0f",
                    count_after, what, count_before, tb_link_stat("model_cdc_swaps")));
  endtask

  // The table of a dispersion loaded, swapped in and read back from both sides
  task automatic cdc_table_in(input real dispersion, input real gain = 1.0);
    real old_dispersion;
    real old_gain;
    old_dispersion = cdc_active_ps_nm;
    old_gain = cdc_active_gain;
    cdc_load(dispersion, gain);
    cdc_swap($sformatf("to %0.1f ps/nm", dispersion));
    cdc_verify(1'b0, dispersion, gain, $sformatf("the active table of %0.1f ps/nm", dispersion));
    cdc_verify(1'b1, old_dispersion, old_gain, $sformatf(
               "the standby table after the swap, %0.1f ps/nm", old_dispersion));
    cdc_active_ps_nm = dispersion;
    cdc_active_gain  = gain;
  endtask

  // A swap whose new table first filters the ADC beat on which the fiber
  // changes to the given dispersion. The swap reaches cdc in clock T, the
  // block of cdc's input beat T - F + 1 is the first to use the new table,
  // and that beat left the ADC fe_latency clocks before. The fiber changes
  // one beat earlier, so every output sample of that block comes from the
  // new fiber.
  task automatic cdc_swap_with_fiber(input real fiber);
    longint at;
    longint first;
    // Only the mirror's verdict on the write matters
    /* verilator lint_off UNUSEDSIGNAL */
    int rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    bit error;
    bit expected;
    at = cycle + 64;
    first = at - longint'(cdc_transform_stages(N)) + 1 - longint'(fe_latency(N)) - 1;
    while (cycle < first - 1) @(clock_done);
    set("dispersion", fiber);
    while (cycle < at - 1) @(clock_done);
    fork
      apb_transfer(1'b1, tb_reg_addr("CDC_CTRL"), 1, 4'hf, rdata, error);
      begin
        @(clock_done);
        expected = bit'(tb_reg_write(tb_reg_addr("CDC_CTRL"), 1, 15));
      end
    join
    check(!error && !expected, "the swap with the fiber change ends without PSLVERR");
    $display("%s: fiber to %0.0f ps/nm from the ADC beat of cycle %0d, swap in cycle %0d",
             test_name, fiber, first, at);
  endtask

  // A live PM-QPSK link on a fiber of a small dispersion, where the reset
  // table leaves a residual that eq takes up. The matching table goes in and
  // the zero-dispersion table comes back, each by a swap in traffic. With
  // +fiber_switch the link starts without dispersion, and the fiber changes
  // with each swap at the beat where the new table takes over. Every symbol
  // must be accounted for, the link must stay up, and each frame keep its
  // mark.
  task automatic test_cdc_swap();
    real dispersion;
    real ber;
    real bits;
    longint unlocked;
    bit fiber_switch;
    if (!$value$plusargs("swap_ps_nm=%f", dispersion)) dispersion = 150.0;
    fiber_switch = $test$plusargs("fiber_switch");
    use_case_impairments(esn0_or(12.0));
    if (!fiber_switch) set("dispersion", dispersion);
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    account_start();
    unlocked = beats_valid - beats_locked;
    measure(measure_symbols / 2, ber, bits);
    $display("%s: BER %0.3e over %0.0f bits with the zero-dispersion table on %0.0f ps/nm",
             test_name, ber, bits, fiber_switch ? 0.0 : dispersion);
    check(ber <= BER_TARGET, $sformatf("BER %0.3e with the reset table", ber));

    for (int round = 0; round < 2; round++) begin
      real table_ps_nm;
      table_ps_nm = round == 0 ? dispersion : 0.0;
      if (fiber_switch) begin
        cdc_load(table_ps_nm);
        cdc_swap_with_fiber(table_ps_nm);
        cdc_verify(1'b0, table_ps_nm, 1.0, "the active table after the swap with the fiber");
        cdc_active_ps_nm = table_ps_nm;
      end else begin
        cdc_table_in(table_ps_nm);
      end
      wait_cycles(2 * frame_len / N);
      measure(measure_symbols / 2, ber, bits);
      $display("%s: BER %0.3e over %0.0f bits after the swap to the table of %0.0f ps/nm",
               test_name, ber, bits, table_ps_nm);
      check(bits >= measure_symbols / 2, "bits compared after the swap");
      check(ber <= BER_TARGET, $sformatf(
            "BER %0.3e after the swap to %0.0f ps/nm within %0.1e", ber, table_ps_nm, BER_TARGET));
    end
    check(beats_valid - beats_locked == unlocked, "the link stays up through both swaps");
    check(slip_marks == 0, "no slip mark across the swaps");
    account_check("across the swaps");
    check_frames();
    check_model();
  endtask

  // Traffic in the format of +format at the reach and the carrier offset
  // edge (+offset_sign), with every other use-case impairment, at the Es/N0
  // of that format's traffic run. The table goes in before the link starts.
  task automatic test_cdc_reach();
    real ber;
    real bits;
    real sign;
    int  offset_sign;
    longint marks;
    if (!$value$plusargs("offset_sign=%d", offset_sign)) offset_sign = 1;
    sign = offset_sign < 0 ? -1.0 : 1.0;
    if (link_format == 2 && pol_delay == 0) pol_delay = 16;
    if (link_format == 4 && !$test$plusargs("pol_delay=")) pol_delay = 9;
    cdc_dispersion = cdc_reach();
    use_case_impairments(esn0_or(traffic_esn0(link_format)));
    set("carrier_offset", sign * CDC_OFFSET_EDGE);
    $display("%s: format %0d at %0.1f ps/nm (%0.2f of %0.1f), carrier offset %0.3f Rs", test_name,
             link_format, cdc_dispersion, CDC_REACH_FRACTION, tb_cdc_reach_ps_nm(),
             sign * CDC_OFFSET_EDGE);
    start_link();
    bring_up(link_timeout);
    marks = slip_marks;
    wait_cycles(4 * frame_len / N);
    measure(measure_symbols, ber, bits);
    $display("%s: BER %0.3e over %0.0f bits at Es/N0 %0.1f dB, %0d slip marks before link-up",
             test_name, ber, bits, esn0_or(traffic_esn0(link_format)), marks);
    check(bits >= measure_symbols, "bits compared after frame sync");
    check(ber <= BER_TARGET, $sformatf("BER %0.3e within %0.1e at the reach", ber, BER_TARGET));
    check(slip_marks == marks, $sformatf(
          "no timing slip at the reach from link-up on, %0d marked", slip_marks - marks));
    check_frames();
    check_model();
  endtask

  // Reset and soft restart in PM-QPSK traffic at the reach, each followed by
  // an access of the table in its first clock. Reset brings back the
  // zero-dispersion table in both halves, a soft restart keeps both tables.
  // The time to lock and to link up is measured after each.
  task automatic test_cdc_restart();
    int data;
    longint cycles;
    longint start;
    longint lock;
    bit error;
    cdc_dispersion = cdc_reach();
    set("esn0_db", esn0_or(14.0));
    set("carrier_offset", 0.05);
    start_link();
    bring_up(link_timeout);
    wait_cycles(1000);

    // Reset: CDC_COEF in the first clock reads bin 0 of the reset table
    apply_reset(5);
    wait_cycles(RESET_RELEASE - 1);
    apb_access(1'b0, tb_reg_addr("CDC_COEF"), 0, '0, data, error);
    check(data == cdc_zero_word(0) && !error, $sformatf(
          "CDC_COEF 0x%08x in the first clock after reset, the zero-dispersion table", data));
    reg_read("CDC_INDEX", data);
    check(data == 1, $sformatf("CDC_INDEX %0d after one read, 1", data));
    reg_read("CDC_SWAP_COUNT", data);
    check(data == 0, "reset clears CDC_SWAP_COUNT");
    cdc_active_ps_nm = 0.0;
    cdc_active_gain  = 1.0;
    cdc_verify(1'b1, 0.0, 1.0, "the standby table after reset");
    cdc_table_in(cdc_dispersion);
    start = cycle;
    program_link();
    wait_link_up(link_timeout, cycles);
    check(cycles >= 0, "link up after the reset");
    cycles = cycle - start;
    tr_lock_index(lock);
    $display("%s: after reset, link up %0d clocks after the programming began, tr locked at symbol %0d",
             test_name, cycles, lock);
    check(lock >= 0 && lock <= 16384, $sformatf("tr locks within 16384 symbols, took %0d", lock));
    wait_cycles(1000);

    // Soft restart with CDC_COEF read in the clock of the clear
    reg_write("CDC_INDEX", 0);
    start = cycle;
    soft_restart_then_read("CDC_COEF", data);
    check(data == tb_cdc_table_word(cdc_dispersion, 1.0, 0), $sformatf(
          "CDC_COEF 0x%08x in the clock after the soft restart, the table of %0.1f ps/nm", data,
          cdc_dispersion));
    reg_read("CDC_SWAP_COUNT", data);
    check(data == 1, $sformatf("a soft restart keeps CDC_SWAP_COUNT, reads %0d", data));
    cdc_verify(1'b0, cdc_dispersion, 1.0, "the active table after the soft restart");
    cdc_verify(1'b1, 0.0, 1.0, "the standby table after the soft restart");
    wait_link_up(link_timeout, cycles);
    check(cycles >= 0, "link up after the soft restart");
    cycles = cycle - start;
    tr_lock_index(lock);
    $display("%s: after the soft restart, link up %0d clocks after the CTRL write, tr locked at symbol %0d",
             test_name, cycles, lock);
    check(lock >= 0 && lock <= 16384, $sformatf("tr locks within 16384 symbols, took %0d", lock));

    // A soft restart while tr is still acquiring timing. The first one is a
    // plain CTRL write, so that STATUS is polled from its next transfer on.
    restart_quiet = total_latency(N) + 64;
    reg_write("CTRL", 32'h8);
    start = cycle;
    do begin
      reg_read("STATUS", data);
    end while (data[2:0] != 3'(ACQ_TIMING) && cycle - start < link_timeout);
    check(data[2:0] == 3'(ACQ_TIMING), $sformatf("ACQ_TIMING reached after a soft restart, STATUS 0x%0x",
                                                 data));
    soft_restart();
    wait_link_up(link_timeout, cycles);
    check(cycles >= 0, "link up after a soft restart in ACQ_TIMING");
    wait_cycles(int'(2 * tb_link_stat("frame_len")) / N);
    tb_link_reset_counts();
    wait_cycles(3 * frame_len / N);
    check(tb_link_stat("bits") > 0 && tb_link_stat("ber") <= BER_TARGET, $sformatf(
          "BER %0.2e after the soft restart", tb_link_stat("ber")));
    check_frames();
    check_model();
  endtask

  // Symbol index at which tr's lock flag last rose, since the stream started
  task automatic tr_lock_index(output longint index);
    int low;
    int high;
    reg_read("TR_LOCK_INDEX_LO", low);
    reg_read("TR_LOCK_INDEX_HI", high);
    index = ((longint'(high) & 64'hffff) << 32) | longint'(unsigned'(low));
  endtask

  // A table of gain 1.9 (the zero-dispersion table scaled) drives cdc into
  // saturation in PM-QPSK traffic. CNT_CDC_SATURATED must count the beats
  // the model flags, hold once the unit table is back, and clear with
  // CNT_CLEAR, and the link must come back on the unit table after a soft
  // restart.
  task automatic test_cdc_saturate();
    int count;
    real gain;
    if (!$value$plusargs("cdc_gain=%f", gain)) gain = 1.9;
    set("esn0_db", esn0_or(14.0));
    start_link();
    bring_up(link_timeout);
    wait_cycles(1000);
    reg_read("CNT_CDC_SATURATED", count);
    check(count == 0 && tb_link_stat("model_cdc_saturated") == 0, $sformatf(
          "no saturation with the zero-dispersion table, %0d counted", count));

    cdc_table_in(0.0, gain);
    wait_cycles(500);
    cdc_table_in(0.0, 1.0);
    wait_cycles(int'(LATENCY) + 64);
    reg_read("CNT_CDC_SATURATED", count);
    $display("%s: %0d saturated beats counted with a table of gain %0.2f, the model %0.0f", test_name,
             count, gain, tb_link_stat("model_cdc_saturated"));
    check(count > 0, "a table of gain above 1 saturates cdc");
    check(count == int'(tb_link_stat("model_cdc_saturated")), $sformatf(
          "CNT_CDC_SATURATED %0d, the model counts %0.0f", count, tb_link_stat("model_cdc_saturated")));
    reg_write("CNT_CLEAR", 1);
    reg_read("CNT_CDC_SATURATED", count);
    check(count == 0, $sformatf("CNT_CLEAR clears CNT_CDC_SATURATED, reads %0d", count));

    // The clipped blocks can leave eq and cpe anywhere while the link stays
    // in ACQ_UP, so software restarts it
    soft_restart();
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);
    tb_link_reset_counts();
    wait_cycles(3 * frame_len / N);
    check(tb_link_stat("bits") > 0 && tb_link_stat("ber") <= BER_TARGET, $sformatf(
          "BER %0.2e on the unit table after saturation", tb_link_stat("ber")));
    check_model();
  endtask

  // Table access through CDC_INDEX and CDC_COEF on a fresh block: a pattern
  // in the standby table, INDEX stepping on reads and writes and wrapping at
  // 256 with STANDBY kept, bins past the table, and a swap with its status
  task automatic cdc_registers();
    int data;
    int status;
    int differ;
    bit error;

    // Pattern in the standby table, the active one still the reset table
    reg_write("CDC_INDEX", 0);
    for (int bin = 0; bin < CDC_BINS; bin++) reg_write("CDC_COEF", 32'h1357_9bdf * (bin + 1));
    reg_read("CDC_INDEX", data);
    check(data == CDC_BINS % 256, $sformatf("CDC_INDEX %0d after %0d writes", data, CDC_BINS));
    cdc_active_ps_nm = 0.0;
    cdc_active_gain  = 1.0;
    cdc_verify(1'b0, 0.0, 1.0, "the active table while the standby one is written");
    reg_write("CDC_INDEX", CDC_STANDBY);
    differ = 0;
    for (int bin = 0; bin < CDC_BINS; bin++) begin
      reg_read("CDC_COEF", data);
      if (data != 32'h1357_9bdf * (bin + 1)) differ++;
    end
    check(differ == 0, $sformatf("%0d standby bins differ from the pattern written", differ));

    // INDEX wraps and keeps STANDBY, a bin past the table reads zero
    reg_write("CDC_INDEX", CDC_STANDBY | 255);
    reg_read("CDC_COEF", data);
    reg_read("CDC_INDEX", status);
    check(status == CDC_STANDBY, $sformatf("CDC_INDEX 0x%03x after a read at 255, 0x100", status));
    if (CDC_BINS < 256) check(data == 0, $sformatf("bin 255 of a %0d-bin table reads 0x%08x", CDC_BINS, data));
    reg_write("CDC_INDEX", CDC_BINS);
    reg_write("CDC_COEF", 32'h7fff_7fff);
    reg_read("CDC_INDEX", status);
    check(status == (CDC_BINS + 1) % 256, "a write past the table still steps CDC_INDEX");

    // The swap: done, counted, W1C clears DONE, a 1 on PENDING does nothing
    reg_read("CDC_STATUS", status);
    check(status == 0, $sformatf("CDC_STATUS 0x%0x before any swap", status));
    reg_write("CDC_CTRL", 1);
    reg_read("CDC_STATUS", status);
    check(status == 2, $sformatf("CDC_STATUS 0x%0x after a swap, SWAP_DONE", status));
    reg_read("CDC_CTRL", data);
    check(data == 0, "CDC_CTRL reads 0");
    reg_write("CDC_STATUS", 1);
    reg_read("CDC_STATUS", status);
    check(status == 2, "a 1 written to SWAP_PENDING changes nothing");
    reg_write("CDC_STATUS", 2);
    reg_read("CDC_STATUS", status);
    check(status == 0, "W1C clears SWAP_DONE");
    reg_read("CDC_SWAP_COUNT", data);
    check(data == 1 && tb_link_stat("model_cdc_swaps") == 1, $sformatf(
          "CDC_SWAP_COUNT %0d after one swap", data));
    apb_write_mirrored(tb_reg_addr("CDC_SWAP_COUNT"), 5, 4'hf, error);
    check(error, "a write of CDC_SWAP_COUNT ends with PSLVERR");
    reg_write("CDC_INDEX", 0);
    differ = 0;
    for (int bin = 0; bin < CDC_BINS; bin++) begin
      reg_read("CDC_COEF", data);
      if (data != 32'h1357_9bdf * (bin + 1)) differ++;
    end
    check(differ == 0, $sformatf("%0d active bins differ from the pattern after the swap", differ));
    cdc_verify(1'b1, 0.0, 1.0, "the standby table after the swap");

    // Back to the reset table in both halves, so later checks see the reset state
    cdc_load(0.0);
    reg_write("CDC_CTRL", 1);
    cdc_load(0.0);
    reg_write("CDC_STATUS", 2);
    reg_write("CDC_INDEX", 0);
  endtask

  // Transfers back to back, with no idle clock between them, each write
  // mirrored in its second access clock. Returns the read data of each.
  task automatic apb_chain(input bit writes[$], input int addrs[$], input int words[$],
                           output int reads[$]);
    int data;
    bit error;
    bit expected;
    reads.delete();
    @(clock_done);
    foreach (addrs[i]) begin
      if (writes[i]) begin
        // One process drives the bus and steps the mirror, so that no
        // transfer of the chain can start before the previous one ends
        apb_transfer(1'b1, addrs[i], words[i], 4'hf, data, error, 1'b1);
        expected = mirror_error;
        check(error == expected, $sformatf("PSLVERR %0d on write of 0x%03x in a chain", error,
                                           addrs[i]));
      end else begin
        apb_transfer(1'b0, addrs[i], 0, '0, data, error);
        check(!error, $sformatf("read of 0x%03x in a chain", addrs[i]));
      end
      reads.push_back(data);
    end
  endtask

  // The access of the first clock after a reset
  task automatic cdc_first_access(input bit write, input string name, input int word,
                                  output int data);
    bit error;
    apply_reset(5);
    wait_cycles(RESET_RELEASE - 1);
    if (write) begin
      apb_write_mirrored(tb_reg_addr(name), word, 4'hf, error);
    end else begin
      apb_access(1'b0, tb_reg_addr(name), 0, '0, data, error);
    end
    check(!error, $sformatf("%s of %s in the first clock after reset", write ? "write" : "read",
                            name));
  endtask

  // The rows of Where requests meet that concern the tables, on a live
  // PM-QPSK link on a short fiber, with the small table and the reset table
  // taking turns. The model holds the same tables, so every read, every
  // status and every output beat is checked against it.
  task automatic test_cdc_contention();
    int data;
    int status;
    int count;
    int index;
    int ctrl;
    int coef;
    int words[$];
    int reads[$];
    real fiber;
    if (!$value$plusargs("swap_ps_nm=%f", fiber)) fiber = 100.0;
    set("esn0_db", esn0_or(14.0));
    set("dispersion", fiber);
    check(tb_link_start() == 0, "link models start");
    link_running = 1'b1;
    ctrl  = tb_reg_addr("CDC_CTRL");
    coef  = tb_reg_addr("CDC_COEF");
    index = tb_reg_addr("CDC_INDEX");

    // The first clock after reset: a swap, a read and a write
    cdc_first_access(1'b1, "CDC_CTRL", 1, data);
    reg_read("CDC_STATUS", status);
    reg_read("CDC_SWAP_COUNT", count);
    check(status == 2 && count == 1, $sformatf(
          "a swap in the first clock after reset is done, CDC_STATUS 0x%0x, count %0d", status,
          count));
    cdc_first_access(1'b0, "CDC_COEF", 0, data);
    check(data == cdc_zero_word(0), $sformatf(
          "CDC_COEF 0x%08x in the first clock after reset", data));
    cdc_first_access(1'b1, "CDC_COEF", 32'h0123_4567, data);
    reg_write("CDC_INDEX", CDC_STANDBY);
    reg_read("CDC_COEF", data);
    check(data == 32'h0123_4567, $sformatf(
          "a write in the first clock after reset lands in standby bin 0, reads 0x%08x", data));
    reg_write("CDC_INDEX", 0);
    reg_write("CDC_COEF", cdc_zero_word(0));
    cdc_active_ps_nm = 0.0;
    cdc_active_gain  = 1.0;
    program_link();
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);

    // A write, then the swap in the next transfer: the written bin is part
    // of the new active table
    cdc_load(fiber);
    reg_write("CDC_INDEX", CDC_BINS - 1);
    reg_write("CDC_COEF", 0);
    reg_write("CDC_INDEX", CDC_BINS - 1);
    apb_chain({1'b1, 1'b1}, {coef, ctrl}, {tb_cdc_table_word(fiber, 1.0, CDC_BINS - 1), 1},
              reads);
    cdc_verify(1'b0, fiber, 1.0, "the active table after a write and a swap back to back");
    cdc_active_ps_nm = fiber;
    wait_cycles(500);

    // The swap, then a write in the next transfer: it lands in the new
    // standby table, which was the active one
    reg_write("CDC_INDEX", 0);
    apb_chain({1'b1, 1'b1}, {ctrl, coef}, {1, 32'h2222_1111}, reads);
    reg_write("CDC_INDEX", CDC_STANDBY);
    reg_read("CDC_COEF", data);
    check(data == 32'h2222_1111, $sformatf(
          "a write right after a swap lands in the old active table, bin 0 reads 0x%08x", data));
    reg_write("CDC_INDEX", CDC_STANDBY);
    reg_write("CDC_COEF", tb_cdc_table_word(fiber, 1.0, 0));
    cdc_active_ps_nm = 0.0;
    wait_cycles(500);

    // Reads right after a swap see the exchanged tables from either side
    reg_write("CDC_INDEX", 1);
    apb_chain({1'b1, 1'b0}, {ctrl, coef}, {1, 0}, reads);
    check(reads[1] == tb_cdc_table_word(fiber, 1.0, 1), $sformatf(
          "an active read right after a swap gives the new active bin 1, 0x%08x", reads[1]));
    reg_write("CDC_INDEX", CDC_STANDBY | 1);
    apb_chain({1'b1, 1'b0}, {ctrl, coef}, {1, 0}, reads);
    check(reads[1] == tb_cdc_table_word(fiber, 1.0, 1), $sformatf(
          "a standby read right after a swap gives the old active bin 1, 0x%08x", reads[1]));
    cdc_active_ps_nm = 0.0;
    wait_cycles(500);

    // Two swaps back to back swap twice and count twice
    reg_read("CDC_SWAP_COUNT", count);
    apb_chain({1'b1, 1'b1, 1'b0}, {ctrl, ctrl, tb_reg_addr("CDC_SWAP_COUNT")}, {1, 1, 0},
              reads);
    check(reads[2] == count + 2 && reads[2] == int'(tb_link_stat("model_cdc_swaps")), $sformatf(
          "two swaps back to back count twice, %0d to %0d", count, reads[2]));
    cdc_verify(1'b0, 0.0, 1.0, "the active table after two swaps");
    cdc_verify(1'b1, fiber, 1.0, "the standby table after two swaps");

    // An INDEX write and reads back to back: entries 5 and 6, INDEX 7
    apb_chain({1'b1, 1'b0, 1'b0, 1'b0}, {index, coef, coef, index},
              '{CDC_STANDBY | 5, 0, 0, 0}, reads);
    check(reads[1] == tb_cdc_table_word(fiber, 1.0, 5) && reads[2] == tb_cdc_table_word(
          fiber, 1.0, 6) && reads[3] == (CDC_STANDBY | 7), $sformatf(
          "INDEX write and two reads give bins 5 and 6, INDEX 0x%03x", reads[3]));

    // INDEX at 255 wraps, and a bin past the table reads 0
    apb_chain({1'b1, 1'b0, 1'b0}, {index, coef, index}, {255, 0, 0}, reads);
    check((CDC_BINS == 256 || reads[1] == 0) && reads[2] == 0, $sformatf(
          "a read at INDEX 255 gives 0x%08x and wraps INDEX to %0d", reads[1], reads[2]));

    // SWAP_DONE cleared right after the swap that set it. The bus cannot
    // reach the clock of the report itself, so the clear acts one clock after
    // it and must win there.
    apb_chain({1'b1, 1'b1, 1'b0}, {ctrl, tb_reg_addr("CDC_STATUS"), tb_reg_addr("CDC_STATUS")},
              '{1, 2, 0}, reads);
    check(reads[2] == 0 && tb_link_stat("model_cdc_done") == 0, $sformatf(
          "SWAP_DONE cleared right after its swap reads 0x%0x", reads[2]));
    cdc_active_ps_nm = fiber;

    // A soft restart, and a swap in the clock of the clear
    soft_restart_then_access("CDC_CTRL", 1'b1, 1, data);
    cdc_active_ps_nm = 0.0;
    reg_read("CDC_SWAP_COUNT", count);
    check(count == int'(tb_link_stat("model_cdc_swaps")), $sformatf(
          "a swap in the clock of a soft restart is counted, %0d", count));
    cdc_verify(1'b0, 0.0, 1.0, "the active table after a swap at a soft restart");
    cdc_verify(1'b1, fiber, 1.0, "the standby table after a swap at a soft restart");
    bring_up(link_timeout);
    wait_cycles(2 * frame_len / N);
    tb_link_reset_counts();
    wait_cycles(2 * frame_len / N);
    check(tb_link_stat("bits") > 0 && tb_link_stat("ber") <= BER_TARGET, $sformatf(
          "BER %0.2e after the table accesses", tb_link_stat("ber")));
    check_model();
  endtask

  // A settled LO word stays within this many LSB (0.001 Rs)
  localparam int LO_TOLERANCE = 64;

  // Slew limit of the LO word for the fiber of the link, as foe's
  // specification chooses it
  function automatic int cdc_lo_slew(input real dispersion_symbols);
    real limit;
    if (dispersion_symbols == 0.0) return 0;
    limit = 131072.0 / (dispersion_symbols < 0.0 ? -dispersion_symbols : dispersion_symbols);
    return limit >= 65535.0 ? 65535 : int'($floor(limit));
  endfunction

  // Waits until the LO word has stayed within a tolerance for a number of
  // clocks; returns the clocks it took, or -1
  task automatic lo_settle(input longint still, input int tolerance, input longint timeout,
                           output longint took);
    longint start;
    longint since;
    int word;
    start = cycle;
    since = cycle;
    word  = int'(lo_offset);
    took  = -1;
    while (cycle - start < timeout) begin
      @(clock_done);
      if (int'(lo_offset) > word + tolerance || int'(lo_offset) < word - tolerance) begin
        word  = int'(lo_offset);
        since = cycle;
      end
      if (cycle - since >= still) begin
        took = since - start;
        return;
      end
    end
  endtask

  // PM-2-PPM-QPSK at the reach with the LO loop on, at the slew limit that
  // foe's specification derives from the dispersion. FOE_LO_SHIFT is 1
  // (+lo_shift) rather than its reset value of 8, whose integrator would
  // take some 65,000 clocks to pull in at N = 8. A switch to PM-QPSK is
  // armed four frames ahead, and then the far-end carrier steps from 0.02 to
  // 0.098 Rs. foe's estimate follows at once and the LO word only at the
  // limit, which moves the link delay by the dispersion times the LO travel.
  // Every sent symbol must be accounted for by the slip marks, with the
  // settled distance moved by that delay, and the commit must land on the
  // first symbol of its frame.
  task automatic test_cdc_carrier_step();
    real sign;
    real dispersion_symbols;
    real shift;
    real ber;
    real bits;
    int frame;
    int data;
    int lo_before;
    int lo_after;
    longint took;
    if (!$test$plusargs("format=")) link_format = 4;
    if (link_format == 4 && !$test$plusargs("pol_delay=")) pol_delay = 9;
    sign = ($urandom_range(1) != 0) ? 1.0 : -1.0;
    cdc_dispersion = cdc_reach();
    use_case_impairments(esn0_or(traffic_esn0(link_format)));
    set("carrier_offset", sign * 0.02);
    set("dispersion", cdc_dispersion);
    dispersion_symbols = tb_link_stat("dispersion_symbols");
    start_lo_slew = cdc_lo_slew(dispersion_symbols);
    if (!$value$plusargs("lo_shift=%d", start_lo_shift)) start_lo_shift = 1;
    $display("%s: %0.1f ps/nm (B %0.3f), FOE_LO_SLEW %0d, carrier step %0.3f to %0.3f Rs",
             test_name, cdc_dispersion, dispersion_symbols, start_lo_slew, sign * 0.02,
             sign * CDC_OFFSET_EDGE);
    start_link();
    bring_up(link_timeout);
    wait_cycles(4 * frame_len / N);
    lo_settle(1000, LO_TOLERANCE, 40000, took);
    check(took >= 0, "the LO word settles before the step");
    lo_before = int'(lo_offset);
    account_start();

    // The arm, then the step
    reg_read("FRAME", data);
    frame = (data + 4) & 'hffff;
    reg_write("FORMAT", 0);
    reg_write("ARM_FRAME", frame);
    reg_write("CTRL", 32'h1);
    check(tb_link_arm(frame, 0, frame_len) == 0, "transmitter arms the switch");
    reg_read("STATUS", data);
    check(data[5], $sformatf("the switch to PM-QPSK at frame %0d is pending", frame));
    set("carrier_offset", sign * CDC_OFFSET_EDGE);
    wait_commit(frame, 8 * frame_len / N);
    check(tb_link_stat("last_commit_frame") == frame, $sformatf(
          "the commit lands on the first symbol of frame %0d during the LO pull-in, last on %0.0f",
          frame, tb_link_stat("last_commit_frame")));
    if (tb_link_stat("last_commit_frame") == frame) check_commit_record(frame);
    reg_read("STATUS", data);
    check(data[3], "the link stays up through the step and the switch");

    // The LO pull-in to its end
    lo_settle(2000, LO_TOLERANCE, 80000, took);
    lo_after = int'(lo_offset);
    $display("%s: LO word %0d to %0d, settled %0d clocks after the step", test_name, lo_before,
             lo_after, took);
    check(took >= 0, "the LO word settles after the step");
    wait_cycles(2 * frame_len / N);
    measure(measure_symbols, ber, bits);
    $display("%s: BER %0.3e over %0.0f bits in PM-QPSK after the pull-in", test_name, ber, bits);
    check(bits >= measure_symbols && ber <= BER_TARGET, $sformatf(
          "BER %0.3e after the pull-in within %0.1e", ber, BER_TARGET));
    shift = -dispersion_symbols * real'(lo_after - lo_before) / 65536.0;
    $display("%s: the LO travel moves the link delay by %0.3f symbols", test_name, shift);
    account_check("through the carrier step and the LO pull-in", shift);
    check_frames();
    check_model();
  endtask
