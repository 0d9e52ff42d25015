// Top-level test of wrong framer reports, included in tb

// Waits until ctl has taken a number of further framer reports
task automatic wait_reports(input int count);
  int first;
  int now;
  longint start;
  int timeout;
  start = cycle;
  timeout = (count + 2) * frame_len / N;
  reg_read("CNT_REPORT", first);
  now = first;
  while (now - first < count && cycle - start < longint'(timeout)) begin
    reg_read("CNT_REPORT", now);
  end
  check(now - first >= count, $sformatf("%0d framer reports taken, %0d expected", now - first, count
        ));
endtask

// Distance from the framer's last found frame to ctl's next predicted one
task automatic frame_lead(output int lead);
  int data;
  reg_read("FRAME", data);
  lead = ((data & 'hffff) - int'(tb_link_stat("last_frame"))) & 'hffff;
endtask

// Wrong framer reports on a live PM-QPSK link. One wrong report counts a
// mismatch and moves nothing, two that disagree with each other count two
// and move nothing, and a lasting shift of the numbers counts two, after
// which the trackers follow the reports and a pending arm is cancelled.
task automatic test_wrong_report();
  int counted_before;
  int mismatches;
  int frame;
  int length;
  int lead;
  int shifted;
  /* verilator lint_off UNUSEDSIGNAL */
  int data;
  /* verilator lint_on UNUSEDSIGNAL */
  set("esn0_db", esn0_or(16.0));
  start_link();
  bring_up(link_timeout);
  wait_cycles(4 * frame_len / N);
  reg_write("IRQ_STATUS", 32'hfff);

  // One wrong report while an arm waits
  length = frame_len + N;
  reg_read("CNT_REPORT_MISMATCH", counted_before);
  reg_read("FRAME", data);
  frame = (data + 4) & 'hffff;
  reg_write("FRAME_LEN", length);
  reg_write("ARM_FRAME", frame);
  reg_write("CTRL", 32'h1);
  check(tb_link_arm(frame, 0, length) == 0, "transmitter arms the new length");
  set("report_fault", 5);
  wait_reports(2);
  reg_read("CNT_REPORT_MISMATCH", mismatches);
  check(mismatches - counted_before == 1, $sformatf(
        "one wrong report counts one mismatch, counted %0d", mismatches - counted_before));
  reg_read("STATUS", data);
  check(data[5] || data[6], "the arm survives one wrong report");
  reg_read("IRQ_STATUS", data);
  check(!data[2], "one wrong report cancels nothing");
  wait_commit(frame, 6 * length / N);
  check(tb_link_stat("last_commit_frame") == frame, $sformatf(
        "the commit lands on frame %0d after one wrong report, last commit on %0.0f",
        frame,
        tb_link_stat(
            "last_commit_frame"
        )
        ));

  // Two wrong reports that disagree with each other
  wait_cycles(2 * length / N);
  reg_write("IRQ_STATUS", 32'hfff);
  reg_read("CNT_REPORT_MISMATCH", counted_before);
  reg_read("FRAME", data);
  frame = (data + 5) & 'hffff;
  reg_write("FRAME_LEN", frame_len);
  reg_write("ARM_FRAME", frame);
  reg_write("CTRL", 32'h1);
  check(tb_link_arm(frame, 0, frame_len) == 0, "transmitter arms the length back");
  set("report_fault", 5);
  set("report_fault", 9);
  wait_reports(3);
  reg_read("CNT_REPORT_MISMATCH", mismatches);
  check(
      mismatches - counted_before == 2, $sformatf(
      "two disagreeing wrong reports count two mismatches, counted %0d", mismatches - counted_before
      ));
  reg_read("STATUS", data);
  check(data[5] || data[6], "the arm survives two disagreeing wrong reports");
  reg_read("IRQ_STATUS", data);
  check(!data[2], "two disagreeing wrong reports cancel nothing");
  wait_commit(frame, 6 * length / N);
  check(tb_link_stat("last_commit_frame") == frame, $sformatf(
        "the commit lands on frame %0d after two wrong reports, last commit on %0.0f",
        frame,
        tb_link_stat(
            "last_commit_frame"
        )
        ));

  // A lasting shift of the reported numbers, with an arm pending that the
  // transmitter does not share
  wait_cycles(2 * frame_len / N);
  frame_lead(lead);
  reg_write("IRQ_STATUS", 32'hfff);
  reg_read("CNT_REPORT_MISMATCH", counted_before);
  reg_read("FRAME", data);
  reg_write("ARM_FRAME", (data + 8) & 'hffff);
  reg_write("CTRL", 32'h1);
  set("report_number_offset", 3);
  wait_reports(4);
  reg_read("CNT_REPORT_MISMATCH", mismatches);
  check(mismatches - counted_before == 2, $sformatf(
        "a lasting shift counts two mismatches, counted %0d", mismatches - counted_before));
  reg_read("IRQ_STATUS", data);
  check(data[2], "the second agreeing wrong report cancels the pending arm");
  frame_lead(shifted);
  $display("%s: next predicted frame %0d ahead of the last found one, %0d before the shift",
           test_name, shifted, lead);
  check(
      ((shifted - lead) & 'hffff) == 3 || ((shifted - lead) & 'hffff) == 2 ||
        ((shifted - lead) & 'hffff) == 4,
      "the trackers follow the shifted numbers");
  tb_link_reset_counts();
  wait_reports(2);
  reg_read("CNT_REPORT_MISMATCH", data);
  check(data == mismatches, "the reports agree again after the shift");
  check_frames();
  check_model();
endtask
