// Top-level tests of PS-QPSK, 128-SP-QAM and PM-2-PPM-QPSK acquisition and slips, included in tb

localparam real PI = 3.14159265358979;

// Es/N0 of the acquisition tests where no plusarg gives one, 2 dB above the
// traffic runs so that a short window decides. The 16-point formats need
// about 6 dB more than the QPSK-like ones.
function automatic real format_esn0(input int format);
  return (format == 1 || format == 3) ? 20.0 : 14.0;
endfunction

// BER after frame sync over the measurement window, with the frame and
// model checks of every test
task automatic measure_traffic(input string what);
  real ber;
  real bits;
  wait_cycles(int'(4 * tb_link_stat("frame_len")) / N);
  measure(measure_symbols, ber, bits);
  $display("%s: BER %0.3e over %0.0f bits %s", test_name, ber, bits, what);
  check(bits >= measure_symbols, $sformatf("bits compared after frame sync %s", what));
  check(ber <= BER_TARGET, $sformatf("BER %0.3e within %0.1e %s", ber, BER_TARGET, what));
  check_frames();
  check_model();
endtask

task automatic show_assignment();
  // Status words are read whole and only some flags are tested
  /* verilator lint_off UNUSEDSIGNAL */
  int status;
  /* verilator lint_on UNUSEDSIGNAL */
  int flips;
  int swaps;
  int rebuilds;
  reg_read("STATUS", status);
  reg_read("CNT_ASSIGN_FLIP", flips);
  reg_read("CNT_LEAD_SWAP", swaps);
  reg_read("CNT_EQ_SINGULAR", rebuilds);
  $display("%s: POL_SWAP %0d, %0d assignment flips, %0d lead swaps, %0d singularity rebuilds",
           test_name, status[7], flips, swaps, rebuilds);
endtask

// Waits for link-up like wait_link_up, and prints every change of the
// acquisition state, the assignment and the rebuild count on the way
task automatic trace_acquisition(input longint timeout, output longint cycles);
  longint start;
  int status;
  int rebuilds;
  int last_status;
  int last_rebuilds;
  start = cycle;
  cycles = -1;
  last_status = -1;
  last_rebuilds = -1;
  while (cycle - start < timeout) begin
    reg_read("STATUS", status);
    reg_read("CNT_EQ_SINGULAR", rebuilds);
    if ((status & 'h87) != last_status || rebuilds != last_rebuilds) begin
      $display("%s: cycle %0d, ACQ %0d, POL_SWAP %0d, %0d rebuilds", test_name, cycle - start,
               status[2:0], status[7], rebuilds);
      last_status   = status & 'h87;
      last_rebuilds = rebuilds;
    end
    if (status[3]) begin
      cycles = cycle - start;
      return;
    end
    wait_cycles(32);
  end
endtask

// PS-QPSK from the CMA singularity. Transmitted y is weakened by a
// polarization-dependent loss of +pdl_db (6 dB unless given) and then turned
// by 45 degrees onto both receiver axes, so both equalizer outputs start on
// transmitted x whatever the seed. The blind rules take the weaker y out of
// each output by giving both outputs the same taps, which the guard must
// catch. STATUS and CNT_EQ_SINGULAR are read back to back until the rebuild
// of y is counted, then the loss ends and the link must come up with the
// rebuilt filters. Without the loss the start is the old equal mixture,
// where only some seeds go singular.
task automatic test_singularity();
  real pdl;
  int hold;
  int rebuilds;
  int acq;
  longint start;
  longint rebuild_at;
  longint cycles;
  /* verilator lint_off UNUSEDSIGNAL */
  int status;
  /* verilator lint_on UNUSEDSIGNAL */
  if (!$test$plusargs("format=")) link_format = 2;
  if (!$test$plusargs("pol_delay=")) pol_delay = 16;
  if (!$value$plusargs("pdl_db=%f", pdl)) pdl = 6.0;
  if (!$value$plusargs("event_clocks=%d", hold)) hold = 40000;
  set("jones_theta", 0.0);
  set("jones_phi", 0.0);
  set("pdl_db", pdl);
  set("sop_start", PI / 4.0);
  set("esn0_db", esn0_or(14.0));
  start_link();

  start = cycle;
  rebuilds = 0;
  acq = -1;
  while (rebuilds == 0 && cycle - start < longint'(hold)) begin
    reg_read("STATUS", status);
    reg_read("CNT_EQ_SINGULAR", rebuilds);
    if (int'(status[2:0]) != acq) begin
      acq = int'(status[2:0]);
      $display("%s: cycle %0d, ACQ %0d with y weakened", test_name, cycle - start, acq);
    end
  end
  rebuild_at = rebuilds == 0 ? -1 : cycle - start;
  $display("%s: %0.1f dB loss on transmitted y: %0d rebuilds after %0d clocks, ACQ %0d", test_name,
           pdl, rebuilds, rebuild_at, status[2:0]);
  check(rebuilds >= 1, $sformatf("the singularity guard rebuilt the y filters within %0d clocks",
                                 hold));

  set("pdl_db", 0.0);
  trace_acquisition(link_timeout, cycles);
  show_assignment();
  $display("%s: link up %0d clocks after the loss ended", test_name, cycles);
  check(cycles >= 0, $sformatf("link up within %0d clocks of the loss's end", link_timeout));
  if (cycles < 0) begin
    check_model();
    return;
  end
  measure_traffic("after the singular start");
  reg_read("CNT_EQ_SINGULAR", rebuilds);
  $display("%s: %0d rebuilds in the run", test_name, rebuilds);
endtask

// Acquisition with the polarizations all but swapped by the channel, so
// that equalizer output 0 starts on transmitted y (DR-05). The assignment
// must end right, which the bit checker sees on any link: on D = 0 a wrong
// one exchanges the bits of x and y, on a delayed link it pairs symbols 2D
// apart.
task automatic test_swap_acquire();
  real theta;
  if (!$value$plusargs("jones_theta=%f", theta)) theta = PI / 2.0 - 0.05;
  use_case_impairments(esn0_or(format_esn0(link_format)));
  set("jones_theta", theta);
  set("jones_phi", 0.4);
  start_link();
  bring_up(link_timeout);
  show_assignment();
  measure_traffic($sformatf("from a Jones angle of %0.3f rad", theta));
endtask

// A carrier offset step to 2 GHz (0.078 Rs) on a live link, then a switch
// into PS-QPSK (DR-10). The relative phase psi moves with the offset times
// D, so a psi kept from before the step would be wrong after the switch.
task automatic test_offset_switch();
  int  frame;
  /* verilator lint_off UNUSEDSIGNAL */
  int  data;
  /* verilator lint_on UNUSEDSIGNAL */
  int  settle;
  real sign;
  real errors;
  if (!$test$plusargs("pol_delay=")) pol_delay = 16;
  if (!$value$plusargs("settle_frames=%d", settle)) settle = 2;
  sign = ($urandom_range(1) != 0) ? 1.0 : -1.0;
  set("carrier_offset", sign * 0.01);
  set("rate_ppm", 20.0);
  set("linewidth", 1e-5);
  set("esn0_db", esn0_or(14.0));
  start_link();
  bring_up(link_timeout);
  wait_cycles(4 * frame_len / N);

  // The BER of each frame length after the step shows how long foe takes
  set("carrier_offset", sign * 0.078);
  for (int step = 0; step <= settle; step++) begin
    tb_link_reset_counts();
    wait_cycles(frame_len / N);
    $display("%s: BER %0.2e over %0.0f bits in frame length %0d after the step to %0.3f Rs",
             test_name, tb_link_stat("ber"), tb_link_stat("bits"), step, sign * 0.078);
  end
  reg_read("STATUS", data);
  check(data[3], "the link stays up through the offset step");

  arm_switch(2, frame);
  check(tb_link_arm(frame, 2, frame_len) == 0, "transmitter arms the switch");
  reg_read("STATUS", data);
  check(data[5], $sformatf("switch to PS-QPSK at frame %0d is pending", frame));
  tb_link_reset_counts();
  wait_commit(frame, 4 * frame_len / N);
  check(tb_link_stat("last_commit_frame") == frame, $sformatf(
        "commit lands on the first symbol of frame %0d, last commit on %0.0f",
        frame,
        tb_link_stat(
            "last_commit_frame"
        )
        ));
  tb_link_reset_counts();
  wait_frame((frame + 1) & 'hffff, 2 * frame_len / N);
  errors = tb_link_stat("ber");
  $display("%s: BER %0.2e over %0.0f bits in the frame after the switch to PS-QPSK", test_name,
           errors, tb_link_stat("bits"));
  check(tb_link_stat("bits") > 0 && errors <= BER_TARGET, $sformatf(
        "BER %0.2e in the frame after the switch", errors));
  check(tb_link_stat("format_mismatches") == 0, "the frame after the switch is PS-QPSK");
  check_frames();
  check_model();
endtask

// Forced slips both ways in PM-2-PPM-QPSK. The pair phase toggles at each
// slip mark, so a slip breaks only the pair it falls in, and the
// differential reference carries that into the next pair. A drop on a
// delayed link also erases the pair D symbols before it, so each slip may
// cost at most four pairs, and the violation counts must find nothing to
// correct.
task automatic test_ppm_slips();
  int  drops;
  int  inserts;
  int  fixes_before;
  int  fixes;
  int  hold;
  real errors;
  if (!$test$plusargs("format=")) link_format = 4;
  if (!$test$plusargs("pol_delay=")) pol_delay = 9;
  set("esn0_db", esn0_or(18.0));
  start_link();
  bring_up(link_timeout);
  wait_cycles(int'(4 * tb_link_stat("frame_len")) / N);
  reg_read("CNT_PPM_FIX", fixes_before);
  reg_read("PAL_PPM_HOLD", hold);

  tb_link_reset_counts();
  force_slip(1);
  wait_cycles(3000);
  force_slip(-1);
  wait_cycles(3000);
  errors = tb_link_stat("symbol_errors");
  reg_read("CNT_SLIP_DROP", drops);
  reg_read("CNT_SLIP_INSERT", inserts);
  reg_read("CNT_PPM_FIX", fixes);
  $display(
      "%s: drops %0d inserts %0d, overrun beats %0d, erased %0d, %0.0f symbol errors, %0d pair phase fixes",
      test_name, drops, inserts, drop_beats, erased_symbols, errors, fixes - fixes_before);
  check(drops >= 1 && inserts >= 1, "slips counted in both directions");
  check(drop_beats == longint'(drops), $sformatf(
        "%0d overrun beats for %0d drops", drop_beats, drops));
  check(erased_symbols >= longint'(inserts), $sformatf(
        "%0d erased symbols for %0d inserts", erased_symbols, inserts));
  check(errors <= 4 * (drops + inserts), $sformatf(
        "%0.0f symbol errors for %0d slips, at most four pairs each", errors, drops + inserts));
  check(fixes == fixes_before, $sformatf(
        "the pair phase follows the slips, %0d corrections", fixes - fixes_before));

  // A wrong pair phase would be corrected only after PAL_PPM_HOLD beats,
  // so the pairs must be right over a window that long
  tb_link_reset_counts();
  wait_cycles(hold + 2 * frame_len / N);
  $display("%s: BER %0.2e over %0.0f bits after the slips", test_name, tb_link_stat("ber"),
           tb_link_stat("bits"));
  check(tb_link_stat("bits") > 0 && tb_link_stat("ber") <= BER_TARGET, $sformatf(
        "BER %0.2e after the slips", tb_link_stat("ber")));
  check_frames();
  check_model();
endtask

// Reads STATUS until it shows ACQ_SEARCH or the link up, or the link
// timeout passes
task automatic search_wait(output int status, output bit searching);
  localparam int ACQ_SEARCH_CODE = 4;
  longint start;
  start  = cycle;
  status = 0;
  while (status[2:0] != 3'(ACQ_SEARCH_CODE) && !status[3] && cycle - start < link_timeout) begin
    reg_read("STATUS", status);
  end
  searching = status[2:0] == 3'(ACQ_SEARCH_CODE);
endtask

// Slip mark forced on ctl's input, and its value
slip_t forced_mark;

// A drop or insert mark on ctl's slip input that moves no symbol. The model
// takes it on tr's output one clock earlier, so that both ctl units see it
// in the same clock. The netlist keeps no ctl port to force.
task automatic false_slip_mark(input bit drop);
  check(tb_link_slip_mark(cycle + 1, int'(drop)) == 0, "the model takes the slip mark");
`ifdef TDR_NETLIST
  check(1'b0, "a slip mark can be forced on ctl's input");
`else
  forced_mark = '0;
  forced_mark.valid = 1'b1;
  forced_mark.drop = drop;
  repeat (2) @(clock_done);
  force dut.u_ctl.slip_i = forced_mark;
  @(clock_done);
  release dut.u_ctl.slip_i;
`endif
endtask

// A PM-2-PPM-QPSK link near the BER threshold gets a drop mark with no
// dropped symbol in ACQ_SEARCH, as from a slide that tr reports without a
// whole-symbol move. eq puts its own pair phase right again, and pal must
// find that its phase is now wrong. With the phase right one of the two
// assignments gives a report within a search timeout, so the link must be up
// by the second flip after the mark.
task automatic test_ppm_false_mark();
  int status;
  bit searching;
  int flips_before;
  int flips;
  int fixes_before;
  int fixes;
  longint start;
  if (!$test$plusargs("format=")) link_format = 4;
  use_case_impairments(esn0_or(7.8));
  start_link();
  search_wait(status, searching);
  check(searching, $sformatf("ACQ_SEARCH reached before the link is up, STATUS 0x%02x", status));
  if (!searching) begin
    check_model();
    finish_test();
  end

  false_slip_mark(1'b1);
  $display("%s: drop mark forced in ACQ_SEARCH at cycle %0d", test_name, cycle);
  reg_read("CNT_ASSIGN_FLIP", flips_before);
  reg_read("CNT_PPM_FIX", fixes_before);
  start  = cycle;
  flips  = flips_before;
  status = 0;
  while (!status[3] && flips - flips_before <= 2 && cycle - start < link_timeout) begin
    reg_read("STATUS", status);
    reg_read("CNT_ASSIGN_FLIP", flips);
  end
  reg_read("CNT_PPM_FIX", fixes);
  $display("%s: %0s %0d cycles after the mark, %0d flips, %0d pair phase fixes", test_name,
           status[3] ? "link up" : "no link", cycle - start, flips - flips_before, fixes - fixes_before);
  check(fixes > fixes_before, "pal corrects its pair phase after the mark");
  check(status[3] && flips - flips_before <= 2, $sformatf(
        "link up by the second flip after the mark, %0d flips", flips - flips_before));
  if (status[3]) begin
    wait_cycles(4 * frame_len / N);
    check_frames();
  end
  check_model();
endtask

// Soft restarts while the link waits in ACQ_SEARCH for its first report, a
// clock or two after STATUS shows that state, then bring-up and traffic
task automatic test_search_restart();
  int status;
  bit searching;
  int restarts;
  int attempts;
  set("esn0_db", esn0_or(14.0));
  start_link();
  restarts = 0;
  attempts = 0;
  while (restarts < 3 && attempts < 12) begin
    attempts++;
    search_wait(status, searching);
    if (searching) restarts++;
    $display("%s: attempt %0d, soft restart after STATUS 0x%02x at cycle %0d", test_name, attempts,
             status, cycle);
    soft_restart();
  end
  check(restarts == 3, $sformatf("%0d of %0d soft restarts follow a read of ACQ_SEARCH", restarts,
                                 attempts));
  bring_up(link_timeout);
  measure_traffic("after soft restarts in ACQ_SEARCH");
endtask
