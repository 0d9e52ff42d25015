Adaptive equalizer (tdr_eq)
===========================

The equalizer is a 2x2 butterfly of four complex FIR filters with 9 taps at
half the symbol period. Each clock it takes 2N complex samples per
polarization from tr and gives N complex symbols per polarization. The taps
adapt by block delayed LMS on a few update lanes of every beat, using the
rule that the format and the acquisition state select. A singularity guard
rebuilds the y filters from the x filters when both outputs lock onto the
same source. A hold restarts the taps from one of three initial sets, which ctl
chooses.

Outputs are not swapped here. ``x_o`` is output 0 and ``y_o`` is output 1,
and pal maps them to the transmitted polarizations with the assignment bit.

All sums below are exact integer sums unless a rounding or a saturation is
named. ``>>>`` is an arithmetic (floor) shift, ``sat_W(v)`` clamps v to the
W-bit signed range, and ``M(t)`` is the content of a register during cycle
t, that is after the clock edge that ends cycle t-1. Cycle c is the clock in
which input beat c is on ``x_i``, and cycle 0 is the first clock after reset.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``x_i``, ``y_i``
     - 2N x smp_t
     - T/2 samples per polarization, sample 2k centred on symbol lane k
   * - ``erase_i``
     - N
     - erased symbol lanes, delayed to ``erase_o``
   * - ``side_i``
     - side_t
     - sideband, delayed to ``side_o``
   * - ``format_pend_i``, ``cfg_pend_i``, ``cfg_force_i``
     -
     - pending generation, switched by two generation trackers
   * - ``link_i``
     - link_cfg_t
     - link settings, of which eq uses the polarization delay D (``pol_delay``)
   * - ``pol_swap_i``
     - 1
     - polarization assignment (output 0 carries transmitted x when low)
   * - ``phase_x_i``, ``phase_y_i``, ``phase_valid_i``
     - U x phase_t
     - carrier phase returned from cpe for the update lanes
   * - ``snapshot_i``
     - 1
     - request for an atomic tap snapshot
   * - ``start_i``
     - eq_start_e
     - initial set of a hold (see Initial taps)
   * - ``x_o``, ``y_o``
     - N x sym_t
     - equalized symbols of output 0 and output 1
   * - ``taps_o``
     - tap_set_t
     - tap snapshot, held until the next one
   * - ``stat_o``
     - eq_stat_t
     - ``converged`` level, ``singular`` and ``snapshot_done`` pulses

D is ``link_i.pol_delay`` through one register, with values above 32 taken as
32, as in pal. The configuration (``eq_cfg_t``) comes with each generation.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``mu_shift``
     - 4
     - step size as a power of two, larger is slower
   * - ``block_log2``
     - 4
     - gradient block of 2^block_log2 cycles
   * - ``radius``
     - 16
     - CMA radius of PM-QPSK and PS-QPSK as ``|y|^2 / 4`` (32768), not used by the 16-QAM formats
   * - ``converge_threshold``
     - 16
     - ``stat.converged`` is high while the filtered modulus error is below it

Latency
-------

``eq_latency(N)`` is 7 clocks for every N. Input beat c leaves on ``x_o``,
``y_o``, ``erase_o`` and ``side_o`` in cycle c + 7. The sideband and the
erase mask are delayed unchanged, except for the beats that a clear drops
(see Reset and clear).

Filter
------

Tap format
~~~~~~~~~~

A tap is a complex pair of 16-bit signed integers (``TAP_W``) in Q2.13, so
8192 is 1.0 and the range is -4.0 to just under 4.0. The four filters are
indexed as in ``tap_set_t``.

.. list-table::
   :header-rows: 1

   * - index
     - filter
     - from input
     - to output
   * - 0
     - h_xx
     - x
     - output 0
   * - 1
     - h_xy
     - y
     - output 0
   * - 2
     - h_yx
     - x
     - output 1
   * - 3
     - h_yy
     - y
     - output 1

Each tap is kept in a 24-bit master register (per component), with 8 bits
below the filter tap. The filter tap is ``master >>> 8``, which is the top 16
bits. Snapshots show the filter taps.

Alignment
~~~~~~~~~

Let s_p(c, i) be sample i of input beat c in polarization p, extended across
beat boundaries so that s_p(c, -1) = s_p(c-1, 2N-1) and s_p(c, 2N) =
s_p(c+1, 0). The regressor of output lane k is::

    r_p(c, k)[j] = s_p(c, 2k + 4 - j),  j = 0 .. 8

so tap 4 multiplies the centred sample 2k, tap 0 the latest sample and tap 8
the earliest. Output lane k reaches 4 samples back into beat c-1 (k = 0) and
3 samples forward into beat c+1 (k = N-1).

The input registers are zero after reset. A clear in cycle c also zeroes
them at the edge that ends the cycle, in place of beat c, beat c-1 and the
last four samples of beat c-2. The outputs computed after that edge (beat
c-1 and later) therefore see those samples as zero, and beat c-1 comes out
as zero.

