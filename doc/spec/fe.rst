Front end (tdr_fe)
==================

The front end takes the four 8-bit ADC lanes (XI, XQ, YI, YQ) and hands
timing recovery two streams of complex samples at a fixed power. Each real
lane first has its DC removed and its skew corrected by a short
interpolator. Each polarization is then made orthogonal by Gram-Schmidt
(Q loses its projection on I), and a separate gain on each real lane brings
the four components to the same mean power. Because the lanes are scaled
separately, the gains also do the normalization step of Gram-Schmidt. All
loops in the unit converge by small steps, and nothing is divided.

All arithmetic is two's complement. ``x >>> s`` is an arithmetic shift
right (a floor division by 2^s), ``sat_w(x)`` clips x to the signed range of
w bits and ``satu_w(x)`` to the unsigned range of w bits. L is log2(2N),
the number of bits the block of 2N samples adds to a sum.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``xi_i``, ``xq_i``, ``yi_i``, ``yq_i``
     - in
     - 2N ADC samples per lane (``adc_t``), sample 0 earliest
   * - ``cfg_pend_i``, ``cfg_load_i``
     - in
     - settings, copied into the active set when ``cfg_load_i`` is high
   * - ``clear_i``
     - in
     - soft restart, the unit continues as after reset but keeps the active
       settings. The port carries ``fe_clear_copies(N)`` (2N/8) copies of the
       same clear, one for each group of 8 samples, which must be equal.
   * - ``valid_o``
     - out
     - the beat on ``x_o``, ``y_o`` came from ADC input taken after the last
       reset or clear
   * - ``x_o``, ``y_o``
     - out
     - 2N complex samples (``smp_t``), re from the I lane and im from Q
   * - ``stat_o``
     - out
     - ``fe_stat_t``, see Status

Beats and timing
----------------

The unit has no valid input. It works on every clock, and beat b is the
sample block on the input ports in cycle b, counting the first cycle after
reset (or after the cycle in which ``clear_i`` is high) as cycle 0. Every
register resets to zero unless stated otherwise, so a model can start from
zero state and treat the blocks before beat 0 as all zero. Note that the
output of beat -1 (in cycle 10) already carries samples of beat 0 through
the skew interpolator, but it is marked not valid and stays out of the
output loops.
Beat b sits in pipeline stage k during cycle b + k, and it leaves on
``x_o``/``y_o`` in cycle b + 11, so ``fe_latency(N)`` is 11 at any N.

Valid mark
~~~~~~~~~~

``valid_o`` tells the units after fe which beats carry samples of the
ADC input rather than the zeros of a pipeline that was just reset or
cleared. It is low in cycles 0 to 10 and high from cycle 11 on, the cycle
in which beat 0 leaves, and it stays high until the next reset or clear.
Cycle 0 is counted as above, so a clear in cycle c drops ``valid_o`` from
cycle c + 1 to c + 11 and raises it again in cycle c + 12. The output in the
clear cycle itself is still marked valid. For example, with ``clear_i``
high in cycle 100 the beats in cycles 101 to 111 are marked not valid, and
the beat in cycle 112 carries beat 0 of the restarted unit.

The samples in a beat marked not valid are whatever the cleared pipeline
holds, and the mark does not change them. The mark travels on with the
output sums, and the AGC and Gram-Schmidt loops take only beats marked
valid (see Loops on valid beats). The DC estimate and the gains start from
their reset values, and the first valid beat still sees the zero tail of
beat -1 through the skew interpolator.

A load (``cfg_load_i`` high in cycle c) changes the active settings from
cycle c + 1 on. Each setting is read in one stage, given below, so the first
beat to see a load in cycle c is the beat in that stage in cycle c + 1.

Datapath
--------

In the stage list, s is a sample of one real lane, j its index in the
block (0 to 2N-1) and the bracketed widths are signed bit widths.

