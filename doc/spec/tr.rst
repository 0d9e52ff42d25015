Timing recovery (tdr_tr)
========================

Timing recovery turns the front end's samples into T/2 samples aligned to
the symbols. A cubic Farrow interpolator reads the input at a fractional
offset, the Farrow phase, that stays inside a three-sample window. A Gardner
detector summed over the whole output block drives a PI loop. The
proportional path moves the Farrow phase and the integral path moves the
24-bit synthesizer word, so the fast loop closes inside tr and only the
frequency goes round the ADC. Whatever frequency the synthesizer cannot
reach is applied to the Farrow phase instead. A slow third path feeds the
Farrow phase's distance from mid-window into the synthesizer word, which
keeps the phase centred through a Doppler ramp. At acquisition a
feed-forward block estimate presets the Farrow phase. A second square-law
estimate on the output of tr watches for the case in which the loop cannot
follow and the sampling phase slides through a whole symbol without a wrap.
Such a slide is reported as a slip and raises the ``track_lost`` flag.

tr takes its samples from the dispersion equalizer (cdc), whose latency lies
inside the synthesizer path. A Smith predictor puts the phase of the words
that cdc still holds into the Farrow phase at once, so the integral path sees
the same delay as it did without cdc. A beat-valid mark comes with the
samples, and the loop, the lock and the slide detector act only on valid
beats.