Products and sum
~~~~~~~~~~~~~~~~

For output 0 of beat c and lane k::

    A_0 = sum_j ( h_xx[j] * r_x[j] + h_xy[j] * r_y[j] )

and for output 1::

    A_1 = sum_j ( h_yx[j] * r_x[j] + h_yy[j] * r_y[j] )

with complex products written out as re = hr*sr - hi*si and im = hr*si +
hi*sr. These are 36 real products per output component, summed exactly (the
sum fits in 32 bits). The output component is::

    y = sat_12( (A + 4096) >>> 13 )

A centre tap of 2.0 (16384) therefore maps the fe scale (RMS 128 per
component) to the symbol scale (PM-QPSK at +/-256).

The taps that filter beat c are ``M(c+1) >>> 8``, the master taps in the
cycle after the beat arrived.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - c
     - beat c registered
   * - c+1
     - beat c+1 registered, beat c kept, once whole and once in a span per group of 4 lanes, tail of beat c-1 kept, master taps copied to one register per group of 4 lanes
   * - c+2
     - 72 real products per lane
   * - c+3
     - two adder levels, 36 to 9 terms per component
   * - c+4
     - two adder levels, 9 to 3 terms
   * - c+5
     - two adder levels, 3 to 1 term
   * - c+6
     - round and saturate
   * - c+7
     - symbols on ``x_o`` and ``y_o``

Initial taps
~~~~~~~~~~~~

The initial set puts a real, symmetric lowpass on the direct filters and
zero on the cross filters. Master h_xx[j] and h_yy[j] have the real parts
below and zero imaginary parts, and the taps of h_xy and h_yx are zero. Reset
loads this set, and so does every hold for which ``start_i`` is START_DIRECT
(see Hold).

.. list-table::
   :header-rows: 1

   * - tap j
     - master
     - filter tap
   * - 0 and 8
     - 165590
     - 646
   * - 1 and 7
     - -447541
     - -1749
   * - 2 and 6
     - -176316
     - -689
   * - 3 and 5
     - 1378849
     - 5386
   * - 4
     - 2353137
     - 9191

These are the nine taps at half the symbol period that best filter the line
pulse (raised cosine, roll-off 0.2) in white noise near 17 dB, scaled to a DC
gain of 2.0, which maps the fe scale to the symbol scale like a centre tap of
2.0. We start from them rather than from a centre spike because the part of
the taps that shapes the noise between 0.6 and 1.0 Rs is driven by the noise
alone. On a link without polarization mixing the taps hardly leave their
start, and from a spike the out-of-band noise then costs about 0.8 dB in
PM-16-QAM.

The two other sets put the same lowpass, divided by sqrt(2), through a
polarization rotation of 45 degrees. Their master taps are given by R[j]
below, and the direct filters are the same in both.

.. list-table::
   :header-rows: 1

   * - ``start_i``
     - output 0 starts as
     - output 1 starts as
     - h_xx[j], h_yy[j]
     - h_xy[j]
     - h_yx[j]
   * - START_DIRECT
     - x
     - y
     - the first set
     - 0
     - 0
   * - START_LINEAR
     - (x + y)/sqrt(2)
     - (y - x)/sqrt(2)
     - R[j]
     - R[j]
     - -R[j]
   * - START_CIRCULAR
     - (x + jy)/sqrt(2)
     - (y + jx)/sqrt(2)
     - R[j]
     - jR[j]
     - jR[j]

``eq_start_e`` is a 2-bit code, START_DIRECT (0), START_LINEAR (1) and
START_CIRCULAR (2). R[j] is real, so for example master h_xy[j] of
START_CIRCULAR has a zero real part and the imaginary part R[j].

.. list-table::
   :header-rows: 1

   * - tap j
     - R[j] (master)
     - filter tap of R[j]
     - filter tap of -R[j]
   * - 0 and 8
     - 117090
     - 457
     - -458
   * - 1 and 7
     - -316459
     - -1237
     - 1236
   * - 2 and 6
     - -124674
     - -488
     - 487
   * - 3 and 5
     - 974993
     - 3808
     - -3809
   * - 4
     - 1663919
     - 6499
     - -6500

R[j] is the master value of the first set times 1/sqrt(2), rounded to the
nearest integer. All three sets are unitary up to the lowpass and have the
same centre determinant. ctl asks for the rotated sets when it restarts an
acquisition that has not come up, because a channel near a 45-degree
rotation puts the first set on an equal mix of both polarizations, and the
16-QAM rules can settle from there on a solution that mixes the outputs
(Control unit, Acquisition escape). Such a channel differs from the inverse
of START_LINEAR or of START_CIRCULAR by at most 45 degrees on the Poincare
sphere, whatever its phases. For example, a rotation by 45 degrees with a
relative phase of 0 or 180 degrees between the polarizations looks from
START_LINEAR like no rotation or a plain swap, and one with a relative phase
of 90 degrees does so from START_CIRCULAR.

