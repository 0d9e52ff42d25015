Monitor unit (tdr_mon)
======================

mon collects what software needs to watch the link: event counters, EVM
windows, readouts of the units' status, the equalizer taps and a capture of
4,096 symbols. It takes no part in the datapath. Every status input is
registered once on entry, so the counters, windows and readouts lag the
units by one clock. csr passes every access in the counter, monitor, tap and
capture regions to mon as a ``mon_req_t``, and mon answers each one in the
next clock. The register map gives the addresses. The capture is built in
a separate module, ``tdr_mon_capture``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``evm_i``, ``det_side_i``
     - in
     - per-beat EVM sums from det and the sideband of the same beat
   * - ``*_stat_i``, ``ctl_status_i``
     - in
     - unit status and ctl's event pulses
   * - ``sym_count_i``
     - in
     - ctl's symbol counter
   * - ``taps_i``
     - in
     - eq's tap snapshot, held after ``eq_stat.snapshot_done``
   * - ``snapshot_o``
     - out
     - one-clock snapshot request to eq
   * - ``req_i``, ``rsp_o``
     - in, out
     - register access from csr, csr's soft restart pulse, and the answer
   * - ``eq_x_i``, ``eq_y_i``, ``eq_side_i``
     - in
     - capture tap at the equalizer output
   * - ``cpe_x_i``, ``cpe_y_i``, ``cpe_side_i``
     - in
     - capture tap at the carrier phase output

Register access
---------------

A request has ``read`` or ``write`` high for one clock with the address,
write data and byte strobes. In the next clock ``rsp_o.ready`` is high, with
``rdata`` for a read and ``error`` for an address that mon does not map, a
write to a read-only register or a capture data read that the capture
refuses. A read returns the values held at the end of the request clock. A
write is registered at that edge and takes effect at the end of the next
clock, to keep the bus decode off the counter and accumulator paths. A
request with an error changes nothing.

Event counters
--------------

Each counter adds one for every clock in which its event input was high one
clock earlier. The register map gives the width and the saturation value. A
write of 1 to CNT_CLEAR sets all counters to zero at the end of the clock
after the request, and an event that would have counted at that edge is
lost.

CNT_CDC_SATURATED counts the output beats of the dispersion equalizer in
which a twiddle sum, a table sum or an output sample saturated, one per
beat however many values clipped. It stays at 0 on a normal link, so a
count that grows usually points to a table with too much gain.

.. list-table::
   :header-rows: 1

   * - counter
     - event
   * - CNT_SLIP_DROP, CNT_SLIP_INSERT
     - ``tr_stat.slip_drop``, ``tr_stat.slip_insert``
   * - CNT_CPE_SLIP_X, CNT_CPE_SLIP_Y
     - ``cpe_stat.slip_x``, ``cpe_stat.slip_y``
   * - CNT_EQ_SINGULAR
     - ``eq_stat.singular``
   * - CNT_PPM_FIX, CNT_LEAD_SWAP
     - ``pal_stat.ppm_fix``, ``pal_stat.lead_swap``
   * - CNT_OVERRUN, CNT_ERASED
     - ``dif_stat.overrun``, ``dif_stat.erased``
   * - CNT_REPORT, CNT_REPORT_MISMATCH, CNT_ASSIGN_FLIP
     - ``ctl_status.report``, ``report_mismatch``, ``assign_flip``
   * - CNT_ARM_REFUSED, CNT_ARM_LATE, CNT_ARM_CANCELLED, CNT_COMMIT
     - ``ctl_status.arm_refused``, ``arm_late``, ``arm_cancelled``,
       ``committed``
   * - CNT_CDC_SATURATED
     - ``cdc_stat.saturated``

EVM windows
-----------

det delivers, with every beat, the sums over that beat of the error power
and the reference power of each polarization (``evm_t``, four 32-bit
values). mon adds them over a window of EVM_BEATS valid beats, a beat being
valid when ``det_side_i.valid`` is high. We report the two sums rather than
their ratio to avoid a divider, and software forms EVM^2 = error / reference.

The four accumulators are 48 bits, which holds 65,535 beats of full-scale
sums. In the clock after a valid beat arrives:

1. If EVM_BEATS is 0, nothing changes.
2. The beat's four values are added to the accumulators and the beat count
   increments.
3. If that was beat number EVM_BEATS of the window, the four totals are
   copied to the result registers together and EVM_SEQ increments, unless
   EVM_CTRL.HOLD is set. The accumulators and the count then restart at
   zero.

A write to EVM_BEATS restarts the window. Software that wants the four
results of one window sets HOLD, reads them and clears HOLD. A window that
ends while HOLD is set is discarded and not counted in EVM_SEQ.

Example: with EVM_BEATS = 4 and a constant ``evm_i.error_x`` of 10, the
first window gives EVM_ERROR_X_LO = 40 and EVM_SEQ = 1.

