Frequency offset estimator
==========================

``tdr_foe`` measures the carrier frequency offset left after the equalizer and
removes it with a phase ramp. The estimate is feed-forward: we average the
fourth-power differential s[k]^4 * conj(s[k-1]^4) over a block of beats, take
its angle, and divide by four. Each beat is then derotated by a ramp that
advances by the estimate per symbol in integer phase arithmetic, and nothing
is rounded or accumulated per lane. A slow integrator of the estimate gives
the LO offset word.

The latency is ``foe_latency(N)`` = 4 clocks at any N and in any format, made
up of one input register and the rotator (rotate.rst). Data, erase mask and
sideband pass through unchanged apart from the rotation, except for the beats
that a clear drops (see Clear).

Ports
-----

==================  =========  =====================================================
Port                Direction  Meaning
==================  =========  =====================================================
``clk_i``           in         clock
``rst_ni``          in         asynchronous reset, active low
``clear_i``         in         soft restart, drops the beats in flight (see Clear)
``x_i``, ``y_i``    in         aligned symbols from pal, N lanes per polarization
``erase_i``         in         erased lanes, excluded from the estimate
``side_i``          in         sideband (``valid``, ``commit_x`` and ``acq`` are used)
``format_pend_i``   in         pending format
``cfg_pend_i``      in         pending ``foe_cfg_t``
``cfg_force_i``     in         load the pending generation at once
``link_i``          in         ``pol_delay`` (D) is used
``x_o``, ``y_o``    out        derotated symbols
``erase_o``         out        ``erase_i`` delayed
``side_o``          out        ``side_i`` delayed
``ramp_x_o``        out        ramp phase applied to each lane of ``x_o``
``ramp_y_o``        out        ramp phase applied to each lane of ``y_o``
``lo_offset_o``     out        LO offset word
``stat_o``          out        ``locked`` and ``freq``
==================  =========  =====================================================

Configuration
-------------

================  ====  ========================================================
Field             Bits  Meaning
================  ====  ========================================================
``block_log2``    4     block length is 2^block_log2 valid beats (1 to 32768),
                        reset 11 - log2 N (2,048 symbols)
``lo_enable``     1     the LO integrator runs when set, and holds otherwise
``lo_shift``      4     LO integrator gain is 2^-lo_shift
================  ====  ========================================================

Units
-----

The frequency estimate f is a signed 16-bit count of phase units per symbol,
where 2^16 phase units are one turn. One unit is Rs/65536 (390.625 kHz at
25.6 GBd), and positive f means the received constellation turns
counter-clockwise. The specified offset range of +/-2.5 GHz is +/-6400 units.
The range of a blind fourth-power estimator is +/-Rs/8 (+/-8192 units).

Fourth power
------------

Each symbol s = (re, im) of 12 bits gives a fourth power v and a selection
flag. The arithmetic is shared with cpe:

* p = re^2 + im^2
* a = sat12((re^2 - im^2 + 256) >>> 9)
* b = sat12((2*re*im + 256) >>> 9)
* v.re = sat12((a^2 - b^2 + 128) >>> 8)
* v.im = sat12((2*a*b + 128) >>> 8)

``>>>`` is an arithmetic right shift (floor), and sat12 clamps to -2048 to 2047.
A PM-QPSK point (256, 256) gives a = 0, b = 256 and v = (-256, 0).

The symbol is selected according to the format of its lane:

==================================  ================================================
Format                              Selected when
==================================  ================================================
PM-QPSK, PS-QPSK                    always
PM-16-QAM, 128-SP-QAM               p < 78643 or p > 183501 (inner and outer ring)
PM-2-PPM-QPSK                       p > 131072 (powered slot)
==================================  ================================================

The two ring thresholds are 6b^2 and 14b^2 with b^2 = 65536/5, midway between
the rings at 2b^2, 10b^2 and 18b^2. The middle ring is not a QPSK set, so it is
left out. Format codes 5 to 7 behave as PM-QPSK. The format of a lane follows
the generation rule: in the beat carrying ``commit_x`` the lanes at or above
the mark use ``format_pend_i``, and after it every lane does.

v is forced to zero when the symbol is not selected, when its lane is erased,
when the beat is invalid, and for every beat that entered foe at or before a
clock with ``clear_i`` high.

Pair products
-------------

Within each polarization a symbol is paired with the symbol before it. Lane 0
is paired with lane N-1 of the previous valid beat (zero after reset or clear).
For the pair (v1 = v[k], v0 = v[k-1])

* q.re = sat16((v1.re*v0.re + v1.im*v0.im + 128) >>> 8)
* q.im = sat16((v1.im*v0.re - v1.re*v0.im + 128) >>> 8)

A pair with an unselected or erased symbol therefore adds nothing. The beat sum
is the exact sum of q over the N lanes of both polarizations (16 + log2(2N)
bits, no overflow possible).