Adaptation
----------

Update lanes and history
~~~~~~~~~~~~~~~~~~~~~~~~

Adaptation uses U = ``eq_update_lanes(N)`` lanes of every beat (2 for N below
16, else 4). Update lane u is output lane k_u = u*N/U, so lanes 0 and 4 at N
= 8, lanes 0, 16, 32 and 48 at N = 64.

In cycle c+7, when beat c leaves, one history row is written. For each update
lane the row holds both regressors r_x and r_y, both outputs, the rule, the
CMA radius and a 16-QAM bit chosen for each output, and a flag that is set when
``side_i.valid`` was high and ``erase_i[k_u]`` was low for beat c. For the
PM-2-PPM-QPSK rules it also holds, per output, the neighbours of the update
lane (see Pair rules) and the lane's pair bit, and once per row the count
bit of the pair phase correction. For PS-CMA it holds the lead fields (see
PS-CMA of PS-QPSK).

The row comes back out of the history in cycle h = c + 7 + RB, with RB =
``return_delay(N)`` from the package. This is the cycle in which cpe returns
the carrier phase of the same beat, and the decision-directed errors are
formed from the row and the phase together. The delay is defined by cpe
(*Carrier phase estimator*, Phase return) and is always even. The even value
lets the history use two one-port RAMs. Even rows go to one bank and odd rows
to the other, and in each clock one bank is written while the other is read.

Return contract with cpe
~~~~~~~~~~~~~~~~~~~~~~~~

In cycle t, ``phase_x_i[u]`` must hold the total carrier phase (foe ramp plus
cpe estimate) of the transmitted x symbol that left eq in lane k_u of the
beat that left in cycle t - RB, and ``phase_y_i[u]`` the same for the
transmitted y symbol. Each phase is taken at the position of its symbol at
the pal output, which is why RB includes ceil(32/N) beats for the largest
delay D = 32. ``phase_valid_i`` is high when the phases belong to a valid
beat. For a PS-QPSK lane cpe returns in ``phase_x_i[u]`` the phase of
transmitted x at the pal position of the aligned y symbol instead (*Carrier
phase estimator*, Phase return), which only PS-CMA reads.

We map the phases to our outputs with ``pol_swap_i`` as it is in cycle h.
Output 0 takes ``phase_x_i[u]`` when it is low and ``phase_y_i[u]`` when it
is high, and output 1 takes the other one. Call the result phi_0 and phi_1.

Rule selection
~~~~~~~~~~~~~~

Each output has its own generation. Output 0 switches at
``side_i.commit_x`` when ``pol_swap_i`` is low and at ``side_i.commit_y``
when it is high. Output 1 switches at the other mark. In the commit beat,
update lanes at or above the mark use the pending format and configuration,
and a force loads them at once (as ``tdr_gen_track``). For each update lane
and output the rule is chosen from the lane's format and ``side_i.acq`` of
the beat.

.. list-table::
   :header-rows: 1

   * - format
     - ACQ_EQUALIZE
     - ACQ_CARRIER
     - ACQ_SEARCH, ACQ_UP
   * - PM-QPSK
     - CMA
     - CMA
     - CMA
   * - PS-QPSK
     - CMA
     - CMA
     - PSCMA (modified CMA)
   * - PM-16-QAM, 128-SP-QAM
     - CMA
     - RDE (radius-directed)
     - DD (decision-directed)
   * - PM-2-PPM-QPSK
     - PAIR (slot-pair energy)
     - POWER (power decision)
     - POWER

The states ACQ_RESET and ACQ_TIMING hold the taps (see Hold) whatever the
format. The rule then chosen is the one of ACQ_SEARCH for the 16-QAM formats,
PAIR for PM-2-PPM-QPSK, PSCMA for PS-QPSK and CMA for PM-QPSK. It matters only
to the convergence filter and the pair phase count, which both ignore these
beats.
A format code outside the five gives the rule ``none``, a zero error, so the
taps are frozen.

``mu_shift``, ``block_log2`` and ``converge_threshold`` are taken, in the
cycle where they are used, from output 0's generation for the last lane of
the beat at the input in that cycle. That is the pending configuration when
the beat carries output 0's commit mark or a force comes, and the active one
otherwise.

Error
~~~~~

In cycle h, for every update lane and output, from the stored output y
(12-bit components)::

    m = (y_re^2 + y_im^2) >>> 2

For CMA (and for none) the target T is the CMA radius of the lane's format,
which is ``radius`` for PM-QPSK and PS-QPSK and the fixed value 43254 for
PM-16-QAM and 128-SP-QAM. For RDE and DD it is the nearest ring of the 16-QAM
constellation at the symbol scale.

.. list-table::
   :header-rows: 1

   * - condition
     - T
   * - m < 19661
     - 6554
   * - 19661 <= m < 45875
     - 32768
   * - m >= 45875
     - 58982

Then::

    d = sat_16(T - m)

    e = ( (y_re * d) >>> 12, (y_im * d) >>> 12 )