Readouts
--------

.. list-table::
   :header-rows: 1

   * - register
     - source
     - note
   * - FREQ
     - ``foe_stat.freq``
     - sign-extended
   * - SYNTH_WORD
     - ``tr_stat.synth_word``
     - sample rate offset, converted to ppm as the register map gives
   * - TIMING_ERROR
     - ``tr_stat.timing_error``
     - sign-extended
   * - FE_POWER, FE_GAIN_XI, FE_GAIN_XQ, FE_GAIN_YI, FE_GAIN_YQ
     - ``fe_stat``
     - the four lane gains in Q12
   * - UNIT_STATUS
     - fe loss of signal, tr, eq, foe and cpe locks
     -
   * - SYM_COUNT_LO, SYM_COUNT_HI
     - ``sym_count_i``
     - a read of the low word latches the high bits
   * - TR_PHASE, TR_PHASE_INDEX_LO, TR_PHASE_INDEX_HI
     - ``tr_stat.phase``, ``sym_count_i``
     - a read of TR_PHASE latches the index of the same beat
   * - TR_LOCK_INDEX_LO, TR_LOCK_INDEX_HI
     - ``sym_count_i``
     - index at the last rise of ``tr_stat.locked``

The symbol counter is read directly, not through the entry register, so
SYM_COUNT_LO gives the index of lane 0 of the beat on the eq input in the
request clock.

Timing readouts
~~~~~~~~~~~~~~~

The two timing readouts let a testbench or software measure the timing loop
against the true sampling phase of the link. ``tr_stat.phase`` is the Farrow
phase used by the beat on tr's outputs, and that beat is on the eq input one
clock later, where ``sym_count_i`` gives its index. The entry register lines
the two up, so TR_PHASE and the index it latches always describe one beat.
A read of TR_PHASE returns the phase of the beat whose lane 0 has the index
that SYM_COUNT_LO would return in the same clock, and copies that 48-bit
index into TR_PHASE_INDEX_LO and TR_PHASE_INDEX_HI. The timing recovery
specification says where the phase puts the sampling instant.

TR_LOCK_INDEX records when the lock flag rose. If ``tr_stat.locked`` is high
in clock t and was low in clock t - 1, mon copies ``sym_count_i`` of clock
t + 1 into TR_LOCK_INDEX, which is the index of the beat that left tr in
clock t. The register is zero after reset and after a soft restart, until
the next rise. The flag cannot rise within the first 32 beats, and zero
therefore means that the loop has not locked yet.

Tap readback
------------

A write of 1 to TAP_CTRL.SNAPSHOT while no snapshot is pending raises
``snapshot_o`` for one clock (two clocks after the request), sets BUSY and
clears DONE. When eq pulses ``snapshot_done``, BUSY clears and DONE sets in
the next clock. eq holds ``taps_i`` from then until the next snapshot, so a
read of the tap window returns one coherent set. A SNAPSHOT write while BUSY
is ignored.

The register map gives the address and the fields of each tap word. The
filter numbering and the tap format are eq's.


Capture
-------

The capture stores 4,096 consecutive symbols of one tap point, starting at
an exact 48-bit symbol index T, in a one-port RAM (``tdr_ram_sp``) that
software then reads through the capture data window. It exists to look at
constellations and at the equalizer's raw output on a live link, at a
symbol that software chooses, for example the first symbol of a committed
format switch (COMMIT_INDEX).

Tap points and stored format
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CAPTURE_CONFIG.SOURCE chooses the tap:

.. list-table::
   :header-rows: 1

   * - SOURCE
     - tap
     - what it shows
   * - 0
     - eq output (``eq_x_i``, ``eq_y_i``)
     - polarization demultiplexed, carrier offset and phase still on
   * - 1
     - cpe output (``cpe_x_i``, ``cpe_y_i``)
     - aligned pair after carrier recovery, the input of det

Each symbol is stored as one 32-bit word, 8 bits per component, which keeps
the buffer at 128 kbit. A component v (12 bits) is stored as
``clip(v >>> SHIFT, -128, 127)`` with SHIFT from CAPTURE_CONFIG (0 to 7,
reset 2). At the reset value a PM-QPSK point (amplitude 256) reads as 64 and
the stored range covers +/-511.

.. list-table::
   :header-rows: 1

   * - bits
     - component
   * - 7:0
     - x real
   * - 15:8
     - x imaginary
   * - 23:16
     - y real
   * - 31:24
     - y imaginary

The four components fill the word, so it has no spare bit for an erasure
flag. Erased lanes are stored as the tap carries them and are not marked,
and software that needs them must take them from the output stream.

Symbol index at the tap
~~~~~~~~~~~~~~~~~~~~~~~