Block average
-------------

Blocks are counted in valid beats from the first valid beat after reset or
clear. The length of a block is 2^block_log2, with block_log2 taken from the
active configuration of the beat that starts the block. At the last beat of a
block the accumulator A (the exact sum of the beat sums of the block) gives the
average m = A >>> block_log2 for each component, and A restarts at zero.

If m is (0, 0) the block is dropped. The estimate, F and the LO integrator
keep their values, and Lock gives what a dropped block does to the lock
count.

Angle
-----

The angle of m is taken by a vectoring CORDIC, also used by cpe. With W the
width of the input (16 + log2(2N) here), x and y are held in W+2 bits and the
angle z in 19 bits (three guard bits below the 16-bit phase):

1. If x < 0 then x = -x, y = -y and z = 2^18 (half a turn). Otherwise z = 0.
2. For i = 0 to 13: if y >= 0 then (x, y, z) = (x + (y >>> i), y - (x >>> i),
   z + T[i]), else (x, y, z) = (x - (y >>> i), y + (x >>> i), z - T[i]). Both
   new values are formed from the old x and y.
3. The angle is ((z + 4) >>> 3) modulo 2^16.

z wraps modulo 2^19. The turns T[i] = round(atan(2^-i) * 2^19 / (2*pi)) for
i = 0 to 13 are 65536, 38688, 20442, 10377, 5208, 2607, 1304, 652, 326, 163,
81, 41, 20 and 10.

Update rule
-----------

Let a be the angle, which is four times the phase step per symbol, and e the
held estimate (zero after reset or clear). While ``stat_o.locked`` is low in
the clock of the update, the new estimate is the plain quarter angle

* e' = (a read as a signed 16-bit value) >>> 2

and while it is high, e moves a quarter of the way towards the alias of a/4
nearest to it:

* d = (a + 8 - 4*e) modulo 2^16, read as a signed 16-bit value
* e' = clamp(e + (d >>> 4), -10240, 10240)

d is four times the distance from e to that alias, so d >>> 4 is a quarter of
the distance, and the added 8 rounds it to the nearest unit. The plain rule
pulls in at once from any start. After lock the small gain averages the block
noise over about seven blocks, which matters because every change of F also
steps the y ramp by D times the change (see Phase ramp). The price is lag on
a drifting offset, about three times the drift per block.

The table gives the standard deviation of e and of its step from block to
block at the reset block length (N = 8, 256 beats, zero offset, AWGN), from a
bit-exact model of the estimator. Gain 1 is the plain alias step
e + (d >>> 2).

==========================  =============  ==================  ===============
Case                        Gain           e (units)           Step (units)
==========================  =============  ==================  ===============
PM-QPSK, Es/N0 9 dB         1              90                  130
PM-QPSK, Es/N0 9 dB         1/4            35                  24
PM-16-QAM, Es/N0 16 dB      1              105                 150
PM-16-QAM, Es/N0 16 dB      1/4            40                  28
==========================  =============  ==================  ===============

On a drift of 10^-6 Rs per symbol (134 units per block) the lag is about 66
units with gain 1 and 440 units with gain 1/4.
Through a V&V stage with a window of 96 symbols and D = 16, the PM-16-QAM
symbol error rate at 16 dB falls from 8.2e-2 with gain 1 to 8.5e-3 with gain
1/4, while PM-QPSK at 9 dB with a window of 32 is unchanged at 5.5e-3.

Lock
----

``stat_o.freq`` is e. ``stat_o.locked`` is set after four blocks in a row with
``|e' - e|`` <= 256 and cleared by any block with ``|e' - e|`` > 256 (and by reset or
clear). Once locked, a step above 256 needs an error of more than 1024 units,
so lock is lost only on a jump of the offset, and the plain rule then
reacquires it. The lock count and the LO integrator below take each new
estimate one clock after ``stat_o.freq`` shows it. With blocks of one beat the
updates come every clock, so an update sees the lock count of the update two
before it.

An update from a block that holds a valid beat whose ``side_i.acq`` is
ACQ_RESET or ACQ_TIMING sets the lock count to zero, whatever its step. The
estimate and the LO integrator take such an update as usual. During a loss
of signal the equalizer output shrinks to a rounding residue whose fourth
power can be a steady tone, and without this rule foe could lock on it and
carry that lock into the next acquisition. A lock therefore forms only on
four blocks in a row that lie wholly after the last beat tagged ACQ_TIMING,
while eq adapts.