so e is ``y * (R - |y|^2)`` scaled by 2^-14, with the radius expressed as
``|y|^2 / 4``. The PM-QPSK radius is 2*256^2 / 4 = 32768. For CMA on PM-16-QAM
the radius for the dispersion constant ``E|y|^4 / E|y|^2 = 1.32 * 131072`` is
43254. The rings above are 2 b^2, 10 b^2 and 18 b^2 over 4, with b =
256/sqrt(5).

The 16-QAM radius is fixed in the unit because the generation usually keeps
the PM-QPSK value when software changes only the format. With 32768, CMA
settles at 0.87 of the 16-QAM amplitude (mean power 0.76), where the outer
ring falls into the middle ring's region. RDE in ACQ_CARRIER then holds the
gain there instead of correcting it, and cpe never locks.

For DD the error is formed in the carrier frame and rotated back. With
rot(v, p) the arithmetic of ``tdr_rotate`` (multiplication by exp(-j*p) with
its table, rounding and saturation)::

    z = rot(y, phi_o)

    q = ( sat_12(L(z_re) - z_re), sat_12(L(z_im) - z_im) )

    e = 16 * rot(q, (2^16 - phi_o) mod 2^16)

where L(v) is 343 for v >= 229, 114 for 0 <= v < 229, -114 for -229 < v < 0
and -343 for v <= -229 (the levels b and 3b rounded, and the threshold 2b).
The factor 16 gives about the same loop gain as CMA near the constellation.
The DD error uses phi_0 or phi_1 and ``phase_valid_i`` of cycle h.

e is zero when the lane flag is clear, the rule is none, or the rule is DD
and ``phase_valid_i`` was low in cycle h.

Pair rules of PM-2-PPM-QPSK
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In PM-2-PPM-QPSK each polarization powers one slot of every slot
pair, at ``|y|^2 = 262144`` on the symbol scale, and leaves the other empty. A
single slot is then either empty or a QPSK point of twice the power, which has
the kurtosis of a Gaussian, so the CMA cost is flat and CMA cannot acquire.
The energy of a whole pair is constant, though, and that is what we acquire
on. Once the pair is known, a power decision (which slot of the pair carries
the symbol) gives each slot a radius of its own, as the PPM detection of
Practical Detection Schemes for Power Efficient Modulation Formats (sections
3.1 and 3.3) does with its partial decisions.

Each row keeps, for update lane k = k_u and output o, the symbols
``y = out_o[k]``, ``next = out_o[k+1]`` of the same beat and ``prev``, which
is ``out_o[k-1]`` of the same beat, or for k = 0 lane N-1 of the beat that
left eq in the cycle before. That beat may be invalid, but when it entered at
or before the last clear, or before beat 0, prev is 0. The pair
bit ``first_o`` says that lane k is the first slot of a pair in output o
under the followed pair phase (see Pair phase below). Then, with
``P(v) = v_re^2 + v_im^2`` exact::

    partner = first_o ? next : prev       (followed pair phase)
    other   = first_o ? prev : next       (the other pair phase)

    d_f = sat_16(32768 - ((P(y) + P(partner)) >> 3))
    d_o = sat_16(32768 - ((P(y) + P(other)) >> 3))

so d is the pair energy error, with the energy expressed as ``E / 8`` like
the PM-QPSK modulus. The PAIR rule takes d = d_f. The POWER rule decides that
y carries the pair's symbol when ``P(y) >= P(partner)`` and takes::

    d = sat_16(T - (P(y) >> 3)),  T = 32768 if y is powered, else 0

For both rules::

    e = ( sat_16((y_re * d) >>> 11), sat_16((y_im * d) >>> 11) )

The shift is one less than for CMA because the energy is scaled by 1/8 rather
than 1/4. Only the saturation at y = -2048 and d = -32768 ever acts. e is zero
when the lane flag is clear. Neither rule uses the carrier phase.

Pair phase
~~~~~~~~~~

eq keeps one pair phase bit p for the transmitted x polarization at its
input. Lane k of an input beat is a first slot of transmitted x when k + p(k)
is even, where p(k) is the phase that applies to lane k. Transmitted y was
sent D symbols later, so its phase is p XOR D0, where D0 is the low bit of
D. The outputs take the phases through the assignment of the input cycle::

    p_0 = p XOR (pol_swap_i AND D0)
    p_1 = p XOR (NOT pol_swap_i AND D0)

and for update lane k_u (always an even lane), ``first_o = NOT p_o(k_u)``.

Within the input beat of cycle c the phase follows the marks of that beat.
Let p_q be the held phase, or 0 when ``cfg_force_i`` is high. With
``side_i.commit_x`` at lane m and ``side_i.slip`` at lane s (each counted
when its valid bit is set, whatever ``side_i.valid`` is)::

    p(k) = m[0]      when the commit is at m <= k, because the commit lane
                     is a first slot
         = p_q       otherwise
    p(k) = p(k) XOR 1  when the slip is at s <= k, unless the commit is at
                     m with s < m <= k

