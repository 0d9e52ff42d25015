Interface
=========

tdr_top has one clock, one reset, four ADC lanes in, one AXI4-Stream master
out, the framer's frame-start reports in, two control words to the sampling
synthesizer and the LO laser, and an APB4 register port. Everything is
synchronous to ``clk_i`` (400 MHz). N below is the parameter
``SYM_PER_CLK``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - the one clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released through a synchronizer
   * - ``adc_xi_i``, ``adc_xq_i``, ``adc_yi_i``, ``adc_yq_i``
     - in
     - 2N x 8
     - ADC samples at two per symbol, signed, sample 0 in the low byte and
       earliest, valid in every clock
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - the beat carries N symbols
   * - ``m_axis_tdata_o``
     - out
     - N x 16
     - symbols, lane 0 in the low bits (fields in the specification
       overview)
   * - ``m_axis_tuser_o``
     - out
     - 6
     - overrun, not locked, search, format
   * - ``frame_valid_i``
     - in
     - 1
     - a frame-start report in this clock
   * - ``frame_number_i``
     - in
     - 16
     - frame number of the reported start
   * - ``frame_lane_i``
     - in
     - 6
     - lane of the reported start in the output beat presented
       ``LINK_REPORT_DELAY`` clocks earlier
   * - ``synth_freq_o``
     - out
     - 24
     - synthesizer frequency word, 2^23 is the nominal rate (Timing
       recovery, Synthesizer contract)
   * - ``lo_offset_o``
     - out
     - 16 signed
     - LO offset word (Frequency offset estimator, LO offset word)
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``,
       ``pstrb_i``, ``pprot_i``
     - in
     - APB4
     - 16-bit byte address, 32-bit data
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - APB4
     - read data, ready, error
   * - ``irq_o``
     - out
     - 1
     - level interrupt, the OR of the enabled sticky causes

The register map gives every field, reset value and access type, and the
register header ``sw/tdr_regs.h`` gives the same map to software.

Timing
------

Input samples are taken in every clock with no valid signal. The output
stream has no ``tready``, and the framer must take every beat.
``m_axis_tvalid_o`` rises when the first processed beat reaches the output
after reset or a soft restart and stays high. The latency from an ADC beat to
the output beat that carries its symbols is ``total_latency(N)`` clocks, the
sum of the unit latencies in ``tdr_pkg``. It is the same in every format and
across a switch, 197 clocks at N = 8, and readable in the ``LATENCY``
register.

A framer report refers to the output beat presented ``LINK_REPORT_DELAY`` clocks
before the clock in which ``frame_valid_i`` is high. The framer must search
for frames only in beats whose search bit (``m_axis_tuser_o[2]``) is set, and
it must report at least one start after the search bit rises before the link
can come up.

The synthesizer word may change in any clock. The synthesizer is expected to
apply it to the samples of the fourth beat after the edge at which it changes,
and the timing loop is designed for that delay.

Reset
-----

``rst_ni`` resets the whole block. While it is low the output stream is not
valid and ``irq_o`` is low. The reset synchronizer releases the logic two
clocks after ``rst_ni`` rises, and ``pready_o`` stays low from ``rst_ni``
going low until that release, so no APB transfer completes during reset.
After the release every register holds its reset value, the shadow
configuration brings up a PM-QPSK link with the reset settings, and the
acquisition starts by itself. An APB transfer may start in the first clock
after the internal reset ends and is served normally. A transfer whose access
phase is already waiting at the release completes with ``pready_o`` in the
second clock after it, like any other.

A soft restart (``SOFT_RESTART`` in ``CTRL``) clears the datapath and ctl's
stream state but keeps every register, the shadow configuration and the
polarization assignment. It acts like a reset of the datapath alone. The
output stream stops being valid for the pipeline latency and acquisition
starts again. A soft restart does not hold off the register port, and an
access in the clock after it is served normally.

A soft restart does not reach the dispersion equalizer. Both coefficient
tables, CDC_INDEX, the swap status and the samples in the equalizer's
pipeline are kept, and a table loaded before the restart stays active. fe
marks the beats of its cleared pipeline as not valid (the front end
specification, Valid mark). tr drops the beats that the equalizer held
at the restart, so it takes only beats that came from ADC input after the
restart, and the output stream is not valid
for the ``total_latency(N)`` + 1 clocks after the clear (the overview
specification, Valid marks).