The index of a symbol is the one ctl gives it (lane L of the b-th valid beat
since reset or the last soft restart has index N*b + L), and the beats keep
it through every unit. mon does not delay ``sym_count_i`` to the taps.
Instead each tap has its own beat counter, which counts the valid beats of
that tap and returns to zero in every clock in which the tap has no valid
beat. Valid beats are contiguous from the first beat after reset or a soft
restart, because a clear drops every beat in flight in every unit, and the
count therefore equals ctl's index.

Each tap lags the eq input by a fixed number of clocks: ``eq_latency(N)``
for the eq tap, and the sum of the eq, pal, foe and cpe latencies for the
cpe tap (151 clocks at N = 8). SYM_COUNT gives the index on the eq input, so
an index up to N times that lag behind SYM_COUNT has not yet reached the
tap and is still accepted.

Arm and trigger
~~~~~~~~~~~~~~~

Software writes CAPTURE_INDEX_LO and CAPTURE_INDEX_HI with T and
CAPTURE_CONFIG, then writes CAPTURE_CTRL.ARM. In the clock in which the
arm acts (the clock after the request, as for every mon write), mon copies
T, SOURCE and SHIFT, clears REFUSED and CANCELLED, and judges the index
against the chosen tap. With B = T >>> log2(N), the beat that holds T:

- If the tap carries a valid beat in that clock and its beat count is B or
  more, T has already passed. The arm is refused. STATE goes to IDLE and
  REFUSED is set.
- Otherwise the arm is accepted and STATE is WAIT from the next clock.

In WAIT, mon compares the beat count of every valid beat with B. The beat
that matches is the trigger beat, and STATE is FILL from the next clock.
An arm while the tap has no valid beat (after reset, or in the gap after a
soft restart) is always accepted, and T then counts from the first beat
that follows.

Fill
~~~~

Let l = T mod N, the lane of T in the trigger beat. The RAM has 4096/N rows
of N words, and row r holds symbols T + rN to T + rN + N - 1, so word k of
the capture is lane k mod N of row k / N. Row r takes lanes l to N - 1 of
beat B + r and lanes 0 to l - 1 of beat B + r + 1. mon therefore holds one
beat and writes row r when beat B + r + 1 arrives, as the low N words of
{beat B + r + 1, beat B + r} shifted down by l words. Every row is written
whole, and the first and last rows need no write mask, so the RAM can be
one-port without byte enables.

The fill takes the trigger beat and the 4096/N beats after it, one per
clock, and writes 4096/N rows. The pipeline from the tap to the RAM is
three clocks: the tap register (source choice and clipping), the held beat
and the rotation, and the write register. When the last row has been
written, STATE is DONE from the next clock.

Example (N = 8, T = 1003): l = 3 and B = 125. Row 0 holds lanes 3 to 7 of
beat 125 and lanes 0 to 2 of beat 126, symbols 1003 to 1010, and row 511
holds symbols 5091 to 5098, the last of them lane 2 of beat 637.

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - STATE
     - name
     - meaning
   * - 0
     - IDLE
     - nothing armed, after reset, a refusal or a cancel
   * - 1
     - WAIT
     - armed, waiting for the beat that holds T
   * - 2
     - FILL
     - storing, until the last row is written
   * - 3
     - DONE
     - the buffer holds symbols T to T + 4095

The following end a capture that is in WAIT or FILL. STATE goes to IDLE and
CANCELLED is set, and what the buffer holds is not defined.

- CAPTURE_CTRL.CANCEL, in the clock it acts.
- A soft restart, in the clock in which csr passes the command to ctl
  (``req_i.restart``). The index restarts at zero, and T would not name the
  symbol that software meant.
- Reset, which also returns every capture register to its reset value and
  clears CANCELLED.

An ARM in any state starts a new capture and ends the old one without
setting CANCELLED. If a write sets both ARM and CANCEL, CANCEL acts. A
completed capture stays in DONE through a soft restart, so its data can be
read afterwards. Loss of signal and format switches do not touch the
capture. The index runs on through both, and the buffer holds whatever the
tap carried, for example old-format symbols before the commit index and
new-format ones from it.

Reading the buffer
~~~~~~~~~~~~~~~~~~

Software arms, polls CAPTURE_STATUS until DONE (or IDLE with REFUSED or
CANCELLED), and reads the 4,096 words. The capture and the register port
share the single port of the RAM. The capture holds the port from the arm
until DONE, and a read of the data window is served only while STATE is
DONE. A read in any other state, including a read while the buffer fills,
ends with PSLVERR and reads nothing. No row is written in DONE. A served
read therefore cannot meet a write, and reads do not delay or drop a
captured symbol.

A served read addresses the RAM in the request clock with row k / N. The
RAM returns the row in the next clock, and mon answers with word k mod N of
it straight from the RAM output, so the answer comes in the next clock like
every other one. Writes to the data window and reads above word 4095 end
with PSLVERR.