A commit loads the phase whatever the new format is, and the slip toggles it
because tr inserted or dropped one symbol in both polarizations. The held
phase at the edge that ends cycle c becomes ``p(N-1) XOR t``, where t is the
toggle of the correction below. A clear in cycle c loads 0 instead, and reset
loads 0.

The correction compares the pair energy costs of the two phases. For the row
returned in cycle h::

    C_f = sum over update lanes u and outputs o of |d_f|
    C_o = sum over update lanes u and outputs o of |d_o|

under every rule, including the lanes whose flag is clear. The row counts
when its count bit is set and its beat entered after the last clear and after
the last toggle, with reset counting as a clear in cycle 0. A clear in cycle
c0, or a toggle at the edge that ends cycle c0, makes beat c0+1 the first one
that can count. Without the rule for the toggle, the rows still in the
history, written with the old phase, would find the new phase cheaper and
toggle it straight back.

The count bit of beat c is set when all of the following hold in cycle c:

* ``side_i.valid`` is high and no update lane is erased.
* Both outputs of every update lane have the rule PAIR or POWER.
* ``side_i.acq`` is neither ACQ_RESET nor ACQ_TIMING.
* The beat carries none of the marks ``commit_x``, ``commit_y`` and ``slip``.
* ``cfg_force_i`` and ``clear_i`` are low.

A 4-bit run counter R is updated at the edge that ends cycle h+6 for a row
that counts. It is incremented when C_o < C_f, cleared when C_o > C_f and
kept when they are equal. When the increment would reach 16 (``PAIR_RUN``), R
is cleared instead and t = 1. The held phase then toggles at that edge, and
input beat h+7 is the first one that uses it (and the first one that can
count). Rows already in the history keep the phase they were written with.
Reset and a clear clear R, at the same edges as the phase.

With the right phase and a converged equalizer C_f holds the noise only, while
a pair that straddles two slot pairs has energy 0 or 2 times the target half
of the time, so a wrong phase is left after 16 rows. During acquisition the
two costs are close and the phase may toggle. This is intended, because PAIR
then follows whichever phase has the lower cost.

PS-CMA of PS-QPSK
~~~~~~~~~~~~~~~~~

The transmitter sends PS-QPSK as the 8-SP-QAM point set with y delayed by D
symbols, so the two streams we see have PM-QPSK statistics, and plain CMA
acquires them (ACQ_EQUALIZE and ACQ_CARRIER). Once the carrier is up we
adapt on the aligned 4D pair instead, with the modified CMA for PS-QPSK of
Practical Detection Schemes for Power Efficient Modulation Formats (section
3.1). In the polarization-switched basis of the pair one polarization carries
the symbol, at twice the power, and the other is empty. The cost::

    J = (|u|^2 + |v|^2 - 2R)^2 + 2 |u|^2 |v|^2

is zero on every PS-QPSK point, and its gradient gives each basis component
the error ``u (2R - |u|^2 - 2|v|^2)``, which pushes the weaker component to
zero and the stronger one to the pair energy.

Output l = ``pol_swap_i`` carries transmitted x, which leads, and output
1 - l carries y. The 4D pair of update lane k_u of beat c, at position
m = N*c + k_u, is ``(a, b)`` with b the symbol of output 1 - l at m and a the
symbol of output l at m - D. Write q = m - D = N*c' + k' with 0 <= k' < N,
so c' is up to ceil(32/N) beats before c. For every update lane and every
format the row holds these lead fields:

.. list-table::
   :header-rows: 1

   * - field
     - content
   * - lead bit
     - l, that is ``pol_swap_i`` in cycle c
   * - lead regressors
     - r_x(c', k') and r_y(c', k') as defined under Alignment
   * - lead symbol
     - the symbol of output l in lane k' of beat c'

The lead fields are exact while D and ``pol_swap_i`` have held their values
for the ceil(32/N) + 8 cycles before the row is written. D changes only while
the link is down, and the assignment changes rarely, so only rows next to such
a change can differ. The lead regressors follow Alignment with the samples
that a reset or a clear zeroes, except that after a clear in cycle c0 the lead
regressors of every beat before c0 are zero. A lead symbol of a beat that
entered at or before the last clear, or before beat 0, is 0.

The relative phase psi of the aligned pair comes from cpe. In PS-QPSK cpe
returns both phases of a row at the pal position m - D of its aligned pair,
so their difference is psi there, up to the quarter turn that cpe's joint
lock applies to y later. Because the phases arrive in the same cycle as the
row, we apply the psi of the row two cycles earlier, which leaves time for
its table lookup. psi moves with the carrier offset times D and the laser
phase drift over D symbols, far too slowly for two rows to matter::

    psi(h) = (phase_y_i - phase_x_i) mod 2^16 in cycle h - 2 (update lane u),
             or 0 when phase_valid_i was low in cycle h - 2