Arithmetic follows the front end's conventions (``>>>`` is a floor shift,
``sat_w`` a signed clip to w bits). L2N is log2(N).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``valid_i``
     - in
     - the beat on ``x_i``/``y_i`` came from a block of valid samples
       (cdc's ``valid_o``)
   * - ``x_i``, ``y_i``
     - in
     - 2N complex samples per polarization from cdc
   * - ``acquire_i``
     - in
     - start of acquisition, a one-cycle pulse
   * - ``los_i``
     - in
     - loss of signal from fe (``fe_stat.los``), a level
   * - ``cfg_pend_i``, ``cfg_load_i``
     - in
     - settings, copied into the active set when ``cfg_load_i`` is high
   * - ``clear_i``
     - in
     - soft restart, every register except the active settings returns to
       its reset value
   * - ``valid_o``
     - out
     - the output beat carries data, ``valid_i`` of its input beat
   * - ``x_o``, ``y_o``
     - out
     - 2N T/2 samples per polarization, samples 2k and 2k+1 in lane k
   * - ``erase_o``
     - out
     - one bit per symbol lane, set on an inserted symbol
   * - ``slip_o``
     - out
     - slip report (valid, drop, lane) of the beat on the outputs
   * - ``synth_word_o``
     - out
     - synthesizer frequency word
   * - ``stat_o``
     - out
     - ``tr_stat_t``, see Status

Beats and timing
----------------

As in fe, beat b is the block on ``x_i``/``y_i`` in cycle b, counted from
the first cycle after reset or clear, every register resets to zero unless
stated, and the result of stage k is held in cycle b + k. The blocks before
beat 0 count as zero and as invalid. Beat -1 (on the outputs in cycle 5)
already reads the first samples of beat 0, but as an invalid beat it does
not enter the loop. Beat b leaves on ``x_o``/``y_o`` with its erase mask
and slip report in cycle b + 6, so ``tr_latency(N)`` is 6. A load in cycle
c changes the active settings from cycle c + 1.

Valid beats
-----------

Beat b is valid when ``valid_i`` is high in cycle b and b is at least
``F = fe_latency(N) + cdc_latency(N) + 1`` (34 at N = 8, 44 at N = 64).
Cycle F after reset or clear is the first in which cdc can deliver a block
made only of samples that fe took after that reset or clear, so tr ignores
``valid_i`` before it. A counter that reset and clear set to zero counts
the cycles up to F and stays there. The mark travels with the beat, and ``valid_o`` in
cycle b + 6 is the mark of beat b. Reset and clear empty the pipeline, so
``valid_o`` is low in cycles 0 to 5 after either, whatever ``valid_i`` did
before. Everything that tr does with an invalid beat follows from the rules
below.

* The input register takes zeros for an invalid beat, so the preset sees it
  as a block of zeros.
* The interpolator output o of an invalid beat is zero, on the ports and
  for the detectors alike. The first valid beat after an invalid one
  therefore reads zeros for o[-2] and o[-1] in the Gardner detector and for
  o_{-1} in the slide vector, although the taps of the invalid beat already
  reached into it.
* The loop is held for an invalid beat (see Loop). The hold is taken in
  cycle b + 12, the cycle in which the beat's detector mean is readable.
* ``avg`` keeps its value in cycle b + 12 when beat b is invalid.
* The lock counter and ``locked`` keep their values in cycle b + 13 when
  beat b is invalid. ``acquire_i`` and ``track_lost`` still clear them.
* The slide detector sees the hold, so its averages restart from zero and
  ``settle`` and ``spread`` are cleared (see Slides).
* While ``valid_o`` is low, ``x_o``, ``y_o``, ``erase_o``, ``slip_o``, the
  slip pulses and ``phase`` are zero.

The preset window, the preset hold, the acquisition boost and the
``track_lost`` counter count cycles, valid or not. The predictor runs in
every cycle, because the words it follows are in flight whether or not
the beats carry data.

After reset, fe marks its output beats valid from its beat 0 on (cycle 11),
and cdc marks an output beat valid once both input beats of its block were
valid, so tr's first valid input beat arrives in cycle F and leaves in
cycle F + 6. ctl starts the acquisition on the first valid output beat, so
the preset window holds valid beats only. From then on the beats stay
valid until the next reset. A soft restart does not reach cdc, which still
holds the beats it had taken before it, with whatever marks they had.
Those arrive in cycles 0 to ``cdc_latency(N) - 1`` after the clear, and tr
takes them as invalid because they come before F. The beats that fe's
restart marked invalid follow, and the first beat of the restarted fe
arrives in cycle F, as after reset. The valid beats after reset or clear
therefore form one run, as ctl and the output stream need, wherever the
clear falls.

For example, at N = 8 with ``valid_i`` low in cycles 0 to 33 and high from
cycle 34 on, ``valid_o`` rises in cycle 40, the loop is held in cycles 0 to
45 (the hold of beat 33 is taken in cycle 45), and ``avg`` first moves at
the end of cycle 46.

Farrow interpolator
-------------------

The Farrow phase ``tau`` [20] is in units of 2^-18 sample and lies in
[-3 * 2^17, 3 * 2^17), one and a half samples either side of mid-window.
Output sample j of the beat (0 to 2N-1) is the input at position
``j + tau``. With ``f = tau >>> 18`` (-2 to 1) and
``u = (tau >> 11) & 127``, the interpolator evaluates the cubic Lagrange
polynomial through the inputs ``s[j + f - 1]`` to ``s[j + f + 2]`` at
``mu = u/128``, with the weight table of fe at U = 128. Taps reach three
samples into the previous and the next block. The real and imaginary parts
of both polarizations use the same weights.

.. list-table::
   :header-rows: 1

   * - stage
     - operation
   * - 1
     - register the input block
   * - 2
     - hold, so that the next block is available for the taps
   * - 3
     - tap select and weight lookup from ``tau`` of cycle b + 2
   * - 4
     - products ``p_i = t_i * w_i`` [26]
   * - 5
     - pair sums ``p_0 + p_1`` and ``p_2 + p_3``
   * - 6
     - ``o = sat_10((pair_0 + pair_1 + 8192) >>> 14)``, the output register

Gardner detector
----------------

The detector runs on the output samples o. For symbol lane k, each
polarization and each of re and im:

``d = o[2k] - o[2k-2]`` [11], ``m = o[2k-1]`` [10], ``e = d * m`` [21]

where ``o[-2]`` and ``o[-1]`` are the last two samples of the previous
output beat. d and m are registered in the cycle the beat is on the
outputs (held in b + 7), the products in the next (held in b + 8). In a
beat with a slip the four products of lane 0 are replaced by zero, because
lane 0 then spans the slip. The 4N products are summed by a 4-stage tree,
readable in cycle b + 12, and

``E = sum >>> L2N`` [24]

is the mean over the symbols of the beat. A positive E means the samples
are late.

Loop
----

In cycle b + 12 three values are registered from E (``pstep`` and
``istep`` are registered as zero while the loop is held, see Hold through a
loss of signal, and ``avg`` keeps its value when beat b is invalid):

.. code-block:: text

    pstep = clip(E >>> kp, -65536, 65536)                [18]
    istep = (E << 24) >>> ki                             [48]
    avg   = avg + ((E - avg) >>> 4)                      [24]

``kp`` and ``ki`` are the settings ``kp_shift`` and ``ki_shift`` of that
cycle, except while the acquisition boost flag (below) is set, when they are
``max(kp_shift - 1, 0)`` and ``max(ki_shift - 2, 0)``. In a cycle in which
the stop flag (below) is held, ``ki`` is ``ki_shift`` even while the boost
flag is set.

In cycle b + 13 the Farrow phase and the frequency sum are updated. The
recentring term ``centre`` is registered every cycle from the ``tau`` and
``kc_shift`` of that cycle, so ``fsum`` sees the phase of one cycle
earlier. The frequency step ``fstep`` (below) and the predictor's
``lead`` (see Synthesizer delay and predictor) are the ones held in the
cycle:

.. code-block:: text

    step    = clip(pstep + fstep, -65536, 65536)
    t       = tau - step - lead
    edge    = boost && !beyond
    tau    <= t >= 3 * 2^17 ? (edge ? 3 * 2^17 - 1 : t - 2^19)
            : t < -3 * 2^17 ? (edge ? -3 * 2^17 : t + 2^19) : t
    centre <= beyond && !track_lost ? 0
            : (tau << 16) >>> kc_shift                    [36]
    fsum   <= istep - centre                              [49]
              (0 while held, the kick at a slide)

``beyond`` is set when the ``acc`` held in the cycle lies outside the word's
range, that is when ``acc >>> 16`` is above 2^23 - 1 or below -2^23 (the
test that makes ``over`` below non-zero), and ``track_lost`` is the flag
held in the cycle (see Track loss). ``boost`` is the acquisition boost
flag held in the cycle (see Acquisition boost), and while ``edge`` is set
``tau`` stops at the edge of the window instead of wrapping. Beyond the
synthesizer range the Farrow
phase sweeps the window from wrap to wrap, and recentring it would only
integrate that sweep into ``acc``. After a drop the phase spends most of
its time on one side of mid-window, and recentring would wind ``acc`` 140 to
210 ppm past the line rate. When the rate came back inside the range, the
loop would then hold a standing Gardner error of several thousand, which
costs PM-16-QAM thousands of symbols. While ``track_lost`` is set the term
is kept, because the slide count at 4,500 ppm and N = 64 relies on it.

A wrap down (t at or above 3 * 2^17 with ``edge`` low) is an insert and a
wrap up (t below -3 * 2^17 with ``edge`` low) is a drop. A stop at the
edge (t outside the window with ``edge`` set) is not a wrap. The slip flag
and a stop flag are held beside ``tau``, and the preset write clears both. In a cycle in which
the slide flag (see Slides) is held and the loop is not held, ``fsum``
takes the kick ``+2^(40 - L2N)`` for a drop or ``-2^(40 - L2N)`` for an
insert instead of ``istep - centre``. In cycle b + 14 the
frequency integrator ``acc`` [41] (16 fraction bits below the word LSB)
takes ``acc <= sat_41(acc + fsum)``, and in cycle b + 15 the word register
takes ``word <= clip(2^23 + (acc >>> 16), 0, 2^24 - 1)``. The word resets
to 2^23.

The integrator has twice the range of the word. The part that the
synthesizer cannot take goes to the Farrow phase as a steady step per beat,
so the loop follows a symbol rate up to twice the synthesizer range, and
between the synthesizer range and twice that range it slips exactly once
per symbol of drift. The rate must get there slowly enough for the
integrator to follow (see Tracking limits). ``fstep`` is registered
every cycle from the ``acc`` held in that cycle, and as zero while the loop
is held:

.. code-block:: text

    e      = acc >>> 16                                   [25]
    over   = e > 2^23 - 1 ? e - (2^23 - 1) : e < -2^23 ? e + 2^23 : 0
    fstep <= (over << L2N) >>> 13                         [18]

A word LSB moves the sampling phase by 2N * 2^-32 sample per beat, which is
``N * 2^-13`` in units of ``tau``, so ``fstep`` is the phase step of the
excess ``over``. It reaches 2^(10 + L2N) at the end of the integrator
range (8192 at N = 8, 1953 ppm beyond the synthesizer). Without this path
the proportional step alone would have to follow the excess, and above
about 300 ppm at N = 8 the phase would slide through whole symbols without
a wrap, so the data would lose symbols that no slip reports.

The value of ``tau`` written at the end of cycle b + 13 is first used by
beat b + 12. The loop delay, from the beat that sees a phase to the
beat that sees its correction, is therefore 12 clocks, which is the package
constant ``TR_LOOP_DELAY``. ``lead`` is outside the clip, and a clip is
judged on ``pstep + fstep`` alone, as before, so the predictor never sets
``track_lost``.

Slips
-----

A wrap of ``tau`` moves the read position by exactly two samples, one
symbol, so the interpolated stream itself is continuous. The beat that
first uses a wrapped ``tau`` carries the slip at lane 0, and its index s is
that of lane 0. The directions are those of ctl:

* insert at s (tau reached +1.5 samples): lane 0 holds an inserted symbol,
  a repeat of the previous beat's last lane, and every later transmitted
  symbol leaves one index later. ``erase_o[0]`` is set on that beat.
* drop at s (tau went below -1.5 samples): one transmitted symbol is
  removed just before lane 0, so lane 0 holds the symbol that followed it
  and every later symbol leaves one index earlier.

The window is one sample wider than the two-sample wrap, which gives the
wraps a hysteresis of one sample. Because ``|step|`` is at most 2^16 and
``|lead|`` at most 2^15, an insert lands ``tau`` in [-2^17, -2^15) and a
drop in [2^15, 2^17), an eighth to half a sample on the near side of
mid-window. Another wrap needs more than a sample of travel, at least three
beats even at the largest step and lead, so noise on the phase near an edge
gives one slip per wrap and never an insert and a drop in quick
succession. A preset write is not a wrap. In the loop the lead is a few
thousand at most (see Synthesizer delay and predictor), and the wraps are
as far apart as they were without it.

``slip_o`` is ``{valid: 1, drop, lane: 0}`` in the cycle the slip beat is on
the outputs, and the status pulses ``slip_drop`` and ``slip_insert`` are
high in the same cycle. Slips, erasures and their pulses are suppressed
while ``valid_o`` is low.

Every output port of tr is driven from a flop. The slip report, the erase
mask and the pulses are formed a cycle ahead from the wrap and slide flags
of the next beat, and ``phase`` from that beat's ``tau``, so each is
registered in the cycle of its beat.

Slides
~~~~~~

When the loop cannot follow the symbol rate, the sampling phase moves
against the symbols without a wrap of ``tau``. Once it has moved half a
symbol the Gardner detector pulls it on towards the next symbol, so a
symbol is lost or repeated and the detector mean comes back to zero. We
catch this with the square-law timing vector of "A New Non-Data-Aided
Feedforward Symbol Timing Estimator Using Two Samples per Symbol" (Lee), the
same estimator as the preset, run on the output of tr. Its angle is the
sampling error modulo one symbol (zero on time, positive for late samples),
so a slide turns it once round the circle. The vector of output beat b is,
over every output sample o_j of the beat (j = 0 to 2N-1) and the last
sample o_{-1} of the beat before, both polarizations added:

.. code-block:: text

    Vr = (sum_{j=0}^{2N-1} (-1)^j (re_j^2 + im_j^2)) >>> L2N           [24]
    Vi = (sum_{j=0}^{2N-1} (-1)^j (re_j re_{j-1} + im_j im_{j-1})) >>> L2N
                                                                    [24]

As in the Gardner detector, o_{-1} is sample 2N-1 of the output beat held
in the cycle before, which is zero in the first cycle after reset or clear.
The j = 0 term is added with a positive sign, so every pair of neighbouring
output samples enters Vi once. Note that the sum of the preset starts at
j = 1. Such a sum has one more negative term than positive ones, which
biases Vi by about the power of one sample per beat. Against the 2N terms
of a beat that bias is small at N = 64, but at N = 8 it moves the circle of
the vector so far off the origin that a slide swings the vector back and
forth between sectors 3 and 0 instead of turning it round, and no slide is
found. In lock the biased vector also sits near the edge of sector 3 at
N = 8 and inside it at N = 4.

The products are held in cycle b + 7, the signed sums of each sample index
(both polarizations, re and im) in b + 8, and a 4-stage tree makes Vr and
Vi readable in cycle b + 12, beside E. At the end of that cycle the
averages take

.. code-block:: text

    Ar <= Ar + ((Vr - Ar) >>> S)                          [24]
    Ai <= Ai + ((Vi - Ai) >>> S)                          [24]

with ``S = max(9 - L2N, 0)`` (3 at N = 64, 6 at N = 8), about 512 symbols,
or zero if the loop is held in that cycle. The sector of the averages held
in a cycle is

.. code-block:: text

    sector = Ar > |Ai| ? 0 : -Ar > |Ai| ? 2 : Ai >= 0 ? 1 : 3

so sector 0 is on time, 1 late, 2 half a symbol off and 3 early. The
registers below follow it. Each is updated at the end of a cycle, and reset
and clear set it to the value in the second column. ``D`` and the confident
vector are defined below the table.

.. list-table::
   :header-rows: 1

   * - register
     - reset and clear
     - meaning and update
   * - ``previous``
     - 0
     - the sector of the cycle before, takes ``sector`` in every cycle
   * - ``side``
     - none
     - the side that the vector is passing from (none, 1 or 3), updated
       in the slide test below, and set to none by ``acquire_i`` and by a
       confident vector in sector 0 (below)
   * - ``armed``
     - 0
     - set in every cycle in which ``locked`` is high, cleared in a cycle
       with ``acquire_i`` high (the clear wins)
   * - ``settle`` [S + 2]
     - 0
     - the time since the averages last started from zero. It is cleared in
       every cycle in which the loop is held, and in every other cycle it
       counts up by one until it holds ``2^(S+2) - 1`` (255 at N = 8, 31 at
       N = 64), where it stays.
   * - ``on_time``
     - 0
     - set in every cycle in which ``armed`` is set, the loop is not held,
       ``settle`` holds ``2^(S+2) - 1`` and ``sector`` is 0, cleared in a
       cycle with ``acquire_i`` high (the clear wins)
   * - ``step`` [26]
     - 0
     - the step between the vectors of two consecutive beats, takes ``D``
       in every cycle
   * - ``spread`` [26]
     - 0
     - how far the vector of one beat strays from that of the beat
       before. It takes ``spread + ((step - spread) >>> (S + 2))`` in
       every cycle in which the loop is not held and is zeroed in a cycle
       in which the loop is held.

With V' and V'' the vectors readable one and two cycles before (zero where
that cycle lies before the last reset or clear), the step between beats is

