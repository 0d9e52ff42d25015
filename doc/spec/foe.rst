Frequency offset estimator
==========================

``tdr_foe`` measures the carrier frequency offset left after the equalizer and
removes it with a phase ramp. The estimate is feed-forward: we average the
fourth-power differential s[k]^4 * conj(s[k-1]^4) over a block of beats, take
its angle, and divide by four. Each beat is then derotated by a ramp that
advances by the estimate per symbol in integer phase arithmetic, and nothing
is rounded or accumulated per lane. Once foe and cpe are both locked, the
ramp advances by the frequency that cpe measures from the slope of its total
phase instead, which is far less noisy than a block estimate. A slow
integrator of the estimate gives the LO offset word, which moves at a
programmable slew limit.

The latency is ``foe_latency(N)`` = 4 clocks at any N and in any format, made
up of one input register and the rotator (rotate.rst). Data, erase mask and
sideband pass through unchanged apart from the rotation, except for the beats
that a clear drops (see Clear).

Ports
-----

====================  =========  =====================================================
Port                  Direction  Meaning
====================  =========  =====================================================
``clk_i``             in         clock
``rst_ni``            in         asynchronous reset, active low
``clear_i``           in         soft restart, drops the beats in flight (see Clear)
``x_i``, ``y_i``      in         aligned symbols from pal, N lanes per polarization
``erase_i``           in         erased lanes, excluded from the estimate
``side_i``            in         sideband (``valid``, ``commit_x`` and ``acq`` are used)
``format_pend_i``     in         pending format
``cfg_pend_i``        in         pending ``foe_cfg_t``
``cfg_force_i``       in         load the pending generation at once
``link_i``            in         ``pol_delay`` (D) is used
``cpe_freq_i``        in         carrier frequency returned by cpe (``freq_o``)
``cpe_freq_valid_i``  in         ``cpe_freq_i`` may be used (cpe is locked)
``x_o``, ``y_o``      out        derotated symbols
``erase_o``           out        ``erase_i`` delayed
``side_o``            out        ``side_i`` delayed
``ramp_x_o``          out        ramp phase applied to each lane of ``x_o``
``ramp_y_o``          out        ramp phase applied to each lane of ``y_o``
``lo_offset_o``       out        LO offset word
``stat_o``            out        ``locked`` and ``freq``
====================  =========  =====================================================

Configuration
-------------

================  ====  ========================================================
Field             Bits  Meaning
================  ====  ========================================================
``block_log2``    4     block length is 2^block_log2 valid beats (1 to 32768),
                        reset 11 - log2 N (2,048 symbols)
``lo_enable``     1     the LO integrator runs when set, and holds otherwise
``lo_shift``      4     LO integrator gain is 2^-lo_shift
``lo_slew``       16    slew limit of the LO word in 2^-14 word LSB per clock,
                        reset 0 (no limit)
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

The ramp uses a frequency register F. In every clock t, F takes for clock
t + 1

* ``cpe_freq_i`` when ``cpe_freq_valid_i`` and ``stat_o.locked`` are both high
  in clock t
* e as held in clock t otherwise

so while either unit is unlocked F is e one clock later, as e changes. Once
both are locked the ramp follows cpe's measure of the carrier frequency
(*Carrier phase estimator*, Frequency return), whose error is a few units
where e keeps the tens of units of the table under Update rule. cpe's long
windows need that, because a residual of delta units turns the fourth power
by 4*delta*W across a window of W symbols. The estimate e still gives
``stat_o.freq``, the lock and the LO word, and it takes the ramp back as soon
as either lock falls, for example when a jump of the offset unlocks foe.

For the beat entering foe in clock c, with base B(c):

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

While F follows e, the new estimate from a block first reaches F for the
beat entering foe ``26 + ceil((log2(N) + 1) / 2)`` clocks after the last beat of
the block entered (28 at N = 4 and 8, 29 at N = 16 and 32, 30 at N = 64).
While F follows cpe, it changes by a unit or so every few beats, and the
y ramp steps by D units with each change.

``x_o`` and ``y_o`` are ``x_i`` and ``y_i`` derotated by ramp_x and ramp_y
through tdr_rotate, and ``ramp_x_o`` and ``ramp_y_o`` are the ramps, delayed to
line up with them.

A timing slip changes no symbol index, so the ramp steps once per index. A
dropped symbol therefore leaves a phase step of one F, which cpe follows.

LO offset word
--------------

The word is built from two signed 32-bit registers with 16 fraction bits,
so one word LSB is 2^16 in them: the integrator L and the slewed word S.
``lo_offset_o`` is S[31:16]. L integrates the estimate, and S follows L at
no more than the slew limit. Both are zero after reset.

The word's LSB is one frequency unit (see Units). A positive value asks the
LO controller to raise the LO frequency by that amount, because the signal
sits above the LO. With the LO following the word, e falls to the residual
offset and the word holds the total correction.

Integrator
~~~~~~~~~~

L takes each new estimate at the end of the first clock in which
``stat_o.freq`` shows it, so the new L is held one clock later (see Lock).
In that clock, if ``lo_enable`` of the beat that ended the block is set and
the word has settled,