Let c and s be the coefficients of psi in the rotator (*Rotator*, c(k) and
s(k) with k = psi[15:6]). In cycle h, for an output o with the rule PSCMA, b is
turned by -psi (as ``rot(b, psi)`` without its rounding) and a by +psi::

    B_re = b_re*c + b_im*s          A_re = a_re*c - a_im*s
    B_im = b_im*c - b_re*s          A_im = a_im*c + a_re*s

psi is known only up to a quarter turn, so we form the basis on two
hypotheses, psi itself (q = 0) and psi plus a quarter turn (q = 1), and keep
the one that fits the row better. A quarter turn more multiplies B by -j and
A by +j, which only swaps and negates the parts. Each component is added to
a or b with one rounding::

    u0_re  = (16384*a_re + B_re + 8192) >>> 14
    u0_im  = (16384*a_im + B_im + 8192) >>> 14
    v0_re  = (16384*a_re - B_re + 8192) >>> 14
    v0_im  = (16384*a_im - B_im + 8192) >>> 14
    ub0_re = (16384*b_re + A_re + 8192) >>> 14
    ub0_im = (16384*b_im + A_im + 8192) >>> 14
    vb0_re = (A_re - 16384*b_re + 8192) >>> 14
    vb0_im = (A_im - 16384*b_im + 8192) >>> 14

    u1_re  = (16384*a_re + B_im + 8192) >>> 14
    u1_im  = (16384*a_im - B_re + 8192) >>> 14
    v1_re  = (16384*a_re - B_im + 8192) >>> 14
    v1_im  = (16384*a_im + B_re + 8192) >>> 14
    ub1_re = (16384*b_re - A_im + 8192) >>> 14
    ub1_im = (16384*b_im + A_re + 8192) >>> 14
    vb1_re = (-A_im - 16384*b_re + 8192) >>> 14
    vb1_im = (A_re - 16384*b_im + 8192) >>> 14

All sums are exact and every result fits in 14 bits. u and v are the
basis components scaled by sqrt(2) in the frame of a, and ub and vb the same
components turned into the frame of b (ub = u * exp(j*psi) before rounding).
For each hypothesis::

    mu_q = (u_q_re^2 + u_q_im^2) >> 4
    mv_q = (v_q_re^2 + v_q_im^2) >> 4

The row takes q = 1 when ``min(mu1, mv1) < min(mu0, mv0)`` and q = 0
otherwise, that is the hypothesis whose weaker component is weaker. With u,
v, ub, vb, mu and mv those of the chosen hypothesis::

    d_u = sat_16(32768 - mu - 2*mv)
    d_v = sat_16(32768 - mv - 2*mu)

so the energy target is ``|u|^2 / 16 = 32768`` for a PM-QPSK point in one
polarization, and::

    o = l:      e = sat_16((u * d_u + v * d_v) >>> 12)
    o = 1 - l:  e = sat_16((ub * d_u - vb * d_v) >>> 12)

per component (u * d_u is a complex times a real number). The error of
output 1 - l is thus already turned back into that output's frame. The
gradient of output l's filters uses the lead regressors, and that of output
1 - l the regressors of the row as for every other rule. e is zero when the
lane flag is clear.

For example, a noiseless pair with b = a on the right psi gives u0 = 2a and
v0 = 0, while the hypothesis a quarter turn away gives u1 and v1 of equal
size (a times 1 -/+ j), so the row takes q = 0. A half turn of psi only swaps
u and v, which the cost does not see, so two hypotheses cover all four
quarter turns.

The choice is needed because the taps cannot take up a wrong quarter turn.
cpe's fourth-power estimate of y follows every turn that the taps give output
1 - l except a whole quarter turn, so psi moves with the taps and the
mismatch stays. With psi a quarter turn off and no choice, every point has
``|u| = |v|``, and the cost is stationary where ``mu = mv = 32768/3``. The
equalizer then settles at 0.82 of the right amplitude. PS-QPSK decisions do
not see the gain, but a switch to PM-16-QAM then starts with the outer ring
inside cpe's middle-ring band, and the frame after the switch is lost.

Where psi is 0 (no phase returned yet), c = 16383 and s = 0, so u is a + b
within one unit. The taps of output 1 - l then have to turn that output by the
relative phase themselves, which they follow only as fast as the step size
allows.

Gradient
~~~~~~~~

For filter f with output o(f) and input p(f), and tap j (r_p is the lead
regressor for output l under PSCMA, see above)::

    g_f[j] = e_o * conj(r_p[j])
    re = e_re * r_re + e_im * r_im
    im = e_im * r_re - e_re * r_im

The beat gradient G_f[j] is the exact sum of g_f[j] over the U update lanes.

Block accumulation
~~~~~~~~~~~~~~~~~~

