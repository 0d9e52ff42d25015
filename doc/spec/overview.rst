Receiver overview
=================

tdr is a coherent receiver for dual-polarization optical links. It runs on
one clock (``clk_i``, 400 MHz) with one asynchronous active-low reset. The
top-level parameter ``SYM_PER_CLK``, written N here, sets the width of the
whole design: 64 for the full-size build, 8 for layout and most simulation,
and any power of two from 4 to 64 works. In each clock the block takes 2N
8-bit samples on each of the four ADC lanes and presents N decided symbols
to the FEC framer. Nothing stalls, and the latency from input to output is a
fixed number of clocks for a given N.

.. code-block:: text

    ADC lanes                                                                 AXI4-Stream
    XI XQ YI YQ -> fe -> cdc -> tr -> [ctl tag] -> eq -> pal -> foe -> cpe -> det -> dif -> FEC
                          ^      |                    ^                 |
               csr tables +      |                    +--- cpe phase ---+
                    synth word <-+                       foe -> LO offset word
    ctl: generations, commit token, frame tracker, assignment, acquisition
    mon: EVM, readouts, counters, tap readback     csr: APB4, cdc tables, interrupt

Pipeline
--------

Data moves as one beat per clock. A sample beat holds 2N samples per ADC
lane. From the fe output to the tr input a beat holds 2N complex samples per
polarization at two samples per symbol, with a valid mark beside it. From
the tr output to the eq input a beat holds, per polarization, 2N
complex samples at half the symbol period. Samples 2k and 2k+1 belong to
symbol lane k, and sample 2k is the one centred on the symbol. From the eq
output on a beat holds N complex symbols per polarization. Lane 0 is always
the earliest.

Each unit has a fixed latency in clocks, given by a function of N in
``tdr_pkg`` (``fe_latency`` and so on). The data, the erasure mask and the
sideband leave a unit that many clocks after they enter it, in all formats
and across a format switch. The total latency is the sum and is readable in
the ``LATENCY`` register.

.. list-table:: Latency in clocks
   :header-rows: 1

   * - N
     - fe
     - cdc
     - tr
     - ctl
     - eq
     - pal
     - foe
     - cpe
     - det
     - dif
     - total
   * - 4
     - 11
     - 16
     - 6
     - 1
     - 7
     - 11
     - 4
     - 164
     - 3
     - 3
     - 226
   * - 8
     - 11
     - 22
     - 6
     - 1
     - 7
     - 7
     - 4
     - 133
     - 3
     - 3
     - 197
   * - 16
     - 11
     - 24
     - 6
     - 1
     - 7
     - 5
     - 4
     - 116
     - 3
     - 3
     - 180
   * - 32
     - 11
     - 30
     - 6
     - 1
     - 7
     - 4
     - 4
     - 111
     - 3
     - 3
     - 180
   * - 64
     - 11
     - 32
     - 6
     - 1
     - 7
     - 3
     - 4
     - 107
     - 3
     - 3
     - 177

The dispersion equalizer adds 16 to 32 clocks to the total. It also lies
inside the timing loop. A synthesizer word written at the end of cycle t
sets the rate of the ADC block presented in cycle t + 4, and that block
passes fe and cdc before tr sees it. The delay from a word to the first
beat it affects at the tr input is ``tr_synth_delay(N)``, 4 + 11 +
``cdc_latency(N)``, which is 31, 37, 39, 45 and 47 clocks for N = 4 to 64.
tr compensates it (tr.rst).

Valid marks
~~~~~~~~~~~

The ADC input is valid in every clock, but the first beats after a reset or
a soft restart come from a pipeline of zeros. fe marks each beat with
``valid_o`` (fe.rst), cdc passes the mark on and marks an output beat valid
only when both input beats of its block were valid (cdc.rst), and tr starts
its preset, its loop and its lock timer only on valid beats. From the tr
output on the sideband's ``valid`` bit takes over.

A soft restart clears fe and tr but not cdc, which holds no adaptive state
and keeps its data and tables. The ``cdc_latency(N)`` beats that leave cdc
in the clocks after the clear still come from input taken before it, and
the 12 beats after them are not valid because their block holds a beat that
fe marked not valid. tr takes no beat as valid until fe_latency(N) +
cdc_latency(N) + 1 cycles after a reset or a clear (tr.rst, Valid beats),
so it drops the held beats. With the clear in cycle k, tr therefore takes
beats as valid from cycle k + ``cdc_latency(N)`` + 13 on, and the valid
beats at tr's output stay contiguous, as ctl requires. At
N = 8 the output stream is not valid from cycle k + 1 to k + 198 and is
valid from cycle k + 199 on, one clock more than ``total_latency(N)``
because the first block of restarted input pairs a cleared beat with a new
one.

.. list-table:: Units
   :header-rows: 1

   * - unit
     - function
     - specification
   * - tdr_fe
     - DC removal, skew, IQ orthogonalization, AGC, loss of signal
     - fe.rst
   * - tdr_cdc
     - chromatic-dispersion equalizer, active and standby tables
     - cdc.rst
   * - tdr_tr
     - timing recovery, Farrow interpolation, slips, synthesizer word
     - tr.rst
   * - tdr_eq
     - 2x2 butterfly equalizer, block delayed LMS, singularity guard
     - eq.rst
   * - tdr_pal
     - polarization delay removal, PPM pair phase
     - pal.rst
   * - tdr_foe
     - frequency estimate, per-lane phase ramps, LO offset word
     - foe.rst
   * - tdr_cpe
     - feed-forward carrier phase, unwrap, cycle slips, phase return
     - cpe.rst
   * - tdr_det
     - symbol decisions and reliability
     - det.rst
   * - tdr_dif
     - differential decoding, bit demapping, output stream
     - dif.rst
   * - tdr_ctl
     - generations, commit token, frame tracker, acquisition
     - ctl.rst
   * - tdr_mon
     - monitors, counters, tap readback
     - mon.rst
   * - tdr_csr
     - APB4 registers and interrupt
     - ../registers.rst

