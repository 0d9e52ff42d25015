Monitor unit (tdr_mon)
======================

mon collects what software needs to watch the link: event counters, EVM
windows, readouts of the units' status and the equalizer taps. It takes no
part in the datapath. Every status input is registered once on entry, so the
counters, windows and readouts lag the units by one clock. csr passes every
access in the counter, monitor and tap regions to mon as a ``mon_req_t``, and
mon answers each one in the next clock. The register map gives the addresses.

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
     - register access from csr and its answer
   * - ``eq_*_i``, ``cpe_*_i``
     - in
     - tap points for the capture, which is not built

Register access
---------------

A request has ``read`` or ``write`` high for one clock with the address,
write data and byte strobes. In the next clock ``rsp_o.ready`` is high, with
``rdata`` for a read and ``error`` for an address that mon does not map or a
write to a read-only register. A read returns the values held at the end of
the request clock. A write is registered at that edge and takes effect at
the end of the next clock, to keep the bus decode off the counter and
accumulator paths. A request with an error changes nothing.

Event counters
--------------

Each counter is 32 bits and stops at 0xFFFFFFFF. It adds one for every clock
in which its event input was high one clock earlier. A write of 1 to
CNT_CLEAR sets all counters to zero at the end of the clock after the
request, and an event that would have counted at that edge is lost.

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

EVM windows
-----------

det delivers, with every beat, the sums over that beat of the error power
and the reference power of each polarization (``evm_t``, four 32-bit
values). mon adds them over a window of EVM_BEATS valid beats, a beat being
valid when ``det_side_i.valid`` is high. We report the two sums rather than
their ratio, so no divider is needed, and software forms
EVM^2 = error / reference.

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
     - offset in ppm is (word - 2^23) * 2^-32 * 10^6
   * - TIMING_ERROR
     - ``tr_stat.timing_error``
     - sign-extended
   * - FE_POWER, FE_GAIN_X, FE_GAIN_Y
     - ``fe_stat``
     -
   * - UNIT_STATUS
     - fe loss of signal, tr, eq, foe and cpe locks
     -
   * - SYM_COUNT_LO, SYM_COUNT_HI
     - ``sym_count_i``
     - a read of the low word latches the high bits

The symbol counter is read directly, not through the entry register, so
SYM_COUNT_LO gives the index of lane 0 of the beat on the eq input in the
request clock.

Tap readback
------------

A write of 1 to TAP_CTRL.SNAPSHOT while no snapshot is pending raises
``snapshot_o`` for one clock (two clocks after the request), sets BUSY and
clears DONE. When eq pulses ``snapshot_done``, BUSY clears and DONE sets in
the next clock. eq holds ``taps_i`` from then until the next snapshot, so a
read of the tap window returns one coherent set. A SNAPSHOT write while BUSY
is ignored.

Tap k of filter f is at word 9f + k of the window, with the real part in
bits 15:0 and the imaginary part in bits 31:16. The filter numbering and the
tap format are eq's.

Capture
-------

The 4,096-symbol capture at an exact symbol index is not built. Its
registers and its data window are reserved in the map, and csr ends every
access to them with PSLVERR without asking mon. The tap point inputs
(``eq_*_i``, ``cpe_*_i``) are already wired for it and unused.