A dropped block keeps the lock count, except that a dropped block that holds
a valid beat tagged ACQ_RESET or ACQ_TIMING also sets the lock count to zero,
in the same clock as if the block had given an estimate. ``stat_o.locked``
therefore falls one clock after the clock in which ``stat_o.freq`` would have
first shown that estimate. Nothing else changes on a dropped block, and the
step of the next update is taken against the estimate held before it. This
matters because los falls before the first beat with signal reaches
foe, so the beats tagged ACQ_RESET or ACQ_TIMING can all be outage residue
whose fourth powers average to zero. A lock held into an outage therefore
falls at the end of the first block with such a beat, whether the block gives
an estimate or is dropped.

Behaviour near the Rs/8 edge
----------------------------

The fourth power cannot tell f from f +/- Rs/4, so a plain estimate flips from
+Rs/8 to -Rs/8 when noise pushes the angle past half a turn. Before lock the
estimate is plain, which keeps the garbage of an unconverged equalizer from
steering it onto a far alias. Once locked, each block steps towards the alias
nearest to the previous estimate, so an offset that drifts through +/-Rs/8 is
followed continuously up to the clamp at +/-10240 units (0.156 Rs, 4 GHz at
25.6 GBd). For example, with the offset drifting from 0.110 Rs to 0.139 Rs the
locked estimate settles at 9111 units, where a plain one would jump to about
-8000 at the edge. The alias choice has a margin of 8192 units, far above the
lag. An offset within the block noise of the edge can still lock Rs/4 away
from the truth. Inside the required +/-0.0977 Rs the block average
leaves a margin of more than 0.6 rad in the fourth-power angle, so this does
not happen at useful signal-to-noise ratios.

Phase ramp
----------

The ramp uses a frequency register F, which takes the value of e one clock
after e changes. For the beat entering foe in clock c, with base B(c):

* ramp_x[L] = B(c) + L*F(c)
* ramp_y[L] = B(c) + (L + D)*F(c)

all modulo 2^16, with D = ``link_i.pol_delay``. B starts at zero after reset or
clear and advances after every valid beat, B(c+1) = B(c) + N*F(c). Invalid
beats do not advance it. The x ramp is therefore continuous when F changes,
and the lane after the last lane of one beat gets one more step of the old F.

The D term places each polarization at its received position. pal pairs
the x symbol at position n with the y symbol received at position n + D, so the
y symbol has seen D more steps of the offset. The y ramp therefore steps by
D times the change of F when F changes, which cpe follows like any other phase
step.

The new estimate from a block first reaches F for the beat entering foe
``26 + ceil((log2(N) + 1) / 2)`` clocks after the last beat of the block entered
(28 at N = 4 and 8, 29 at N = 16 and 32, 30 at N = 64).

``x_o`` and ``y_o`` are ``x_i`` and ``y_i`` derotated by ramp_x and ramp_y
through tdr_rotate, and ``ramp_x_o`` and ``ramp_y_o`` are the ramps, delayed to
line up with them.

A timing slip changes no symbol index, so the ramp steps once per index. A
dropped symbol therefore leaves a phase step of one F, which cpe follows.

LO offset word
--------------

The integrator L is a signed 32-bit register, zero after reset or clear. After
each block that updates e, if ``lo_enable`` of the beat that ended the block is
set, L = sat32(L + ((e' * 2^16) >>> lo_shift)). ``lo_offset_o`` is L[31:16].

Its LSB is one frequency unit (see Units). A positive value asks the LO
controller to raise the LO frequency by that amount, because the signal sits
above the LO. With the LO following the word, e falls to the residual offset
and the word holds the total correction.

Clear
-----

``clear_i`` in clock c0 drops every beat inside foe and returns e, F, B, the
block count, the accumulator, the lock count and the LO integrator to zero at
the end of c0. The beats that entered in clocks c0 - 3 to c0 leave in clocks
c0 + 1 to c0 + 4 with ``side_o.valid`` low and ``erase_o`` zero, and their data
and ramps are don't-care. Their other sideband fields (marks, ``acq`` and
slip) pass unchanged, because the generation trackers have already acted on
the marks. These beats and any earlier ones add nothing to the estimate, and a
block whose estimate had not reached e by c0 is dropped. The first block
starts with the first valid beat after c0, and the generations held by the
trackers are kept. For example, with a clear in clock 100 the beat entering in
clock 101 leaves in clock 105 derotated by a zero ramp.

Status
------

========  ==========================================================
Field     Meaning
========  ==========================================================
locked    estimate stable for four blocks (see Lock)
freq      current estimate e in frequency units
========  ==========================================================

Assertions
----------

The module asserts that:

* the estimate never leaves +/-10240,
* the sideband leaves ``foe_latency(N)`` clocks after it enters, with
  ``valid`` only falling,
* no beat leaves valid or erased in the four clocks after a clear,
* the outputs of valid beats are known,
* ``stat_o.locked`` is low in the clock after a block that holds a beat tagged
  ACQ_RESET or ACQ_TIMING sets the lock count to zero.