* L = sat32(L + ((e' * 2^16) >>> lo_shift))

and otherwise L holds and the update is lost. The word has settled when the
limit r (below) is zero or S = L in that clock.

We hold the integrator while the word is still slewing. Otherwise L keeps
adding an offset that the LO has not yet removed, runs ahead of the word,
and the LO overshoots. With a fast integrator (small ``lo_shift``) and a slow
limit it then swings around the offset for a long time. With the hold, the
word approaches a step of the offset from one side, and the limit only slows
the integrator down.

Slew limit
~~~~~~~~~~

r is ``lo_slew`` of the active generation in clock t, the one that the last
lane of the beat entering foe in clock t - 1 belongs to. A commit or a force
at foe's input in clock t - 1 therefore changes r in clock t. In every clock,
with S and L the values held in that clock:

.. code-block:: text

    d  = L - S                      (exact, 33 bits)
    S' = L          if r = 0 or -4r <= d <= 4r
    S' = S + 4r     if d > 4r
    S' = S - 4r     if d < -4r

S' is the value of S in the next clock. With r at zero S is L one clock
later, and the word is L[31:16] delayed by one clock. Otherwise S moves
towards L by at most r * 2^-14 word LSB per clock and stops exactly on it.
The limit runs from 2^-14 to just under 4 word LSB per clock. S never
leaves the range of L, because it only moves towards L.

The limit acts on the word alone. A step of the carrier at the far end
moves e, F and the ramps at once, as described above, so cpe sees no
difference. Only the word, and with it the LO, moves at the limit.

The other controls act as follows:

* ``lo_enable`` low holds L, and S still completes its approach to L.
* A new value of ``lo_slew`` acts from the clock given above. S continues
  from where it is, so a new non-zero limit never makes the word jump, and a
  change to zero brings S to L in one clock.
* A clear returns L to zero and leaves S alone, so S slews to zero at the
  limit. Updates of L are held until it arrives. The link delay follows the
  LO (see below), and a jump of the word at a restart would step the delay
  by up to several symbols.
* Reset returns L and S to zero at once.

For example, with r = 8192 (half a word LSB per clock), L = 0, S = 0 and an
update that raises L to 100 * 2^16, S rises by 2^15 per clock and reaches L
after 200 clocks. From the first clock in which L holds the new value the
word reads 0, 0, 1, 1, 2 and so on, and any update of L that falls in those
200 clocks is lost.

Choosing the limit
~~~~~~~~~~~~~~~~~~

On a fiber link cdc removes the dispersion around the LO frequency. What is
left is a delay from the far-end transmitter to tr's input that depends on
the LO frequency alone, moving by ``lambda^2 * D_acc * df / c`` when the LO
moves by df. A carrier step at the far end changes the field but not this
delay. In symbols per frequency unit the delay moves by B / 65536, with

.. code-block:: text

    B = lambda^2 * D_acc * Rs^2 / c

which is b / (4*pi) for cdc's table parameter b. At cdc's reach B is
N / (1.196 + rho), and at N = 64 and 25.6 GBd (10,200 ps/nm) the delay
moves by 2.1 symbols per GHz of LO.

While the word moves by sigma LSB per clock, the delay moves by
``s = B * sigma / (65536 * N)`` symbols per symbol, which tr sees as an
offset of s in the symbol rate. Every slew therefore starts and ends with a
step of s in the rate. At the limits below tr's integrator takes up such a
step within a few hundred symbols, short against the loop's settling time
(tr, Tracking limits). While it does, the Farrow phase moves by
``(g_p / k_i) * 2^32 * s`` samples (tr, Loop design), which is 256 * N * s
samples at tr's reset gains, and the recentring term then pulls the phase
back. The travel per step is

.. code-block:: text

    travel = 256 * N * s = B * sigma / 256   samples

whatever N is. We keep it at 1/32 sample, well inside the Farrow window and
below the 0.02 symbol of RMS sampling error allowed to the timing, so sigma
= 8 / abs(B) and

.. code-block:: text

    lo_slew = min(65535, floor(2^17 / abs(B)))

On a link without dispersion the limit is not needed and ``lo_slew`` can
stay at 0. The table gives the limit at the reach (rho = 0). On the 400 MHz
clock Rs is N * 400 MHz, and at the reach the limit is then the same rate in
Hz per second for every N.

===  =====  =======  ==============  ========  ==========  ============
N    B      lo_slew  word LSB        s (ppm)   travel      LO rate
                     per clock                 (sample)
===  =====  =======  ==============  ========  ==========  ============
64   53.5   2449     0.149           1.9       0.031       23.4 GHz/ms
8    6.69   19595    1.196           15        0.031       23.4 GHz/ms
===  =====  =======  ==============  ========  ==========  ============

At N = 64 an LO step of 1 GHz (2560 word LSB) then takes 17,126 clocks
(43 us), and the delay moves by 2.1 symbols over that time.

Clear
-----

``clear_i`` in clock c0 drops every beat inside foe and returns e, F, B, the
block count, the accumulator, the lock count and the LO integrator L to zero
at the end of c0. The slewed word S is kept (see Slew limit). The beats that entered in clocks c0 - 3 to c0 leave in clocks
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
* with r non-zero, S moves by at most 4r per clock, and the word by at most
  floor(4r / 2^16) + 1 LSB,
* with r zero, S equals the L of the clock before, so the word settles on
  L[31:16],
* L holds, apart from a clear, while r is non-zero and S differs from L.