The beat gradient of beat c reaches the accumulator in cycle a = c + RB + 18
(h + 11). The DD path takes two rotations and a decision, and the CMA, RDE,
PAIR, POWER and PSCMA errors are delayed to match it. Holds and rebuilds
restart the adaptation at a clock edge, called a restart edge below. A 15-bit
block counter is zero in the cycle after a
restart edge and counts every cycle. With B = ``block_log2``, cycle a ends a
block when the low B bits of the counter are all ones.

The accumulator takes G of beat c only when beat c arrived after the last
restart edge, that is when c is greater than the cycle that the edge ends.
Otherwise it adds zero. At the end of a cycle that ends a block, the sum
including that cycle's term is moved to the step stage and the accumulator
restarts at zero. The accumulator is 44 bits and never overflows.

Step
~~~~

With s = ``mu_shift`` + B (both latched at the block end) and S the block
sum, per component::

    delta = S            if s = 0
    delta = (S + 2^(s-1)) >>> s   otherwise

which rounds half up. The rounding half is added in cycle a+1, and the shift
and a clamp to 25 bits (which changes no result below) take cycle a+2. At the
edge that ends cycle a+3 every master component is updated::

    M = sat_24(M + delta)

so ``M(a+4)`` holds the new taps and beat a+3 is the first one filtered with
them. A step is dropped when a restart edge ends any of the cycles a to a+3.
The step is thus 2^-mu_shift times the block mean of the beat gradient, and
mu_shift = 7 with block_log2 = 2 is a good start for PM-QPSK.

Hold
~~~~

A cycle c is a hold cycle when ``clear_i`` is high or ``side_i.acq`` is
ACQ_RESET or ACQ_TIMING, whether or not the beat is valid. The flag is
registered because it fans out to every tap and accumulator, and the hold
acts at the edge that ends cycle c+1. That restart edge loads an initial
set into the master taps, the set that ``start_i`` named in cycle c
(``start_i`` is registered beside the flag). ctl keeps ``start_i`` at
START_DIRECT in a clear and with every beat tagged ACQ_RESET, so reset, a
clear and a soft restart always start from the first set. The code 3 is
never sent and loads the first set. The edge
also clears the accumulator, block counter, step stages
and singularity test, and loads 65535 into the filtered error. Beat c+1 is
therefore the first one filtered with the initial taps, and the first
gradient taken is that of beat c+2. A hold takes priority over a rebuild,
which takes priority over a step.

The hold register resets to 1, so reset counts as a hold cycle and the edge
that ends cycle 0 is a restart edge. Most of what it loads is already there,
but it has three visible effects. The block counter is zero in cycles 0 and
1, the first gradient taken is that of beat 1, and a snapshot requested in
cycle 0 is served at that edge (``taps_o`` holds the initial filter taps and
``stat.snapshot_done`` pulses in cycle 1).

Singularity guard
-----------------

After each step the determinant of the centre filter taps (complex, filter
precision) is tested::

    det = (h_xx[4]*h_yy[4] - h_xy[4]*h_yx[4]) >>> 13   (per component)

    small = |det_re| + |det_im| < 4096

The initial set gives det = 1.26 (10311), and a unitary channel keeps its
magnitude, while two outputs locked to the same source drive it towards zero.
If the step was written at the edge ending cycle p, the test of ``M(p+1)`` is
counted in cycle p+5, when the step counts. The count rises for every small
result and returns to zero on any other.

A step counts when its block sum holds a gradient, that is when the beat
whose gradient reached the accumulator in cycle a, the last cycle of the
block, arrived after the last restart edge. The blocks that end before that
add only zeros, and their steps are neither counted nor do they clear the
count. Without this rule a rebuild whose own centre determinant is small
would be counted as small again by the empty blocks after its restart edge,
which are much shorter than the gradient delay at small ``block_log2``, and
the guard would rebuild the same taps for ever. When the eighth small result in a row is counted in cycle
p+5, the y filters are rebuilt at the edge ending that cycle from the x
filters of ``M(p+5)``, in master precision::

    h_yy[k] = conj(h_xx[8-k])      h_yx[k] = -conj(h_xy[8-k])

where a negation saturates (-2^23 becomes 2^23-1). The x filters are kept, a
step that would land on the same edge is dropped, and this restart edge
clears the accumulator, block counter, step stages and singularity test as a
hold does. ``stat.singular`` pulses in cycle p+6, and ctl then invalidates
the polarization assignment.

Convergence
-----------

A filtered modulus error f (16 bits unsigned) is updated in every
accumulator cycle in which update lane 0 contributes, that is when its flag
is set, its output 0 error is not forced to zero by the rule and the beat
arrived after the last restart edge::

    sample = (w_0 + w_1) >> 1
    f = f + ((sample - f) >>> 6)

with w_o the weight of output o of lane 0, which depends on the format and
the rule.