.. code-block:: text

    D = |Vr' - Vr''| + |Vi' - Vi''|                            [26]

so ``spread`` takes the step of the vectors readable two and three cycles
before. The two registers keep the adders of the vector sums, the step and
the average apart, which the timing at N = 64 needs.

The vector held in a cycle is confident if ``track_lost`` is held in that
cycle or

.. code-block:: text

    64 * (|Ar| + |Ai|) >= c * spread

with c = 3, 4, 6, 8 and 11 at N = 4, 8, 16, 32 and 64.

At the end of every cycle in which ``armed`` and ``on_time`` are set, the
loop is not held, ``acquire_i`` is low and ``sector`` is 1 or 3:

* a slide is found if ``previous`` is 2 and ``side`` is the other one of 1
  and 3. It is a drop if ``sector`` is 3 (the samples came ever later) and
  an insert if it is 1.
* ``side`` takes ``sector`` if the vector is confident or a slide is found.
  Otherwise ``side`` keeps its value if it equals ``sector`` and is set to
  none if it does not.

At the end of every cycle in which ``armed`` and ``on_time`` are set, the
loop is not held, ``acquire_i`` is low, ``sector`` is 0 and the vector is
confident, ``side`` is set to none.

The slide flag (valid, drop) is registered from the slide test and so held in
the cycle after it, and is zero in every other cycle. The vector of beat b
is therefore tested in cycle b + 13 and its slide flag held in b + 14, the
cycle in which it kicks the integrator (see Loop).

The averages start from zero after every hold, and zero lies in sector 1,
so without ``on_time`` a pull-in from half a symbol off (sector 2 towards 3)
would look like a slide from 1 to 3 and report a slip before the link is up.
A real slide always leaves a locked loop from sector 0. Just after the
preset hold the averages are still small and noisy while ``locked`` can
already be high (see Lock time), and a vector that passes through sector 0
by chance could then give a false slide during pull-in at N = 8.
``on_time`` therefore waits for ``settle``, four time constants of the
average. The side rule gives the test a quarter of a symbol of hysteresis.
The vector has to pass from sector 1 through sector 2 into sector 3, which
is five eighths of a symbol from on time, and it must come back through 2
into 1 to count the other way. In lock the averaged vector stays in sector
0, and a slide moves it steadily round.

The confidence rule is there because the averages are noisy at the BER
threshold of the formats that work near 8 dB. At 7.8 dB and N = 8 the
vector of a single beat in lock has a standard deviation of about 2.3 times
its mean, in PM-2-PPM-QPSK and PM-QPSK alike (the empty slots of
PM-2-PPM-QPSK do not change it), so the averaged vector is 4,700 with a
standard deviation of 1,250. Every 10^5 beats or so it fades to a few
hundred while the loop and the sampling phase stand still. Its angle is
then pure noise, and when it wandered from sector 1 through 2 into 3 within
a few cycles, with ``side`` still left at 1 from some excursion long before,
a slide was found. The chain model with every use-case impairment found
such a false slide in 4 of 8 runs of 1.2 * 10^6 symbols of PM-2-PPM-QPSK at
7.8 dB and in 1 of 8 of PS-QPSK at 8.1 dB, and each one took the link down.
With the rule there were none in the same runs, in PM-QPSK at 7.8 dB, or in
any format at its threshold.