Where requests meet
-------------------

The table gives the outcome where requests or events can meet on one
register or resource, and where the block refuses a request.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - case
     - outcome
   * - shadow register write in the clock of a commit
     - The pending generation was copied from the shadow set when the arm was
       accepted, so the write changes only the shadow set and takes effect at
       the next arm or load-now.
   * - arm while an earlier arm is pending and its token is not inserted
     - The new arm replaces the pending one.
   * - arm while a token is in flight (from insertion until it leaves dif)
     - Refused, ``arm_refused`` is set. This includes the clock of insertion.
   * - arm in the clock the token leaves dif
     - Judged as if no token were in flight.
   * - arm naming a frame that has passed or starts within the pipeline
       latency
     - Refused as late, ``arm_late`` is set.
   * - arm while the link is not up
     - Refused. Load-now is the way to change format while the link is down.
   * - arm in the compare clock of a framer report that anchors the
       trackers, or in the clock after it (``frame_valid_i`` in clock t, the
       second access clock of the CTRL write in clock t + 4 or t + 5)
     - Refused, ``arm_refused`` is set.
   * - load-now while the link is up, including the clock in which the state
       leaves ACQ_UP
     - Refused, ``arm_refused`` is set and nothing is loaded. A token can be
       in flight only while the link is up, so a load-now never meets one.
   * - disarm, a confirmed re-anchor or an exit from ACQ_UP (soft restart,
       loss of signal, track loss or singularity) with an arm pending, token
       not inserted
     - The arm is cancelled, ``arm_cancelled`` is set. This includes the
       clock in which the start of the armed frame is processed, and that
       start then gets no token.
   * - disarm with no arm pending, or while the token is in flight
     - No effect, and no cause is set.
   * - an exit from ACQ_UP (soft restart, loss of signal, track loss or
       singularity) with the token in flight
     - The switch counts as committed and the in-flight generation is forced
       into every unit at once. ``commit_done`` does not pulse.
   * - several commands in one write
     - Only the first of soft restart, load-now, disarm and arm acts.
   * - framer report in the clock of a timing slip
     - The report refers to an earlier output beat, so the slip lies after
       the reported start. The slip is applied to the prediction that the
       report implies.
   * - framer report after later slips
     - Every remembered slip after the reported start is applied before the
       prediction is compared (up to eight slips per report window).
   * - framer report reaching its compare clock in the last clock of the
       search timeout (``LINK_FLIP_TIMEOUT``)
     - The report wins, and the polarization assignment does not flip.
   * - write to a link register while the state is not ACQ_RESET
     - The register takes the value and reads it back at once. The units keep
       the old settings until the state next passes through ACQ_RESET, after
       a soft restart or a loss of signal.
   * - APB access in the first clock after reset ends
     - Served normally with reset values.
   * - write to a read-only register or an unmapped address
     - No effect, ``pslverr_o`` is high.
   * - write of a polarization delay other than 0 or 8 to 32
     - No effect, ``pslverr_o`` is high.
   * - write-one-to-clear of a cause in the clock the cause is raised again
     - The new event wins and the cause stays set.
   * - CNT_CLEAR write and a counter event
     - Every counter is zero at the end of the second access clock of the
       write. An event that its unit raises in the first access clock would
       count at that edge and is lost. An event one clock later counts from
       zero.
   * - EVM_BEATS write acting at the edge where a window ends
     - The write wins. The ending window is discarded, with no result copied
       and EVM_SEQ unchanged, and the new window starts empty with the next
       valid beat.
   * - EVM_CTRL.HOLD set or cleared by a write acting at the edge where a
       window ends
     - The window follows HOLD as it was before the write. Setting HOLD there
       still copies the window and increments EVM_SEQ, and clearing it still
       discards the window.
   * - SNAPSHOT while BUSY
     - Ignored. No request goes to eq, and BUSY and DONE follow the pending
       snapshot. BUSY is taken in the clock in which the write acts, so a
       SNAPSHOT acting in the clock in which eq completes the pending one is
       ignored as well.
   * - tap snapshot read while a new snapshot is taken
     - The snapshot registers change only at the block boundary after the
       request, all 36 taps at once, so a read returns one consistent set
       once ``snapshot_done`` is seen.
   * - capture armed for an index whose beat has reached the tap
     - Refused, CAPTURE_STATUS.REFUSED is set and STATE is IDLE.
   * - capture armed while the tap has no valid beat (after reset, or after
       a soft restart before the first new beat)
     - Accepted. The index counts from the first beat after reset or the
       restart, so an index of 0 captures the first 4,096 symbols.
   * - ARM while a capture waits or fills
     - The old capture ends without CANCELLED, and the arm is judged like any
       other against the current CAPTURE_INDEX and CAPTURE_CONFIG (STATE WAIT,
       or IDLE with REFUSED). Data reads are refused until the new capture is
       DONE.
   * - CAPTURE_CTRL write that sets both ARM and CANCEL
     - CANCEL acts and ARM is ignored. A capture in WAIT or FILL goes to IDLE
       with CANCELLED set. In IDLE or DONE nothing changes, so no capture
       starts and the data of a DONE capture stays readable.
   * - ARM or CANCEL acting in the clock in which the last row is written
     - The capture is still in FILL in that clock, so it does not reach DONE.
       CANCEL ends it with CANCELLED, and ARM starts a new capture.
   * - CAPTURE_CONFIG or CAPTURE_INDEX write while a capture waits, fills or
       is DONE
     - No effect on that capture, which keeps the source, shift and index
       copied at its arm. The new values are taken at the next ARM.
   * - reset while a capture waits or fills
     - The capture ends, and every capture register returns to its reset
       value (STATE IDLE, no flag set). A data read after reset ends with
       PSLVERR.
   * - soft restart while a capture waits or fills
     - The capture ends in the clock the command goes to ctl, so an access
       in the first clock after the SOFT_RESTART transfer reads STATE IDLE
       with CANCELLED. The next ARM names an index of the restarted stream.
   * - soft restart after a capture is DONE
     - The capture stays DONE and its data stays readable.
   * - loss of signal or a format switch during a capture
     - No effect. The index runs on, and the buffer holds whatever the tap
       carried, old-format symbols before the commit index and new-format
       symbols from it.
   * - capture data read while the capture waits or fills
     - PSLVERR. The capture owns the RAM port until DONE, so a read never
       delays a write, and no data is returned.
   * - CDC_COEF write, then CDC_CTRL.SWAP in the next transfer
     - The write lands at the edge that ends its second access clock, and
       the swap command reaches cdc at the earliest two clocks later, so the
       written entry is part of the new active table. APB transfers never
       overlap, so no table write can act while a swap is pending.
   * - CDC_COEF write after CDC_CTRL.SWAP
     - The tables are exchanged at the edge that ends the second access
       clock of the CDC_CTRL write, before the next transfer starts. The
       write lands in the new standby table, which is the old active one.
   * - CDC_COEF read of either table right after CDC_CTRL.SWAP
     - Returns the exchanged tables. With STANDBY clear the read gives the
       new active entry, and with STANDBY set the old active entry. A read
       can never see a pending swap, because SWAP_PENDING is high only
       within the CDC_CTRL write.
   * - CDC_CTRL.SWAP while a swap is pending
     - Cannot happen through the register port, because a swap is pending
       for one clock, inside the second access clock of its own CDC_CTRL
       write. Every SWAP written is accepted, swaps the tables once and
       adds one to CDC_SWAP_COUNT. Writing SWAP twice swaps the tables back.
   * - CDC_COEF access and a CDC_INDEX write
     - APB transfers follow each other, so INDEX changes either at the edge
       that ends the first access clock of the CDC_INDEX write or at the
       edge that ends the second access clock of the CDC_COEF access, never
       at the same edge. Each access uses INDEX as the transfer before it
       left it. For example, after a CDC_INDEX write of 5 and two CDC_COEF
       reads, the reads return entries 5 and 6 and INDEX reads 7.
   * - CDC_COEF access with INDEX at 255
     - INDEX wraps to 0. An entry at or above 4N reads 0 and is not
       written.
   * - W1C of SWAP_DONE in the clock in which cdc reports a swap
     - The new swap wins and SWAP_DONE stays set. CDC_SWAP_COUNT counts it.
   * - CDC register access in the first clock after reset ends
     - Served normally. Both tables hold the zero-dispersion table, a
       CDC_COEF read returns entry 0 of it (0x00004000), and a write or a
       swap acts as in any other clock.
   * - soft restart with a table loaded or swapped
     - No effect on the tables, INDEX, STATUS or CDC_SWAP_COUNT. The
       equalizer keeps its data and filters with the active table
       throughout.