The rotator that several units share is described in rotate.rst, and the
constellations and bit tables of the five formats in formats.rst.

Sideband
--------

ctl tags each beat in the clock after it leaves tr (``ctl_latency`` is 1), and
the tag travels with the data to the output. The tag is ``side_t``:

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - valid
     - the beat carries data (data in an invalid beat is don't-care)
   * - commit_x, commit_y
     - lane of the first symbol of the pending generation in the transmitted
       x and y polarizations
   * - frame_x, frame_y
     - lane of the first symbol of a frame in each polarization
   * - slip, slip_drop
     - lane of a timing slip and its direction (drop or insert)
   * - pair_phase
     - PPM pair phase, set by pal and zero before it. When 0, lane 0 of the
       beat opens a slot pair, and when 1 it closes the pair opened by lane
       N-1 of the previous beat.
   * - acq
     - acquisition state that ctl assigned to the beat

Before pal the x and y marks differ, because the transmitter delays y by D
symbols. pal aligns the polarizations, so from its output on only the x marks
are used and the y marks are zero. The erasure mask (one bit per lane) travels
beside the tag. It is set on a symbol that tr inserted at a slip and on the
one 4D symbol that pal cannot pair after a slip. Erased lanes are left out
of all estimators and all adaptation.

Symbol index
------------

ctl counts valid beats at its output. The index of lane L of beat b is
N*b + L, counted from the first valid beat after reset or a soft restart, and
``sym_count`` is the index of lane 0 of the current beat. A timing slip
changes no index: an inserted symbol has an index and is erased, and a
dropped symbol has none. Any other point in the pipeline finds the index of
a beat from the counter and the fixed latencies.

Numbers
-------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - scale
   * - ADC sample
     - 8-bit two's complement
     - as the ADC delivers it
   * - fe and tr sample (``smp_t``)
     - 10-bit signed real and imaginary parts
     - AGC holds the mean power per real component per sample at
       ``agc_target`` (fe.rst), an RMS of 128 at the reset value
   * - symbol (``sym_t``)
     - 12-bit signed real and imaginary parts
     - PM-QPSK points at +/-256 per component, all formats at the same mean
       power per polarization, 131072
   * - phase (``phase_t``)
     - 16-bit unsigned, modulo 2^16
     - 2^16 is one turn, positive is counter-clockwise

At the symbol scale PM-16-QAM and 128-SP-QAM use the levels +/-b and +/-3b
with b = 256/sqrt(5) (about 114.5), so their decision thresholds are 0 and
+/-229. PS-QPSK uses the PM-QPSK points, and a powered PM-2-PPM-QPSK slot has
+/-362 per component. formats.rst gives the exact points.

Derotation by a phase p multiplies by exp(-j*p) through tdr_rotate
(rotate.rst). Rounding is to nearest with ties towards plus infinity
(``(v + 2^(s-1)) >>> s``) unless a unit's specification says otherwise, and
every narrowing saturates.

Generations
-----------

Software writes a shadow configuration and arms a switch for a frame number.
At arm ctl freezes the shadow set as the pending generation and places the
commit token on the first symbol of that frame. fe and tr take their pending
settings at the beat strobe in the clock the token is inserted. From eq on a
unit uses the pending generation for the lanes at or above the commit mark in
the beat that carries it and for all later beats. A force loads the pending
generation into all units at once. The forces are the reset default, a
load-now and a restart after the token was inserted. ctl.rst gives the arm,
refusal and cancel rules.

Transmitter conventions
-----------------------

The transmitter delays the y polarization by D symbols in all formats on a
link, and a frame or commit boundary therefore reaches the receiver D symbols
later in y than in x. D is 0 on a link that never carries PS-QPSK and 8 to 32
otherwise. It is a link setting and changes only through reacquisition. Which
equalizer output carries the transmitted x polarization is the polarization
assignment that ctl holds.

Output stream
-------------

Each output beat carries N symbols of 16 bits in ``m_axis_tdata``, lane 0 in
the low bits:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - decided bits, LSB first, as many as the format carries (formats.rst)
   * - 11:8
     - reliability, 0 while the link is not up
   * - 12
     - first symbol of a frame
   * - 13
     - erased symbol
   * - 14
     - first symbol of a new generation
   * - 15
     - a timing slip occurred at this symbol

``m_axis_tuser`` carries one word per beat:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 0
     - overrun, set when a symbol was dropped at a slip in this beat
   * - 1
     - not locked, set when the acquisition state is not link up
   * - 2
     - search, set when the framer should search for frames (state SEARCH
       or UP)
   * - 5:3
     - format of the last lane of the beat

The equalizer may still be settling when the link comes up, because
acquisition can leave ACQ_EQUALIZE on a fresh foe lock before eq has
converged (control unit specification). For about 500 clocks after link-up
the output can then carry more errors than the BER target with the not
locked bit clear.

``m_axis_tvalid`` is high for each beat that carries data. There is no
``tready``, because the line cannot stall.