.. list-table::
   :header-rows: 1

   * - format
     - rule
     - weight w_o
   * - PM-QPSK, PS-QPSK
     - CMA
     - ``|d|``, the magnitude of the clamped modulus error d of that output
   * - PS-QPSK
     - PSCMA
     - ``|d_u|`` when mu >= mv and ``|d_v|`` otherwise, the error of the
       stronger basis component of the chosen hypothesis
   * - PM-2-PPM-QPSK
     - PAIR, POWER
     - ``|d_f|``, the pair energy error of the followed pair phase
   * - PM-16-QAM, 128-SP-QAM
     - every rule
     - ``min(3 * |d_ring|, 65535)``, where ``d_ring = sat_16(T_ring - m)`` and
       T_ring is the nearest ring from the table under Error

``stat.converged`` is high in cycle t+1 when f < ``converge_threshold`` in
cycle t.

The 16-QAM formats use the ring distance because their CMA modulus error
stays high even with ideal taps (about 18,000 on average at 24 dB Es/N0), so
no threshold separates a converged equalizer from one that is not. The factor
3 lets one threshold serve every format. At 24 dB a converged 16-QAM link
gives a ring distance of about 3,000 (weight 9,000) and an unconverged one
about 6,500 (weight 19,500), against the default threshold of 14336.

Tap snapshot
------------

A snapshot request (``snapshot_i`` high for a cycle) is served at the first
clock edge, at or after the one that ends the request cycle, that writes the
master taps with a step or a restart. ``taps_o`` then loads the filter taps
of the value written at that edge, all 36 from the same block boundary, and
``stat.snapshot_done`` pulses in the next cycle. ``taps_o`` holds until the
next snapshot and is zero after reset.

Reset and clear
---------------

Reset sets every control register of the unit, including the history
pointers, and loads the initial taps. The history RAMs are not reset. The rows
read before they have been written belong to no beat after the restart edge,
and their gradients do not reach the accumulator.

A clear (``clear_i`` high in cycle c0) drops every beat inside the unit.
Every beat that entered in cycle c0 or earlier leaves in cycles c0+1 to c0+7
with ``side_o.valid`` low and ``erase_o`` zero, and its data is don't-care.
The other sideband fields of these beats (marks, ``acq`` and slip) pass
unchanged, because the generation trackers of eq have already acted on the
marks and the units downstream should do the same. The lane flags and the
pair count bit in their history rows are cleared as well.

The clear also returns the state to its reset value. The input registers are
zeroed at the edge that ends cycle c0 (see Alignment), the history pointers
restart at the same edge, and the hold restarts the adaptation at the edge
that ends cycle c0+1. The generations held by the two trackers are kept, and
so is ``taps_o``. Beat c0+1 is therefore filtered and adapted as beat 0 is
after a reset. Only the status can still show the state from before the
clear. ``stat.converged`` in cycles c0+1 and c0+2 follows the old filtered
error, and a rebuild at the edge that ends cycle c0 still pulses
``stat.singular`` in cycle c0+1.

For example, with a clear in cycle 100, the beats that entered in cycles 94
to 100 leave invalid in cycles 101 to 107, beat 101 leaves in cycle 108
filtered with the initial taps, and beat 102 is the first one whose gradient
reaches the accumulator.

Storage
-------

A history row holds, per update lane, 18 samples (360 bits), two symbols and
their four neighbours (144 bits), two rules (6 bits), two radii (32 bits), two
16-QAM bits, two pair bits, the count bit, the flag and the lead fields (18
samples, a symbol and the lead bit, 385 bits), 933 bits in all. A row is
registered before the history and again where each error lane takes it, and
two one-port RAMs of (RB - 2)/2 rows each hold it in between, through the RAM
wrapper. The two row registers keep the filter outputs and the lead fields
away from the setup time of the macros and the bank select away from the
error stages.

.. list-table::
   :header-rows: 1

   * - N
     - U
     - RB
     - row bits
     - RAM bits
   * - 4
     - 2
     - 178
     - 1,866
     - 328,416
   * - 8
     - 2
     - 140
     - 1,866
     - 257,508
   * - 16
     - 4
     - 120
     - 3,732
     - 440,376
   * - 32
     - 4
     - 112
     - 3,732
     - 410,520
   * - 64
     - 4
     - 108
     - 3,732
     - 395,592

The values follow from the latencies of pal, foe and cpe in the package and
change with them. Flops hold the two row registers, the master
taps (1,728 bits), the accumulators (72 x 44 bits), N/4 registered tap copies
(1,152 bits each), the lead delay lines and the pipeline. The first three
samples of each input beat are registered twice (120 more bits), once for the
beat shift and once for the windows of the last two lanes, which read them as
the following beat, so that no flop serves both ends of the row. The
butterfly lanes themselves read beat c from N/4 spans (600 bits each), one
per group of 4 lanes, which hold the 15 samples per polarization that the
group's regressors take. The spans repeat bits of the beat registers, whose
other loads (the lead pick and the update rows) would otherwise sit on every
lane's input. The lead regressors
wait in one delay line per update lane and input polarization, ceil(32/N) + 5
entries of 180 bits (2,340 bits at N = 4), and the lead symbols in ceil(32/N)
entries of 48 bits per update lane.