.. list-table::
   :header-rows: 1

   * - stage
     - operation
   * - 1
     - register the ADC block, ``a`` [8]
   * - 2
     - DC removal, ``v = (a << 2) - ((dc + 32) >>> 6)`` [11], with ``dc``
       the DC register of the lane in this cycle
   * - 3
     - hold, so that the next block is available for the interpolator taps
   * - 4
     - skew tap select, ``t_i = v[j + base + i - 1]`` for i = 0..3, using
       the active skew of this cycle
   * - 5
     - skew products ``p_i = t_i * w_i`` [27], weights registered from the
       active skew of the previous cycle (the same value as stage 4 used)
   * - 6
     - pair sums ``p_0 + p_1`` and ``p_2 + p_3``
   * - 7
     - ``r = sat_12((pair_0 + pair_1 + 8192) >>> 14)`` [12]
   * - 8
     - orthogonalization product ``m = c * r_I`` per polarization [28], with
       ``c`` the coefficient register of this cycle
   * - 9
     - ``I = r_I``, ``Q = sat_12(r_Q - ((m + 8192) >>> 14))`` [12]
   * - 10
     - gain products ``I * g_I`` and ``Q * g_Q`` [29], gains of this cycle
   * - 11
     - ``out = sat_10((product + 8192) >>> 14)``, the output register
       itself

The result of stage k is held in a register during cycle b + k, so it is
computed in cycle b + k - 1, and "this cycle" in the table means that
cycle. For example the DC register used by stage 2 is the one held in
cycle b + 1.

Stages 5, 8 and 10 read the skew weights, ``c`` and the gains from one
register per group of 8 samples, all loaded with the same value, so no single
register drives all 2N multipliers. The registers of each group take their
clear from that group's bit of ``clear_i``.

The DC-removed sample ``v`` carries two fraction bits (Q2, four times the
ADC scale). Stage 4 reaches up to 3 samples into the previous block and 4
into the next one, so the window ``v[-3]`` to ``v[2N+3]`` is built from
the last 3 samples of beat b - 1, the block of beat b and the first 4
samples of beat b + 1.

DC removal
----------

The DC register of a lane (``dc`` [18], Q8 in ADC LSB, reset 0) follows a
running mean of the block means. The 2N raw samples ``a`` of the beat in
stage 1 are summed by a pipelined adder tree whose sum is readable 4 cycles
later. In every cycle

``dc <= dc + ((mean - dc) >>> dc_shift)``, with ``mean = sum << (8 - L)``

where sum is the tree output of that cycle and ``dc_shift`` is the active
setting. The sum readable in cycle t belongs to beat t - 5. The register
written at the end of cycle t is first used by beat t in stage 2, so the DC
subtracted from beat b includes the block means of beats up to b - 5. For
N = 64 the mean is ``sum << 1``, and for N = 4 it is ``sum << 5``.

Skew correction
---------------

Each real lane has a skew setting (``skew_xi`` and so on), a signed
8-bit delay in units of 1/64 sample. A positive value delays the lane, so
output sample j is the input at position ``j - skew/64``. The range is -2
to +1.98 samples. With ``n = -skew`` (9 bits),
``base = n >>> 6`` (-2 to 2) and ``u = n & 63``, the interpolator
evaluates the cubic Lagrange polynomial through ``v[j + base - 1]`` to
``v[j + base + 2]`` at ``mu = u/64`` past ``v[j + base]``.

The weights come from a constant table of the Lagrange basis at the 64
values of u, in Q14. With U = 64 (and U = 128 for the Farrow table of tr,
which uses the same formula) and the numerators

.. code-block:: text

    n_0 = -u (u - U) (u - 2U)
    n_1 =  3 (u + U) (u - U) (u - 2U)
    n_2 = -3 (u + U) u (u - 2U)
    n_3 =  (u + U) u (u - U)

the weight is ``w_i = floor((n_i * 16384 + 3 U^3) / (6 U^3))``, a floor
toward minus infinity, which rounds half up. At u = 0 the weights are
(0, 16384, 0, 0). For example u = 32 gives (-1024, 9216, 9216, -1024).