Consecutive beats are independent, so their differences carry the noise of
the single-beat vectors but hardly any of the turning of a slide, and
``spread / sqrt(2^(S+2))`` is about the noise of ``|Ar| + |Ai|`` in lock
and in a slide alike. The table of c puts the test at that level at every
N. A vector that fades cannot set a side, a weak visit to the other side
drops it, and a confident vector back in sector 0 clears the side left by
an earlier excursion. A real slide passes sector 1 well above the noise.
The quickest ones, at the onset of the steep ramps of ``track_ramp``, pass
it at three to five times the noise, and then the vector shrinks through
the origin as the phase turns within one span of the average. For that
reason the passage through sector 2 and the arrival in the other side need
no confidence. While ``track_lost`` is set every vector counts as
confident. A run of quick slides, where the average shrinks the turning
vector to near its noise (N = 64 beyond the synthesizer range, or the
open-loop stimulus of tr's unit testbench at 3,000 ppm), is therefore
counted as before once its first slide has been found. That first slide
can be missed when the vector is small from the start, which costs one
symbol at N = 8 in the unit stimulus.

A slide is reported on the outputs as a slip, in the same way as a wrap
(see Slips). The slide flag held in cycle c goes with the beat on the
outputs in cycle c, unless that beat carries a wrap. It then goes with the
next beat, which never carries a wrap because wraps are at least three
beats apart. The symbol that was lost or repeated left some beats earlier,
so the report is late by the delay and averaging of the detector. A slide
never masks lane 0 of the Gardner detector, because no lane of the
reporting beat spans it.

The kick is the frequency of one symbol per 256 beats. ``2^(40 - L2N)`` in
the integrator is ``2^(24 - L2N)`` word LSB, which moves the sampling phase
by 1/128 sample per beat at any N (61 ppm at N = 64, 488 ppm at N = 8).
A loop that slides has a detector mean near zero and its integrator barely
moves, so without the kick it would slide on long after the rate has
stopped changing. Each slide moves the frequency one step towards the rate,
so a ramp that the integrator cannot follow is followed by a slip every few
dozen beats, and the loop catches up as soon as the ramp stops.

Track loss
~~~~~~~~~~

``track_lost`` is high while the loop cannot follow the symbol rate. It is
set at the end of every cycle in which ``armed`` is set and a slide flag is
held, the Farrow step is clipped (``|pstep + fstep| > 65536`` from the
values held in that cycle, see Loop) or the integrator ``acc`` held in the
cycle is at either end of its range (``2^40 - 1`` or ``-2^40``). A counter
[6] is cleared at the same time. While ``track_lost`` is set and none of
these happens, the counter counts up by one per cycle, and ``track_lost``
is cleared at the end of the cycle in which the counter holds 63. So the
flag falls after 64 quiet cycles. ``acquire_i`` clears the flag and the
counter, and takes priority over setting them. While ``track_lost`` is set,
``locked`` is low (see Lock).

The clipped step and the integrator's end matter beyond twice the
synthesizer range. There the loop has no frequency left to follow with, so
the flag stays up between slides. At N = 8 and below the step never clips
there, and what is left of the rate falls to the proportional path alone,
which cannot hold it, so the phase slides on steadily. The detector reports
those slides, and the integrator's end keeps the flag up between them.

Feed-forward preset
-------------------

The preset uses the square-law estimator for two samples per symbol from
"A New Non-Data-Aided Feedforward Symbol Timing Estimator Using Two
Samples per Symbol" (Lee), with its weighting factor set to 1, which is
unbiased for any roll-off. It runs on the first P = min(2N, 32) input
samples s_j of each beat, both polarizations added:

.. code-block:: text

    Xr = sum_{j=0}^{P-1} (-1)^j (re_j^2 + im_j^2)
    Xi = sum_{j=1}^{P-1} (-1)^j (re_j re_{j-1} + im_j im_{j-1})

The products are registered in cycle b + 2 and summed by 4-stage trees, so
the per-beat Xr and Xi of beat b are readable in cycle b + 6. When
``acquire_i`` is high in cycle c, the two accumulators [32] are zeroed at
the end of c, and in each of the 32 cycles c + 1 to c + 32 they add the
per-beat values readable in that cycle. In cycle c + 33 the vectoring
CORDIC below starts on ``sat_22(acc >>> 9)`` and its angle z (``phase_t``,
arg(X) in 2^16 per turn) is ready in cycle c + 48. If ``preset_enable`` is
set in that cycle, ``tau`` is written at the end of it with

``tau = sign_extend_16(-z) << 3``

taking priority over the loop update and the lead of that cycle, and no
slip is flagged. The preset
lies in [-2^18, 2^18), inside the window. arg(X)/2pi is the lateness of the
input in symbols, so -z << 3 moves the read position by twice that in
samples. A new ``acquire_i`` restarts the window and drops an
angle still in the CORDIC.

While the preset is on its way the loop is held, because its integrator
would otherwise wind up on the error of a phase that is about to be
replaced. The hold lasts until the errors of the first beat read at the
preset phase come back, so the new phase is not moved by errors of the old
one. A hold flag is set at the end of a cycle c with ``acquire_i`` high and
``preset_enable`` set, and a counter [6] is loaded with 58 at the same
time. While the flag is set the counter counts down by one per cycle, and
the flag is cleared at the end of the cycle in which the counter holds 1,
so the flag is held in cycles c + 1 to c + 58. While the flag is set, the
``pstep``, ``istep``, ``fsum`` and ``fstep`` registered in that cycle are
zero, so ``acc`` stands still and ``tau`` moves only by the lead. ``avg``
and the lock logic keep running on valid beats.

The CORDIC takes one step per cycle, with 24-bit widths:

.. code-block:: text

    step 0:  xr < 0 ? (x, y, z) = (-xr, -xi, 32768) : (xr, xi, 0)
    step i = 1..14, k = i - 1:
        y < 0 ? (x - (y >>> k), y + (x >>> k), z - A_k)
              : (x + (y >>> k), y - (x >>> k), z + A_k)
    A = 8192 4836 2555 1297 651 326 163 81 41 20 10 5 3 1

z is kept modulo 2^16.

Acquisition boost
-----------------

Pull-in from the start offset of up to 50 ppm takes the loop at its
tracking gains about 12,000 to 30,000 symbols at N = 64, and on the way
the sampling error swings by more than 0.1 symbol. For the first 512
cycles after ``acquire_i`` we therefore double the proportional gain and
quadruple the integral gain. That doubles w_n and keeps zeta, so the
pull-in settles in about half the time, and at the end the loop drops to
its tracking gains with the frequency already found.

A boost flag is set at the end of every cycle c with ``acquire_i`` high,
whatever ``preset_enable`` says, and a counter [10] is loaded with 512 at
the same time. While the flag is set the counter counts down by one per
cycle, and the flag is cleared at the end of the cycle in which the counter
holds 1, so the flag is held in cycles c + 1 to c + 512. A new
``acquire_i`` restarts it. The flag is read in cycle b + 12 with the shifts.
The first 58 of those cycles fall into the preset hold, in which the steps
are zero anyway.

Pull-in at the window edge
~~~~~~~~~~~~~~~~~~~~~~~~~~

The sampling phase at the start is random, so the preset can put ``tau``
anywhere in +/-1 sample. The pull-in then moves ``tau`` on by the drift of
the input from the preset window to the end of the hold, by the drift
while the integrator takes up the rate, and by the phase of the words that
cdc holds. At 50 ppm and N = 64 that adds up to about 1.3 samples. From a
preset near one edge the pull-in can therefore reach the wrap, and the
wrap inserts or drops a symbol before the link is up. At N = 64, 68 of
1,000 acquisitions across +/-50 ppm did so (see the table below). A
frequency preset cannot
prevent it, because the block estimate is far too noisy to give the rate.
Over 16 beats at N = 64 and 9.3 dB the angle has a standard deviation near
0.1 symbol, while 50 ppm moves it by 0.05 symbol.

While the boost flag is set and the integrator is inside the synthesizer
range, ``tau`` therefore stops at the edge of the window (``edge`` in
Loop) and is never wrapped. The sampling phase then lags the symbols by
the travel that ``tau`` could not take, the larger detector error drives
the integrator past the rate, and once the words have caught up with the
phase ``tau`` leaves the edge and the pull-in ends as usual, later than
one that stays inside the window.

With ``tau`` at the edge the proportional path no longer moves the phase,
and the integrator alone closes the loop. At the boosted gain it then swung
the word to three or four times the rate. The phase of those words inside
cdc (see Synthesizer delay and predictor) held ``tau`` at the edge for a
hundred beats and more, and when they arrived the sampling phase slid
through a symbol in 3 of 1,000 acquisitions. The integral step therefore
falls back to its tracking gain in every cycle in which the stop flag is
held, which keeps the swing of the word small enough.

After the boost and beyond the synthesizer range the wrap is unchanged, so
the slips of a drift that the loop cannot follow are counted exactly as
before.

The table gives the acquisitions of the closed-loop models of fe, cdc and
tr over the testbench channel, with PM-QPSK at 9.3 dB, a carrier offset of
up to 0.06 of the symbol rate, a random sampling phase and a constant
symbol-rate offset drawn uniformly in +/-50 ppm for each run. Each run
starts from reset, acquires on tr's first valid beat and lasts 900 clocks
at N = 64 and 1,500 at N = 8. The distance is that of the track study (see
Tracking limits), from clock 120 on, so a run that stays within 1.5
symbols has every symbol counted. The largest distance before the change
at N = 64 is taken over 600 of its runs.

.. list-table::
   :header-rows: 1

   * - N
     - pull-in
     - runs
     - with a slip
     - largest distance (symbols)
   * - 64
     - wrap at the edge
     - 1,000
     - 68
     - 1.17
   * - 64
     - stop at the edge
     - 1,000
     - 0
     - 0.83
   * - 8
     - wrap at the edge
     - 200
     - 3
     - 2.79
   * - 8
     - stop at the edge
     - 200
     - 0
     - 1.03

Lock
----

``locked`` is set when ``|avg| < 4096`` has held for 32 consecutive
beats and cleared when ``|avg| >= 8192``, when ``acquire_i`` is high or
while ``track_lost`` is set. With the detector gain below, 4096 is about
0.06 sample of mean timing error. The counter [6] and the flag update at
the end of every cycle from the ``avg`` held in it (the ``avg`` of beat b
is held in cycle b + 13, and ``valid`` is the mark of beat b). ``lost`` is
the value that ``track_lost`` takes at the end of the same cycle, so
``locked`` is never high while ``track_lost`` is:

.. code-block:: text

    in_range = |avg| < 4096
    count  <= acquire_i || lost ? 0 : !valid ? count
            : in_range ? min(count + 1, 32) : 0
    locked <= acquire_i || lost ? 0 : !valid ? locked : |avg| >= 8192 ? 0
            : (in_range && count == 31) ? 1 : locked

After ``track_lost`` falls, ``locked`` rises by the same rule, at the
earliest 32 cycles later.

Hold through a loss of signal
-----------------------------

Without a signal the detector sees only the noise floor, but the recentring
term still feeds the Farrow phase into the integrator, and over an outage of
a thousand clocks that walks the synthesizer word by a hundred ppm and
more. While ``los_i`` is high in a cycle, the ``pstep``, ``istep``,
``fsum`` and ``fstep`` registered in that cycle are therefore zero, as in
the preset hold, and ``acc`` and the word stand still, while ``tau`` moves
only by the lead until the words written before the outage have arrived. In
short, the loop is held in every cycle c in which the preset hold flag is
set, ``los_i`` is high or beat c - 12 is invalid (see Valid beats). ``avg``
and the lock logic on valid beats, the boost counter and the preset keep
running. When the signal returns, ctl starts a new
acquisition, which presets ``tau`` and boosts the gains again from the word
the link had.

Settings
--------

.. list-table::
   :header-rows: 1

   * - field
     - reset
     - meaning
   * - ``kp_shift``
     - 2
     - proportional step, read in cycle b + 12, one less during the
       acquisition boost
   * - ``ki_shift``
     - 4 + L2N
     - integral step, read in cycle b + 12, two less during the
       acquisition boost
   * - ``kc_shift``
     - 3 + L2N
     - recentring step, read every cycle by ``centre``
   * - ``preset_enable``
     - 1
     - hold the loop and load the preset into ``tau``, read in the cycle of
       ``acquire_i`` for the hold and in the cycle the preset is ready for
       the load

Status
------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``locked``
     - lock flag, as above
   * - ``track_lost``
     - the loop cannot follow, see Track loss
   * - ``slip_drop``, ``slip_insert``
     - one-cycle pulses with the slip report, of a wrap or a slide
   * - ``timing_error``
     - ``sat_16(avg)``
   * - ``synth_word``
     - the word on ``synth_word_o``
   * - ``phase``
     - ``tau`` used by the beat on ``x_o``/``y_o`` (the value held in cycle
       b + 2 for beat b, delayed to cycle b + 6), 0 while ``valid_o`` is low

Sampling instant readout
------------------------

``phase`` says where the interpolator put the symbols of the beat on the
outputs, so a testbench that knows when the ADC took each sample can
measure the timing error of each readout against the channel's true
symbol timing. mon reads it as TR_PHASE together with the index S of lane
0 of that beat (TR_PHASE_INDEX).

Count ADC samples from sample 0 of the first block that fe takes after
reset (fe's beat 0). tr's first valid beat is cdc's output for fe's beats 0
and 1, and with the zero-dispersion table cdc delays the samples by N, so
that beat holds fe's samples N to 3N - 1. The valid beats after reset are
contiguous, so the beat with index S holds the samples from N + 2S on. Its
on-time sample for symbol S + k (output sample 2k) was interpolated at ADC
sample position

``p = N + 2 * (S + k) + (phase >>> 11) * 2^-7``

because the interpolator uses ``tau`` at 1/128 sample. This holds with the
lane skews at zero (a skew adds ``-skew/64`` in its lane). A table for a
dispersed link adds its own delay, which the testbench removes with the
other constant offsets. The
position is continuous across a slip, because a wrap changes ``phase`` by
exactly two samples and the symbol in each lane by one. The timing error of
that symbol is the ADC time at position p, interpolated between the true
times of the samples around it, minus the time of the symbol's ideal
sampling instant, in symbol periods. The testbench must remove any
constant offset of the channel pulse and filters.

For example, at N = 8 a read that returns TR_PHASE = -65536 and
TR_PHASE_INDEX = 80,000 says that symbol 80,000 was read at ADC position
160,007.75 and symbol 80,003 at 160,013.75. The readout is meaningful only
while tr's output is valid. After a soft restart tr takes the beats that
cdc still held as invalid, so the count starts again at the first beat of
the restarted fe, as after reset.

Lock time
~~~~~~~~~

mon also records, as TR_LOCK_INDEX, the index of the beat that left tr in
the first clock in which ``locked`` was high, which is the lock time in
symbols of the lock flag defined above. Note that the detector mean scales
with the signal power. While fe's AGC is still raising the signal after a
start, ``avg`` can stay inside the lock range whatever the phase, and
``locked`` can rise as early as 32 beats after ``acquire_i``, before the
preset has landed. The flag therefore does not mark the end of pull-in.
The lock time of the timing use case is measured from the sampling instant
readout instead, as the first TR_PHASE_INDEX after which the error of every
readout stays within its bound.

Synthesizer contract
--------------------

The word is unsigned, and 2^23 is the nominal rate of exactly two samples
per symbol. The ADC sample frequency is
``f_nominal * (1 + (word - 2^23) * 2^-32)``. A word that changes at a clock
edge applies to the samples of the fourth beat after that edge, so a word
written at the end of cycle t sets the rate of the ADC block presented in
cycle t + 4. That block passes fe and cdc and reaches tr's input in cycle
t + d, where d is the package function

``tr_synth_delay(N) = SYNTH_RESPONSE + fe_latency(N) + cdc_latency(N)``

with ``SYNTH_RESPONSE`` = 4. Let u(t) be the word written at the end of
cycle t. cdc's block advances by a whole beat but its zero-dispersion table
delays the samples by N, so beat b at tr's input holds the second half of
the ADC block set by u(b - d - 1) and the first half of the block set by
u(b - d). Beat b is thus the first beat that u(b - d) reaches, and the
phase of beat b against beat b - 1 moves mostly by u(b - d - 1), with
weights 1/8, 3/4 and 1/8 on u(b - d - 2), u(b - d - 1) and u(b - d). The
words at the centre of that weighting, u(b - d - 1), are the ones that the
predictor below takes off as they arrive. A table for a dispersed link
spreads the weights further, around the same centre.

.. list-table::
   :header-rows: 1

   * - N
     - ``cdc_latency(N)``
     - d
     - predictor window W
   * - 4
     - 16
     - 31
     - 17
   * - 8
     - 22
     - 37
     - 23
   * - 16
     - 24
     - 39
     - 25
   * - 32
     - 30
     - 45
     - 31
   * - 64
     - 32
     - 47
     - 33

Synthesizer delay and predictor
-------------------------------

Before cdc, the integral path took 30 clocks from a beat at tr's input to
the first beat sampled at the corrected rate: 15 inside tr from the beat to
the word (``word`` is written at the end of cycle b + 15), and 15 from the
word back to tr's input. cdc adds its latency and the half beat of its
sample delay to the second part, which at N = 64 makes 63 clocks. A Smith
predictor takes the added part out again. Every word moves the sampling phase of each beat sampled at it by
``G * (u - 2^23)`` (see Loop design), so tr knows the phase that the words
inside cdc will bring before their beats arrive. The predictor adds that
phase to ``tau`` as soon as a word enters cdc's share of the path, and takes
it off again beat by beat as the beats sampled at that word arrive. The
sampling phase on tr's output then follows the same recurrence as it did
before cdc.

The predictor covers the W = ``cdc_latency(N) + 1`` words written at the
ends of cycles b - d to b - 15 for beat b, which are the words that cdc
adds to the path. The newest 15 words are left to the loop, as before. For
every beat b:

.. code-block:: text

    S(b)    = sum over t = b - d .. b - 15 of (u(t) - 2^23)      [24 + ceil(log2(W))]
    P(b)    = (S(b) << L2N) >>> 13
    lead(b) = clip(P(b) - P(b - 1), -32768, 32768)               [17]

S is 30 bits wide at N = 64 (29 at N = 4 to 32) and can never overflow, so
it has no saturation. P is the phase in units of ``tau``, floored once, and
only its difference goes into ``tau``. Over any run of beats without a clip
the leads therefore add up to exactly P(last) - P(first), and no rounding
error builds up in ``tau``. ``lead(b)`` is held in cycle b + 1, so it enters the
``tau`` written at the end of that cycle, which is the ``tau`` that beat b
reads (see Loop). The words written before the last reset or clear count as
2^23, so S, P and lead start from zero.

A positive word makes the samples come earlier, which is the direction of a
falling ``tau``, so the lead is subtracted like the loop's step. A word
step of dw moves ``tau`` by about ``dw * N * 2^-13`` per beat during the
W beats in which the step is inside cdc, and then the step arrives in the
samples and the lead returns to zero.

The clip only acts when the word moves by more than ``2^(28 - L2N)`` LSB
within W clocks (2^22 at N = 64), which is beyond anything the loop does at
the reset settings. In the loop the lead stays near zero in lock. A full boosted integral step, or a slide's kick, moves it by a few
thousand at N = 64 and by far less at small N. What a clip cuts off is lost
to ``tau``, and the loop then takes it up as a phase error.

The predictor runs in every cycle, whether the loop is held or the beat is
valid, because it follows the words and not the data. It acts at a preset
and a slip as follows.

* A preset write replaces ``tau`` and drops the lead of that cycle. The
  predictor runs on. After reset the word stays at 2^23 until the preset
  hold ends, so every lead up to then is zero.
* A wrap is tested after the lead is subtracted, and a lead can complete
  a wrap like any step. The slip is flagged as usual. A slide's kick moves
  the word like any other integrator step, and the lead follows it.
* Reset and clear empty the word history to 2^23 and zero S, P and lead.
  After a clear the word also restarts at 2^23, but the first three blocks
  that the restarted fe takes were still set by the words written before
  the clear. The predictor counts those words as 2^23, and their phase
  reaches ``tau`` without a lead. That is three beats of the old rate, a
  few hundredths of a sample at 50 ppm, and the preset of the acquisition
  that follows the clear replaces ``tau`` anyway.

With the predictor, the word u(b + 15) written from beat b first moves the
phase of beat b + 30 through the lead, so the integral path sees 30 clocks
again. We could also lead the 15 clocks of the old path, down to the 3
clocks of the predictor's own pipeline, but the gains were chosen for 30
clocks, and 18 clocks would need new ones (see Loop design).

The price is paid in ``tau``, which now also holds the phase of the words
inside cdc. While the word follows a rate change, and in any ramp, the
Farrow travel grows by the factor ``1 + G * k_i * W / g_p``, that is
``1 + W / 128`` at the reset settings (1.26 at N = 64, 1.18 at N = 8). The
recentring term sees the extra offset like any other, and in a ramp
``tau`` settles at ``(r / k_c) * (1 + W / 128)``. In a ramp the
proportional path also holds a standing error of ``G * W * r / g_p``
samples, 4 * 10^-4 sample for the Doppler ramp at N = 64.

Loop design
-----------

We design the gains around the detector gain K, the mean E per sample of
timing error. For root-raised-cosine pulses at the AGC level (RMS 128 per
component) K is about 2^16 at roll-off 0.2, 2^15 at 0.1 and 2.3 * 2^16 at
0.5, both polarizations together. Per beat the proportional path corrects
``g_p = K * 2^-kp_shift / 2^18`` of the timing error, 1/16 at the reset
value. With the 12-clock loop delay this keeps about 45 degrees of phase
margin. One step less (1/8) leaves too little margin to track with, but it
is stable, and the acquisition boost uses it for its 512 cycles.

A word step of one LSB moves the sampling phase by ``G = 2N * 2^-32``
sample per beat, and the integral path adds ``k_i = K * 2^(8 - ki_shift)``
word LSB per beat and sample of error. The pair forms a type-2 loop with
``w_n^2 = G * k_i`` and ``2 * zeta * w_n = g_p``. The reset value
``ki_shift = 4 + L2N`` makes ``G * k_i = 2^-11`` at any N, so w_n is
1/45 per beat and zeta is 1.4. The integral path goes round the
synthesizer, the ADC, fe and cdc, and with the predictor it acts after 30
clocks, as it did before cdc (see Synthesizer delay and predictor). One
step more integral gain leaves too little margin for that delay. Settling
takes about 180 beats, which is 11,500 symbols at N = 64.

The table compares the loop at N = 64 with and without the predictor. The
figures are calculated from the linear model of the loop per beat (the
recurrences of Loop and of the predictor without rounding or clips, with
``g_p`` = 1/16, ``G * k_i`` = 2^-11 and ``k_c`` = 512, and each beat moved
by its centre word, u(b - 15) before cdc and u(b - d - 1) with it), not
measured. The
closed-loop peak is that of the transfer from detector noise to the timing
error. The last two columns are the response to a 50 ppm rate step with
no noise and no preset, as the largest overshoot of the error past zero and
the largest excursion of ``tau``, both in samples.

.. list-table::
   :header-rows: 1

   * - loop
     - integral path (clocks)
     - crossover (rad per beat)
     - phase margin (degrees)
     - closed-loop peak (dB)
     - overshoot
     - ``tau`` excursion
   * - before cdc
     - 30
     - 0.055
     - 48.7
     - 1.7
     - 0.017
     - 0.68
   * - cdc without predictor
     - 63
     - 0.064
     - 54.8
     - 3.3
     - 0.030
     - 0.82
   * - cdc with predictor
     - 30
     - 0.055
     - 48.6
     - 1.7
     - 0.024
     - 0.88
   * - cdc, predictor over all of d
     - 18
     - 0.060
     - 43.2
     - 2.9
     - 0.024
     - 0.92

Without the predictor the margin at the crossover looks larger, but the
longer integral path lags below the crossover, where it shows as the
higher peak and an overshoot nearly twice the old one. With the predictor
the crossover, margin and peak are those of the loop before cdc, because
the error follows the same recurrence. The only change is the term of
``tau`` that the recentring path feeds back into the word, a loop gain of
``k_c * G * W``, about 2^-11 per beat at N = 64. It is well below
the recentring pole (2^-9 per beat) and slows the last part of the
pull-in a little (the overshoot of 0.024 against 0.017 sample, both far
inside the lock bound). The predictor over all of d shortens the integral
path below the 30 clocks that the gains were chosen for, and the peak and
the margin both get worse.

Lock time and slips therefore stay as they were. The lock time is set by
w_n and zeta, which are unchanged, and a slide is a movement of the
output phase, whose recurrence is unchanged. A wrap depends on ``tau``,
whose excursions grow by ``1 + W / 128`` (see Synthesizer delay and
predictor). Applied to the runs below, the largest excursion after lock
(0.96 sample) becomes 1.2 sample, which still leaves 0.3 sample to the
wrap at 1.5. The lock time, the RMS error and the slips at N = 64 with cdc
in place are measured by ``make -f dv/dv.mk accept-timing``, which runs
outside CI, against the specification's limits: lock within 16,384
symbols, an RMS sampling error of at most 0.02 symbol and no slip in
10^6 symbols. On this version its three runs at 9.3 dB (seeds 1 to 3)
all locked from symbol 9,024 (the readouts come about 1,300 symbols
apart), with an RMS error of 0.0141, 0.0121 and 0.0154 symbol and no slip
in 10^6 symbols.

The Farrow travel is the problem at N = 64. While the integrator follows a
frequency change dw (in word LSB), the phase moves by ``(g_p / k_i) * dw``
samples, 2^-18 sample per LSB at N = 64, which is 0.82 sample for a 50 ppm
change (214,748 LSB) against a window of one and a half samples each way.
The recentring term adds ``k_c = 2^(18 - kc_shift)`` word LSB per beat and
sample of phase offset to the integrator, so in a ramp of r LSB per beat
the phase settles at ``r / k_c`` instead of drifting. The reset value
``kc_shift = 3 + L2N`` gives k_c = 512 at N = 64, so a ramp across
+/-50 ppm in 10^6 symbols (27 LSB per beat) holds the phase 0.05 sample off
centre. It adds a slow pole near ``k_c * g_p / k_i`` = 2^-9 per beat for
every N, far enough below w_n to leave the damping alone.

The table gives closed-loop results at N = 64 from the fixed-point
definition above as it stood before cdc, which matched the RTL beat for
beat, with a synthesizer that follows the contract. The signal is
root-raised-cosine PM-QPSK with roll-off 0.2, the fe latency is in the
sample path (cdc is not), and acquisition starts at beat 20. Each row
covers three runs (two in the last).

.. list-table::
   :header-rows: 1

   * - symbol-rate offset
     - noise per component
     - locked after (symbols)
     - Farrow phase after lock (sample)
     - slips after lock
   * - -50 to +50 ppm over 10^6 symbols
     - 8 LSB
     - 11,900 to 12,900
     - -0.53 to +0.93
     - 0
   * - +50 to -50 ppm over 2 * 10^5 symbols
     - 8 LSB
     - 12,200 to 14,000
     - -0.93 to +0.28
     - 0
   * - -50 to +50 ppm over 1.9 * 10^5 symbols
     - 41 LSB (Es/N0 near 10 dB)
     - 12,200 to 12,500
     - -0.83 to +0.96
     - 0

The largest excursions come from the pull-in of the start offset, and the
ramp itself holds the phase at ``r / k_c`` (0.27 sample in the faster
ramp). The RMS sampling error after lock is 0.007 to 0.013 symbol. The
runs used a wrap at one sample each way, and two of the eight slipped once
during pull-in, before ``locked`` was set. These runs all started near
mid-window. From a random sampling phase the preset can start ``tau``
anywhere in +/-1 sample, and the same travel then reaches the edge, which
is why the pull-in stops ``tau`` at the edge instead of wrapping (see
Pull-in at the window edge). After lock the excursions keep at least 0.54
sample of margin to the wrap. At N = 8 the same ramp stays within -0.06 to
+0.23 sample.

Tracking limits
~~~~~~~~~~~~~~~

At N = 64 the symbol rate must change slowly, and there are three reasons.
First, the proportional step is clipped at 2^16, a quarter of a sample per
beat. That is 15,625 ppm at N = 8, but at N = 64 a beat has 128 samples and
the clip is only 1,953 ppm, the synthesizer range. The proportional path
therefore cannot take up a rate error of that size at N = 64, and the
integrator has to carry the whole rate. At the end of the integrator range
``fstep`` alone reaches the clip, so at N = 64 no rate beyond 3,906 ppm can
be followed.

Second, the integrator moves by ``istep`` per beat, and ``istep`` is
bounded by the largest mean the detector gives, about 2^15 at half a sample
of error. With ``ki_shift = 4 + L2N`` that is 2^(19 - L2N) word LSB per
beat, or about ``122 / N^2`` ppm per symbol (0.03 at N = 64, 1.9 at N = 8).
The recentring term and the loop delay take their share, and in practice
the loop keeps up with about a fifth of this bound.

Third, in a ramp of r word LSB per beat the Farrow phase sits at
``(r / k_c) * (1 + W / 128)`` samples from mid-window (see Loop
design and Synthesizer delay and predictor). A ramp of 0.003 ppm per symbol
at N = 64 is about 820 LSB per beat, which puts the phase at 2.0 samples
(1.6 before cdc), outside the window, so it wraps while the word is still well
inside the synthesizer range. Those wraps are counted and marked like any
other slip, but they come long before the rate leaves the synthesizer
range.

A faster ramp than the integrator can follow, or a rate beyond twice the
synthesizer range, lets the sampling phase slide through whole symbols
without a wrap. The slide detector (see Slides) reports each of them as a
slip, raises ``track_lost`` and kicks the integrator towards the rate. Note
that the detector mean of a sliding phase averages out close to zero, so
a lock rule on ``avg`` alone would keep ``locked`` set.

The count of slides is exact as long as the averaged vector turns slowly
enough to pass through every sector. Its average spans about 512 symbols,
which at N = 64 is 8 beats, and the faster the slides come the more the
average shrinks the vector and the more noise turns it back. Beyond the
follow range the kicks cannot help, because the integrator is at its end,
so the slides come as fast as the rate demands (one per 26 beats at
4,500 ppm and N = 64).

The table lists closed-loop runs of the bit-exact models of fe and tr over
the channel of the testbench, made before cdc was placed in the chain, with PM-QPSK at roll-off 0.2 and seed 1
unless stated. The runs are made by the ``track-study`` target of
``dv/model/model.mk``. The symbol rate was moved from
0 ppm towards the target at the given ramp once the loop had locked, or
swept as a triangle across +/-50 ppm. The distance is that between the
symbols the channel sent into each beat leaving tr, less the drops plus
inserts of wraps and slides so far, and the symbols that left tr. It
includes the sampling phase within a symbol, so a run whose distance stays
within 1.5 symbols of its start has every symbol counted ("counted"), and
one that moves further has lost symbols without a report ("missed").

.. list-table::
   :header-rows: 1

   * - N
     - target (ppm)
     - ramp (ppm per symbol)
     - Es/N0 (dB)
     - drops and inserts
     - ``track_lost`` high (clocks)
     - distance (symbols)
     - result
   * - 64
     - 2,300
     - 0.05
     - 18
     - 62 and 0
     - 1,045
     - -0.53 to 1.12
     - counted
   * - 64
     - 2,300
     - 0.05
     - 12
     - 62 and 0
     - 1,045
     - -0.65 to 1.19
     - counted
   * - 64
     - 2,300
     - 0.05
     - 9.3
     - 62 and 0
     - 1,064
     - -0.12 to 3.17
     - missed
   * - 64
     - 4,500
     - 0.01
     - 18
     - 1,040 and 0
     - 8,369
     - -0.92 to 1.24
     - counted
   * - 64
     - 4,500
     - 0.01
     - 12
     - 1,039 and 0
     - 8,466
     - -0.94 to 3.19
     - missed
   * - 64
     - 4,500
     - 0.01
     - 9.3
     - 1,032 and 5
     - 8,537
     - -0.97 to 15.15
     - missed
   * - 64
     - 2,300
     - 0.0015
     - 18
     - 380 and 0
     - 0
     - -0.52 to 0.57
     - counted
   * - 64
     - +/-50, seeds 1, 2 and 3
     - 10^-4
     - 9.3
     - none in 10^6 symbols
     - 0
     - within 0.09
     - counted
   * - 16
     - 1,500
     - 0.8
     - 18
     - 5 and 0
     - 297
     - -0.23 to 0.84
     - counted
   * - 16
     - 4,500
     - 0.05
     - 18
     - 258 and 0
     - 5,323
     - -0.66 to 1.37
     - counted
   * - 16
     - +/-50
     - 10^-4
     - 9.3
     - none in 10^6 symbols
     - 0
     - within 0.23
     - counted
   * - 8
     - 2,300
     - 0.05
     - 18
     - 33 and 0
     - 0
     - -0.03 to 1.02
     - counted
   * - 8
     - 1,500
     - 3.2
     - 18
     - 2 and 0
     - 128
     - 0.00 to 1.23
     - counted
   * - 8
     - 4,500
     - 0.05
     - 18
     - 590 and 0
     - 27,043
     - -0.09 to 1.96
     - missed
   * - 8
     - +/-50
     - 10^-4
     - 9.3
     - none in 10^6 symbols
     - 0
     - within 0.34
     - counted
   * - 4
     - 1,500
     - 12.8
     - 18
     - 1 and 0
     - 64
     - 0.00 to 1.19
     - counted
   * - 4
     - 4,500
     - 0.05
     - 18
     - 187 and 0
     - 15,077
     - -0.17 to 1.13
     - counted
   * - 4
     - +/-50
     - 10^-4
     - 9.3
     - none in 10^6 symbols
     - 0
     - within 0.23
     - counted

At N = 64 every slide is counted at 18 dB, and on the ramp also at 12 dB.
Below that the vector is too noisy for slides as quick as these, and a few
are missed, while ``track_lost`` stays up as long as the loop cannot follow.
At N = 4, 8 and 16 every slide is counted at 18 dB. The N = 8 run at
4,500 ppm is marked missed because its distance peaks at 1.96 symbols.
Beyond twice the synthesizer range a slide comes every few hundred beats
there, and the distance grows while each waits for its report. The track
test at the top level, which ramps back, ends where it started.

At N = 8 the average spans 64 beats, which is long against the time
constants of the loop, counted in beats. It is still short enough, because
a loop that cannot follow at small N does not slip in quick steps but slides
steadily, and the vector turns round once
per slide at that pace. The first slides that are found kick the integrator
towards the rate, so a steep ramp inside the synthesizer range (3.2 ppm per
symbol to 1,500 ppm in the top-level test ``track_ramp`` at N = 8) costs a
few reported slides and sets ``track_lost``. The onset of such a ramp is
the weak point. Its first slide can be over within one span of the average,
before the averaged vector has left sector 0, and then it goes unreported.
The track study's channel has every slide of that ramp counted, but the
top-level ``track_ramp`` at N = 8 ends 2 symbols from where it started,
inside the test's slack of 3. Beyond twice the synthesizer range (4,500 ppm
above) the integrator sits at its end, so ``track_lost`` is up for as long
as the rate stays there, and the slides in that time are reported.

At N = 4 the proportional step alone holds about 3,900 ppm (the largest
detector mean, about 2^15, shifted by ``kp_shift`` is 2^-5 sample per beat),
twice the synthesizer range. A ramp inside the range is therefore followed
at N = 4 while the integrator catches up, at the cost of one slip at most,
a wrap or a slide depending on the phase at the onset. Only a slide sets
``track_lost`` there, so the ramp of ``track_ramp`` at N = 4 (12.8 ppm per
symbol to 1,500 ppm) need not lose the track.

A shorter average does not help, because it turns noise into false slides
in lock. With the vector summed from j = 1 and ``S = 3`` (8 beats at
N = 8), a run of the +/-50 ppm ramp at 9.3 dB found 291 false slides in
10^6 symbols. With the sum from j = 0, an average of half the span still
gave a few false slides in 10^6 symbols at N = 4, 8 and 16.

A ramp of at most ``6 / N^2`` ppm per symbol, capped at 0.05 for small N,
keeps the phase inside the window and the first slip beyond the synthesizer
range (0.0015 ppm per symbol at N = 64, where 2,300 ppm is reached after
about 24,000 clocks). At N = 8 and above such a forcing slips by wraps
alone and never sets ``track_lost``. The Doppler ramp of the loop design
above, 100 ppm in 10^6 symbols, is 10^-4 ppm per symbol and far below this
at every N.