Gram-Schmidt orthogonalization
------------------------------

Each polarization has a coefficient ``c`` [16] (Q14, reset 0). Stage 9
removes ``c`` times I from Q. The coefficient is trained on the output
samples. The products ``out_I * out_Q`` of the 2N samples of a
polarization are taken in the cycle the beat is on the output ports
(b + 11), registered (held in b + 12), and summed by a 4-stage tree after
that register, which makes the sum readable in cycle b + 16. At the end of
that cycle ``C = sum >>> L`` [20] is registered, and at the end of the next
cycle

``c <= sat_16(c + (C >>> 6))``.

So the correlation of the output beat b changes ``c`` at the end of cycle
b + 17, and the first beat to use that value in stage 8 is beat b + 11.
The update is skipped (``c`` keeps its value) when output beat b was
marked not valid.

AGC
---

Each real lane has a gain ``g`` [16 unsigned] in Q12 with reset value
4096 (a gain of 1.0, from Q2 input to output LSB). The output squares
``out^2`` of the 2N samples of a lane are taken on the output ports,
registered and summed by a 4-stage tree in the same cycles as the
correlation. At the end of cycle b + 16, ``err = agc_target - (sum >>> L)``
[20] is registered, and at the end of the next cycle (unless it is the cycle
of the gain preset below)

``g <= (!valid || (live && power < los_threshold)) ? g : satu_16(g + (err >>> agc_shift))``

where ``valid`` is the mark of output beat b, ``power`` the input power
register of the same cycle (see Loss of signal), ``los_threshold`` the
active setting, and ``live`` a flag that is cleared by reset and clear and
set at the end of the first cycle whose ``power`` is non-zero and at or
above the threshold. The gains therefore hold while the input is below the
loss-of-signal threshold once a signal has been seen, and a start is not
affected. Without the hold, an outage would wind them
up towards the maximum, and the first beats after it would be far too large
for eq, which then takes thousands of clocks to converge again. With it,
reacquisition starts from the gain of the live signal.

The timing is that of the coefficient, so the power of output beat b
updates the gains used by beat b + 9 in stage 10. The output settles at
``agc_target`` mean power per real component. The step per beat is about
``2 * agc_target / (g * 2^agc_shift)`` of the remaining error, so we keep
agc_shift at 9 or above to avoid ringing when the gain is small (a strong
input) against the loop delay of about 10 beats.

Loops on valid beats
~~~~~~~~~~~~~~~~~~~~

After reset or clear the output sums first see the zero beats of the
cleared pipeline. Their error is the whole of ``agc_target``, and at a
small ``agc_shift`` the gains would climb towards the maximum before the
first sample of the input reached the output. The output mark ``valid_o``
is therefore delayed with the sums. The mark held in cycle b + 17 is that
of output beat b, and the gain and coefficient updates at the end of that
cycle are skipped while it is low. With the output mark low in cycles 0 to
10, the first update comes at the end of cycle 17 from output beat 0, and
the gains and ``c`` keep their reset values until then. The mark register
is zero after reset and clear. The gain preset below still writes the
gains, whatever the mark says.

The DC estimate needs no such rule. The sums of the zero beats give a mean
of zero, which is the reset value of ``dc``, so they leave it where it is.

Gain preset
~~~~~~~~~~~

The AGC loop is slow on purpose, and from the reset gain of 1.0 a normal
input (ADC RMS 32) needs about a thousand beats to reach the target. tr's
detector gain scales with the signal power, so its loop would start with
about 1/16 of its design gain. We therefore preset the gains once, from the
measured input power, as soon as a signal is seen.

Let P be the cycle at whose end ``live`` is set, which is the first cycle
whose ``power`` is non-zero and at or above ``los_threshold``. The
``power`` register
held in each of the 16 cycles P + 1 to P + 16 is added to a sum ``psum``
[20 unsigned], which reset and clear set to zero. The preset gain is the
largest integer ``g0`` in [0, 65535] with

``psum * g0^2 <= agc_target * 2^28``

where ``agc_target`` is the active setting of cycle P + 16. Because the
output power is ``power * g^2 / 2^24``, g0 is the gain that puts the mean
output power per real component just at or below the target. At the end of
cycle P + 64 all four gains are written with g0, in place of that cycle's
AGC update and whatever the hold says. For example an ADC RMS of 32 gives
``power`` near 1024, ``psum`` near 16384 and g0 near 16384 (a gain of 4.0)
at the reset target.

The zero beats of a cleared pipeline give a ``power`` of exactly zero in
cycles 0 to 8, and an input without any signal gives zero as well. Neither
may start the preset, because a ``psum`` near zero gives the largest gain,
65535, which saturates the input once the signal arrives. A threshold of 0,
which can never be crossed, therefore only disables the loss-of-signal
flag. ``live`` and the preset still wait for the first non-zero ``power``.
For example, with ``los_threshold`` at 0 and the signal present at a
clear, P is cycle 9, the cycle that holds the power of beat 0.

The preset happens once after reset or clear, because ``live`` stays set
until then. A loss of signal and the return of the signal do not repeat it,
since the gains have held the value of the live signal. The AGC runs as
described above in every other cycle, including P + 1 to P + 63, and takes
the per-lane differences from the preset on.

The search is done one bit per three cycles (trial product, compare,
update), from bit 15 in cycles P + 17 to P + 19 down to bit 0 in cycles
P + 62 to P + 64. The trial product ``psum * (g + 2^k)^2`` for bit k and
the gain g found so far is the sum of three running terms, ``psum * g^2``,
``psum * g * 2^(k+1)`` and ``psum * 2^(2k)``, which are updated by shifts and
adds, so the search needs no multiplier.

Loss of signal
--------------

The input power is measured on the DC-removed samples ``v``. In the cycle
after stage 2 the squares ``v^2`` of all four lanes are registered (held in
b + 3), each lane is summed by a 4-stage tree after that register (readable
in b + 7), the four lane sums are added and registered, and in the next cycle

``power = satu_16(total >>> (L + 6))``

is registered. That is the mean power per real component per sample in ADC
LSB^2, and the value for beat b is held in cycle b + 9. In the following
cycle the hold counter ``count`` [16 unsigned] and the flag update:

.. code-block:: text

    below = power < los_threshold
    count <= below ? satu_16(count + 1) : 0
    los   <= below && (satu_16(count + 1) >= los_hold)

So ``los`` is set after ``los_hold`` consecutive beats below the threshold
(at once for a hold of 0 or 1) and is cleared by the first beat at or above
it.

Settings
--------

.. list-table::
   :header-rows: 1

   * - field
     - reset
     - stage that reads it
     - meaning
   * - ``dc_shift``
     - 8
     - DC update
     - time constant of the DC mean, 2^dc_shift beats
   * - ``skew_xi``, ``skew_xq``, ``skew_yi``, ``skew_yq``
     - 0
     - 4 (tap select) and the weight register
     - lane delay in 1/64 sample, positive delays the lane
   * - ``agc_target``
     - 16384
     - AGC error
     - output power per real component
   * - ``agc_shift``
     - 9
     - AGC gain update
     - AGC step
   * - ``los_threshold``
     - 16
     - loss of signal
     - input power threshold in ADC LSB^2
   * - ``los_hold``
     - 256
     - loss of signal
     - beats below the threshold before ``los`` is set

The active settings keep their value through ``clear_i``.

Status
------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``los``
     - loss of signal, a level
   * - ``power``
     - input power of the latest measured beat, ADC LSB^2
   * - ``gain_xi``, ``gain_xq``, ``gain_yi``, ``gain_yq``
     - the gain ``g`` of each real lane, Q12, as used in stage 10

All status fields are register outputs, and so is ``valid_o``. The gain
fields and the samples on ``x_o`` and ``y_o`` come from copies of the gain
and output registers, written in the same cycles. The registers themselves
drive the gain update and the power and correlation products, and the copies
keep that load off the ports.
