Carrier phase estimator
=======================

``tdr_cpe`` removes the carrier phase left after the foe ramp with a parallel
feed-forward estimator in two stages, the QPSK partitioning of Rice, Rice and
Cowley (A New Algorithm for 16QAM Carrier Phase Estimation Using QPSK
Partitioning, section 2). The coarse stage is a Viterbi-and-Viterbi
estimator over a window centred on each symbol, which in PM-16-QAM and
128-SP-QAM takes the inner and outer rings only. In those two formats the
fine stage follows. It derotates each symbol by its coarse estimate, turns
the middle-ring symbols onto the QPSK points of the other rings and applies
Viterbi-and-Viterbi over a second window to every symbol. The resulting
estimate is unwrapped against the previous symbol.
Both windows cross lane and beat boundaries, so each stage keeps a look-ahead
of 128 symbols. In 128-SP-QAM and PS-QPSK a joint lock follows, which turns y
by a quarter turn wherever odd parity dominates. cpe also counts cycle slips,
returns the total carrier phase (foe ramp plus its own estimate) of the
equalizer's update lanes, and returns the carrier frequency measured from the
slope of that phase to foe, whose ramp uses it once both units are locked.

Ports
-----

==================  =========  =========================================================
Port                Direction  Meaning
==================  =========  =========================================================
``x_i``, ``y_i``    in         symbols after foe, N lanes per polarization
``erase_i``         in         erased lanes, excluded from the estimate
``side_i``          in         sideband (``valid`` and ``commit_x`` are used)
``ramp_x_i``        in         foe ramp of each lane
``ramp_y_i``        in         foe ramp of each lane
``format_pend_i``   in         pending format
``cfg_pend_i``      in         pending ``cpe_cfg_t``
``cfg_force_i``     in         load the pending generation at once
``link_i``          in         ``pol_delay`` (D) is used for the phase return
``x_o``, ``y_o``    out        derotated symbols
``erase_o``         out        ``erase_i`` delayed
``side_o``          out        ``side_i`` delayed
``phase_x_o``       out        total carrier phase of transmitted x, per update lane
``phase_y_o``       out        total carrier phase of transmitted y, per update lane
``phase_valid_o``   out        the returned phases belong to a valid beat
``turn_o``          out        joint turn J of each lane of ``x_o`` and ``y_o``
``freq_o``          out        carrier frequency from the slope of the total phase,
                               signed, in foe's frequency units
``freq_valid_o``    out        ``freq_o`` may be used (``stat_o.locked``)
``stat_o``          out        ``locked`` and ``pair_random`` levels, ``slip_x`` and
                               ``slip_y`` pulses
==================  =========  =========================================================

Configuration
-------------

===================  ====  ==============================================================
Field                Bits  Meaning
===================  ====  ==============================================================
``window``           9     coarse window W in symbols, 0 is read as 1 and above 256 as 256
``window_fine``      9     fine window Wf in symbols, 0 turns the fine stage off, above
                           256 is read as 256
``slip_threshold``   16    unwrap step, in phase units, above which a slip is counted
===================  ====  ==============================================================

The reset values are W = 32 and Wf = 64 (*Register map*). The two-stage
estimate takes every symbol of its window, so its window is longer than the
coarse one. At the PM-16-QAM crossing with the use case's phase noise, a
window of about 64 symbols gives the fewest symbol errors, and 20 gives about
a fifth more.

Latency
-------

With TQ = ceil(log2(N)/2) and LA = 1 + floor(14/N),

    cpe_latency(N) = 93 + 3*TQ + 256/N + LA

which is 164, 133, 116, 111 and 107 clocks for N = 4, 8, 16, 32 and 64. Data,
erase mask, ramps and sideband entering in clock c leave in clock c +
cpe_latency(N), in every format. The fine stage sums nothing in PM-QPSK,
PS-QPSK and PM-2-PPM-QPSK, and the joint lock turns y only in 128-SP-QAM and
PS-QPSK. Where a stage changes nothing, the data only waits. Only the
rotations change the data, and only a clear changes the sideband (see Clear).

The stages sit at fixed offsets from the input clock, which the timing rules
below refer to:

=================  ==========================  =======================================
Offset             Clocks after the input      Step
=================  ==========================  =======================================
A_c                5 + TQ + 128/N              coarse window length read
A_e                34 + TQ + 128/N             coarse estimate e registered
A_f                49 + 2*TQ + 256/N           fine window length read
A_u                80 + 2*TQ + 256/N           unwrap
=================  ==========================  =======================================

Positions
---------

Lane L of the beat entering cpe in clock c has position n = N*c + L. Every
clock is a position, whether the beat is valid or not, so windows and the
unwrap run over clocks, and an invalid beat simply contributes nothing.

Fourth power
------------

Each symbol gives v[n] with the arithmetic and the format-dependent selection
of foe (*Frequency offset estimator*, Fourth power), for both polarizations
separately. v is zero when the symbol is not selected, when the lane is
erased, when the beat is invalid, and for beats that entered at or before a
clear (below). The format of a lane follows the generation rule at
``commit_x`` of the input beat.

Window sum
----------

For output position n with window W (from the configuration of its beat) and
H = floor(W/2), the window covers positions n - H to n - H + W - 1, and

    S[n] = sum of v[k] over the window

separately for re and im. The sums are exact (they fit in 21 bits). For
example W = 4 covers n-2 to n+1, and W = 5 covers n-2 to n+2. Positions
before the first clock after reset contribute zero.

The window length of a beat comes from the active configuration of that beat.
In the beat carrying ``commit_x`` every lane already uses the pending window,
because the sums of a beat are read together and cannot switch part-way. A
force in clock t applies to ``window`` from the beat that entered in clock
t - A_c, to ``window_fine`` from the beat that entered in clock t - A_f, and
to ``slip_threshold`` from the beat that entered in clock t - A_u. Each field
of a commit beat is taken from the pending set as it is when the beat reaches
the stage that reads the field, so the pending set must stay unchanged from
the commit until the beat has passed A_u. ctl keeps it so, because it refuses
arms until the token has left dif.

Angle and quarter
-----------------

theta[n] is the CORDIC angle of S[n] (*Frequency offset estimator*, Angle,
with 21-bit inputs held in 23 bits). The coarse estimate is valid when S[n] is
not (0, 0) and the beat entered after the last clear. Then

    e[n] = ((theta[n] + 32768) mod 2^16, read as signed 16-bit) >>> 2

so e lies in -8192 to 8191 (-pi/4 to pi/4). The added half turn removes the
pi of the QPSK fourth power, whose points (+/-256, +/-256) give v = (-256, 0).
An invalid estimate has e[n] = 0.

Fine stage
----------

The fine stage is the second stage of the QPSK partitioning of Rice, Rice and
Cowley (A New Algorithm for 16QAM Carrier Phase Estimation Using QPSK
Partitioning, section 2). The coarse stage has estimated the phase from the
inner and outer rings, which form two QPSK sets. The fine stage derotates
every symbol by its coarse estimate, turns each middle-ring symbol onto the
QPSK points of the other rings by the angle of its hard decision, and applies
Viterbi-and-Viterbi again, now to every symbol. The angle of that second
window sum is the two-stage estimate.

Each symbol is first derotated by its coarse estimate with tdr_rotate
(*Rotator*), z[n] = rotate(x[n], e[n] mod 2^16), and likewise for y with the
estimate of y. An invalid e derotates by 0. After the derotation the 16-QAM
points sit on the axes' grid, (+/-1, +/-3) + j(+/-1, +/-3) in units of b.

The fourth power w[n] of z[n] and its power p[n] are formed with the
arithmetic of foe (*Frequency offset estimator*, Fourth power), but with no
ring selection. A symbol is on the middle ring when 78643 <= p[n] <= 183501,
which is exactly when foe's 16-QAM selection would leave it out.

The middle ring holds the points 3+j and 1+3j and their quarter turns. Their
angles lie theta = atan(1/2) (about 26.6 degrees) on either side of the
diagonal on which the other two rings sit. The hard decision between the two
kinds is the sign of the imaginary part of the fourth power, because 4*theta
and -4*theta land on either side of the real axis. For example 3+j has the
fourth power 28+96j, and 1+3j has 28-96j. A middle-ring symbol is therefore
turned by exp(j*s*4*theta), with s = +1 when w.im >= 0 and s = -1 otherwise,
which puts its fourth power where the fourth powers of the other rings lie.
exp(j*4*theta) is (-7+24j)/25, taken as (C + jS)/1024 with C = -287 and
S = 983. With sat12 as in foe:

* r.re = sat12((C*w.re - s*S*w.im + 512) >>> 10)
* r.im = sat12((s*S*w.re + C*w.im + 512) >>> 10)

A symbol that is not on the middle ring keeps r[n] = w[n]. r is zero for a
symbol whose lane is erased, whose beat is invalid, whose format (by the
generation rule at ``commit_x`` of its input beat) is other than PM-16-QAM or
128-SP-QAM, and for beats that entered at or before a clear.

The coarse estimates slide with n, so the fine window sums its terms in the
frame of the input rather than each in its own coarse frame. Each r is turned
back by four times its own coarse estimate with tdr_rotate:

    q[n] = rotate(r[n], (-4*ec[n]) mod 2^16)
    ec[n] = 64*floor(e[n]/64)

The rotator reads only the top 10 bits of its phase, so the coarse
derotation turned x[n] by exactly ec[n], e with its low 6 bits cleared. The
turn back uses the same angle, which four times over is a whole multiple of
the rotator's step. Turning back by -4*e instead would truncate a second,
different remainder and leave the fine estimate about 38 units (0.004 rad)
off on average. For an inner or outer ring symbol q is then the fourth power
of x[n] in foe's arithmetic up to the roundings of the two rotations, and
for a middle-ring symbol it is that fourth power turned by s*4*theta, with s
decided in the coarse frame. Were the r summed as
they are, the angle of their sum would be a residual against the mean of e
over the fine window rather than against e[n], and the difference between
the two, as large as the coarse estimate's own noise, would stay in the
result. An invalid e turns by 0. Note that rotate with phase 0 is not exactly
the identity (*Rotator*, Arithmetic), and the model must follow it there too.

For output position n with fine window Wf and Hf = floor(Wf/2), the window
covers positions n - Hf to n - Hf + Wf - 1, as the coarse window does
(Wf = 20 covers n-10 to n+9, and Wf = 21 covers n-10 to n+10), and

    F[n] = sum of q[k] over the window

separately for re and im. The sums are exact in 21 bits, as the coarse ones.
Positions before the first clock after reset contribute zero. The window
length of a beat follows the rule of the coarse window, with the fine
configuration read at A_f.

phi_f[n] is the CORDIC angle of F[n] (*Frequency offset estimator*, Angle,
with 21-bit inputs held in 23 bits). The fine estimate is found the way the
coarse estimate is, with the half turn of the QPSK fourth power removed:

    g[n] = ((phi_f[n] + 32768) mod 2^16, read as signed 16-bit) >>> 2

It is valid when the beat's ``window_fine`` is not 0 and F[n] is not (0, 0).
g lies in -8192 to 8191 and is the coarse estimate plus the residual of the
second stage, both taken over the fine window. The combined estimate is

* f[n] = g[n] when the fine estimate is valid
* f[n] = e[n] otherwise

It is valid when the coarse or the fine estimate is valid and the beat
entered after the last clear. An invalid combined estimate has f[n] = 0. In
PM-QPSK, PS-QPSK and PM-2-PPM-QPSK every r is zero, so F is zero and f = e.

Neighbouring symbols whose coarse estimates sit on either side of +/-pi/4
are derotated a quarter turn apart. Their fourth powers, and so their middle
ring decisions and their r, do not change under a quarter turn, and 4*e
turns by a whole turn between them, so their q still add up coherently.

Unwrap
------

The unwrap decides each symbol against the one before it, position by
position across lanes and beats, on the combined estimate. With f[n-1] of the
previous position (lane N-1 of the previous clock for lane 0):

* diff = f[n] - f[n-1]
* if both estimates are valid, c[n] = -1 when diff >= 8192, +1 when
  diff < -8192, and 0 otherwise
* if either estimate is invalid, c[n] = 0
* step[n] = diff + 16384*c[n], always within -8192 to 8192
* M[n] = (M[n-1] + c[n]) mod 4
* phi[n] = (f[n] + 16384*M[n]) mod 2^16

M and the previous estimate start at 0 and invalid. The RTL forms the running
M of a beat with a prefix tree over the lanes, and only M and the last
estimate carry from one beat to the next. phi[n] equals the combined estimate
f[n] modulo pi/2, and the unwrap picks the quadrant.

Each symbol is derotated by phi[n] through tdr_rotate, giving u[n], and the
joint lock below turns u of y by a quarter turn where J[n] is 1:

* x_out[n] = u_x[n]
* y_out[n] = u_y[n] when J[n] = 0
* y_out[n] = j*u_y[n] = (-u_y.im, u_y.re) when J[n] = 1. The negation
  saturates, so -(-2048) gives 2047.

The total carrier phase of a symbol is

    total[n] = (ramp[n] + phi[n]) mod 2^16

with the ramp of its polarization. It leaves out the quarter turn of the joint
lock (see Phase return).

Joint lock
----------

A quarter turn of one polarization moves a 128-SP-QAM signal to the odd half of
D4, and a PS-QPSK signal (in its 8-SP-QAM form) to the odd half of PM-QPSK. No
fourth-power estimator sees it. The joint lock counts the parity of the
derotated symbols over a window of 32 symbols centred on each symbol and
turns y back by a quarter turn where odd parity dominates. This keeps the
phases of x and y locked to each other, as the joint phase estimation of
PS-QPSK needs (Practical Detection Schemes for Power Efficient Modulation
Formats, section 3.2).

A position is used when its lane is not erased, its beat is valid, its format
(by the generation rule at ``commit_x`` of its input beat) is 128-SP-QAM or
PS-QPSK and its beat entered after the last clear. The parity of a used
position is the XOR over the four components c of u_x[n] and u_y[n] of
``s ^ m``, with s = (c < 0), and m = (abs(c) >= 229) in 128-SP-QAM and m = 0
in PS-QPSK, as in det. With

* O[n] the number of used positions with odd parity among n - 16 to n + 15
* U[n] the number of used positions among n - 16 to n + 15

the lock turns y at n when 2*O[n] > U[n] and n itself is in 128-SP-QAM or
PS-QPSK (by the generation rule at ``commit_x`` of its input beat, whether or
not n is used):

    J[n] = 1 when n is in a joint format and 2*O[n] > U[n], else 0

The window reaches 16 positions across a format switch, and the format test
keeps the old format's parity out of the new one. For example, after a switch
from PS-QPSK to PM-2-PPM-QPSK on lane 3, J is 0 from lane 3 on, so a quarter
turn of y ends where the new format's differential reference starts
instead of 16 positions into its frame header.

``turn_o`` carries J of every lane with the beat, in the clock it leaves on
``x_o`` and ``y_o``. It is don't-care for a beat that leaves invalid. dif keeps
its y differential reference in the frame of J (*Differential decoder*), so a
change of J turns the reference together with the symbol and the differential
code never sees it. This matters because J changes at every switch into or
out of the joint formats whose x/y quarter-turn parity is odd, and again
shortly after a switch into them when y was turned by a quarter turn while the
link ran a format that does not lock the polarizations. For example, a
PM-QPSK link whose y was turned by pi/2 absorbed the turn in its differential
code (one symbol error), and after a switch to PS-QPSK the lock sets J from
the commit on. Without the reference in the frame of J, the first PS-QPSK
symbol would be decoded against a y reference a quarter turn away.

Positions before the first clock after reset contribute nothing, and J[n] is
0 for a beat that entered in clock c0 or earlier when a clear came in clock
c0. Each change of J between position n-1 and n (lane N-1 of the previous
clock for lane 0) is a counted slip of y at n when both positions are in a
joint format, whether or not they are used. A switch into or out of the joint
formats therefore counts no slip. The position before the first one after
reset and every position of a beat dropped by a clear count as outside the
joint formats.

Cycle slips
-----------

A slip is counted at position n when both estimates are valid, the beat is
valid, and ``|step[n]|`` > ``slip_threshold``. A threshold of 8192 or more
counts nothing. A change of J at n in a valid beat, counted as in Joint lock,
is a slip of y as well. ``stat_o.slip_x`` (``slip_y``) is high in the clock
that a valid beat with at least one counted slip in x (y) leaves cpe.

The invariant is that ``|phi[n] - phi[n-1]|``, taken modulo 2^16 as a signed
value, is at most 8192 (pi/4) except at a counted slip. phi is the final
phase (the unwrapped combined estimate, and for y the quarter turn of the joint lock),
and the invariant is a concurrent assertion in the RTL.

A pi/2 rotation of y in a joint format costs one y symbol error in dif, at
the rotation, plus the symbols between the rotation and the change of J that
det decides on the wrong parity. The change of J itself costs nothing,
because dif turns its y reference with it.

Which slips can be seen depends on the format. An abrupt rotation by pi/2 of
one polarization leaves its fourth power unchanged, so no blind fourth-power
estimator can see it:

=================  ===============================  =================================
Format             pi/2 rotation of one pol         Counted by cpe
=================  ===============================  =================================
PM-QPSK            invisible, absorbed by the       unwrap steps above the threshold
                   differential code
PM-16-QAM          invisible, absorbed by the       unwrap steps above the threshold
                   differential code
PM-2-PPM-QPSK      invisible, absorbed by the       unwrap steps above the threshold
                   differential code
PS-QPSK            visible as a move of about pi/2  unwrap steps above the threshold
                   in the relative x/y phase        and changes of the joint lock
128-SP-QAM         visible as odd D4 parity         unwrap steps above the threshold
                                                    and changes of the joint lock
=================  ===============================  =================================

Lock
----

``stat_o.locked`` is registered. It goes high in the clock after the 256th
valid beat in a row without an unwrap slip has left cpe, and low in the clock
after a valid beat with an unwrap slip leaves. Reset and clear restart the
count. An unwrap slip is a step above ``slip_threshold`` in either
polarization (Cycle slips). A change of the joint lock raises ``slip_y`` but
leaves the count alone.

The joint lock is kept out of the lock flag because of the polarization
assignment. On a delayed link a wrong assignment makes pal pair symbols 2D
apart, so the parity of the pairs is random and the joint lock changes every
few symbols. If those changes cleared the count, cpe would never lock and the
sequencer would stay in ACQ_CARRIER, because only the search timeout in
ACQ_SEARCH flips the assignment in 128-SP-QAM. With the carrier phase alone
deciding the lock, the search runs, finds no frame and flips. For example, a
128-SP-QAM link at D = 16 whose first assignment is wrong locks its carrier,
searches for ``link.flip_timeout`` clocks, flips and then comes up as a D = 0
link does.

Pair test
---------

On a delayed link a wrong polarization assignment pairs symbols 2D apart. In
128-SP-QAM the parity of such pairs is random, while with a right assignment
the pairs in a joint lock window are nearly all even or, before the lock
turns y, nearly all odd. ``stat_o.pair_random`` reports the first case, so
that ctl can flip the assignment without waiting for the search timeout.

The test reads the joint lock's window counts O[n0] and U[n0] of lane 0, at
position n0 = N*c of the beat that entered in clock c. The minority of the
window is m[n0] = min(O[n0], U[n0] - O[n0]). The beat takes part when it
entered after the last clear, lane 0 is 128-SP-QAM by the generation rule at
its ``commit_x``, and U[n0] > 0. The taking-part beats form blocks of 256.
With Sm the sum of m[n0] and Su the sum of U[n0] over a block,
``pair_random`` becomes 1 when 4*Sm > Su and 0 otherwise, in the second clock
after the last beat of the block leaves cpe. The minority is used rather than
the odd share because a quarter slip of y inside a block moves the odd share
but hardly the minority.

The block restarts after every block, at reset and clear, while D is 0, and
at every beat that entered after the last clear whose lane 0 is in another
format. Such a beat also clears ``pair_random`` in the second clock after it
leaves. Reset, a clear in clock c0 (from clock c0 + 1) and D = 0 clear it
as well. D is ``link_i.pol_delay`` through one register, as for the phase
return. Beats with U[n0] = 0 (invalid or erased) neither count nor restart the
block.

For example, in model runs at N = 8 and 18 dB the minority share of a block
is 0.02 to 0.06 with a right assignment once foe and cpe are locked, and 0.42
to 0.44 with a wrong one.

Phase return
------------

cpe returns, for each equalizer update lane u (lane k_u = u*N/U of the
equalizer output, U = ``eq_update_lanes(N)``), the total phase of the
transmitted x and y symbols that left the equalizer in clock t - RB, with
RB = ``return_delay(N)``. Let Lp = ``pal_latency(N)`` and Lf =
``foe_latency(N)``. The equalizer output of clock c enters cpe in clock
c + Lp + Lf. pal keeps x at its position and reads y D symbols ahead, so the
y symbol that left the equalizer at position m sits at cpe position m - D. In
clock t, with c = t - RB + Lp + Lf:

* ``phase_x_o[u]`` = total_x[N*c + k_u], except in PS-QPSK
* ``phase_x_o[u]`` = total_x[N*c + k_u - D] when the format of lane k_u of
  the beat that entered in clock c (by the generation rule at its
  ``commit_x``) is PS-QPSK
* ``phase_y_o[u]`` = total_y[N*c + k_u - D]
* ``phase_valid_o`` = ``side_i.valid`` of the beat that entered in clock c,
  forced low when a clear came in clocks c to t - 1

D is ``link_i.pol_delay``, registered, with values above 32 read as 32. The
returned phases are in the transmitted polarizations, and the equalizer maps
them to its outputs with the polarization assignment.

The return is taken before the joint lock. Its delay then does not grow with
the look-ahead of the lock, and the decision-directed loop of the equalizer
stays as short as it is without the lock:

    return_delay(N) = pal_latency(N) + foe_latency(N) + (A_u + 4)
                      + ceil(32/N) + ROTATE_LATENCY + 2, rounded up to even

which is 178, 140, 120, 112 and 108 clocks for N = 4, 8, 16, 32 and 64.

A quarter turn does not change a decision-directed error on the square
grids, so the equalizer does not need J. In PS-QPSK both returned phases
belong to the same cpe position N*c + k_u - D, the aligned pair whose y left
the equalizer in lane k_u, and the relative x/y phase of that pair is

    psi = (phase_y_o[u] - phase_x_o[u]) mod 2^16

up to the quarter turn J that the joint lock applies to y later (J changes
only at a counted slip of y). Both phases come from the current windows, so
psi follows the carrier offset times D without the lag of a long average. No
separate port carries it.

Frequency return
----------------

A window sum assumes that the carrier phase is nearly constant across the
window. A residual frequency delta, in units per symbol, turns the fourth
power by 4*delta*W across a window of W symbols. At W = 200 that is a full
turn at delta = 82 units, where the sum cancels, and beyond it the sum points
the other way, which leaves the estimate 45 degrees off. foe's block estimate
has a standard deviation of about 40 units at the PM-16-QAM crossing
(*Frequency offset estimator*, Update rule), so long windows need a better
frequency than foe's blocks give.

cpe measures the frequency from the slope of its total phase and returns it
to foe, whose ramp uses it while cpe and foe are both locked (*Frequency
offset estimator*, Phase ramp). The total phase is the ramp plus phi, and phi
takes up whatever the ramp leaves, so the slope of the total phase is the
carrier frequency whatever frequency the ramp used. Returning it to the ramp
therefore closes no loop on the frequency error, and the return delay only
adds lag on a drifting carrier. The slope stays right even where a long
window has already turned phi 45 degrees off, because that error changes
slowly, so the return can also pull such a link back.

Each beat gives at most one sample. For the beat that entered cpe in clock c,
P(c) is phi of x at its lane 0, and F(c) is (``ramp_x`` of lane 1 minus
``ramp_x`` of lane 0) modulo 2^16 read as a signed 16-bit value, which is the
frequency foe's ramp used for the beat. A sample is taken at beat c when the
beats that entered in clocks c - 1 and c are both valid and no clear came in
clocks c - 1 to c + A_u:

    s(c) = N*F(c-1) + ((P(c) - P(c-1)) mod 2^16, read as signed 16-bit)

s(c) is the advance of the total phase over the N symbols of beat c - 1, in
phase units. Only x is used, because a quarter turn of y moves the joint lock
but not phi of x.

The estimate G is a signed 34-bit value in units per symbol with 16 fraction
bits, zero after reset. With K = 10 - log2(N), so that the average runs over
about 1,024 symbols, a sample at beat c updates G in clock c + A_u + 3, with
``stat_o.locked`` as it is in that clock:

* G = F(c-1) * 2^16 when ``stat_o.locked`` is low
* G = G + (((s(c) * 2^(16 - log2(N))) - G) >>> K) when it is high

G holds the new value from clock c + A_u + 4, and a beat without a sample
leaves it. A clear does not change G, but the lock falls with it, so the first
sample after the clear starts G again from foe's frequency. In clock t,

    ``freq_o`` = clamp((G + 2^15) >>> 16, -10240, 10240)

with G as held in clock t - 1, and ``freq_valid_o`` is ``stat_o.locked``.
While cpe is unlocked G simply follows foe's frequency, so the returned
frequency starts from it when cpe locks and moves to the measured slope over
the next thousand or so symbols.

For example, at N = 8 (K = 6) with foe's ramp at F = 700 and the carrier at
760 units, each sample is 8*700 + 8*60 = 6080 phase units, and G moves
1/64 of the way from 700 * 2^16 towards 760 * 2^16 per beat. After 64 beats
``freq_o`` reads 738, and once foe takes it the samples stay at 6080 while
the residual phi slope shrinks, so G settles at 760.

Clear
-----

``clear_i`` in clock c0 drops every beat inside cpe and returns the state to
its reset value. With L = cpe_latency(N), the beats that entered in clocks
c0 - L + 1 to c0 leave in clocks c0 + 1 to c0 + L with ``side_o.valid`` low and
``erase_o`` zero, and their data is don't-care. Their other sideband fields
(marks, ``acq`` and slip) pass unchanged, because the generation trackers have
already acted on the marks. A dropped beat counts no slip. It raises no
``slip_x`` or ``slip_y`` pulse and adds nothing to the lock count, which
restarts at c0. Its phase return is dropped as well, and ``phase_valid_o`` is
low for every return of a beat that entered in clock c0 or earlier and is read
after c0. The generations held by the trackers are kept.

Every beat that entered in clock c0 or earlier contributes v = 0 to the
windows of later beats, as the positions before reset do. The unwrap of a beat
takes place A_u clocks after it entered, and a dropped beat that reaches it
after c0 is derotated by 0 and leaves M at 0. The first beat after the clear
therefore sees an invalid predecessor and M = 0. The fine stage follows the
same rule. A beat that entered in clock c0 or earlier contributes r = 0 to
the fine windows of later beats, and is not used by the joint lock.

For example, at N = 8 (L = 133) with a clear in clock 200, the beats that
entered in clocks 68 to 200 leave invalid in clocks 201 to 333, and the beat
entering in clock 201 leaves in clock 334 as the first beat after a reset
would.

Formats
-------

=================  ==================================================================
Format             Estimator
=================  ==================================================================
PM-QPSK            V&V (coarse stage only)
PS-QPSK            V&V per polarization, then the parity-based joint lock
PM-16-QAM          ring-selected V&V, then the fine stage over every symbol
128-SP-QAM         as PM-16-QAM, then the parity-based joint lock
PM-2-PPM-QPSK      V&V over powered slots, with the empty slot of each pair dropped
                   by its power
=================  ==================================================================

Reading the estimate
--------------------

A testbench that drives tdr_cpe directly reads the estimate on the phase
return ports. In PM-16-QAM, with ``ramp_x_i``, ``ramp_y_i`` and
``link_i.pol_delay`` held at 0, ``phase_x_o[u]`` in clock t is phi of x at
position N*c + k_u, with
c = t - return_delay(N) + pal_latency(N) + foe_latency(N), and ``phase_y_o``
the same for y, for every clock where ``phase_valid_o`` is high. The estimate
carries the four-fold ambiguity, so the error against the applied phase is
taken modulo pi/2 into -pi/4 to pi/4. A ``window_fine`` of 0 gives the coarse
estimate alone (phi unwrapped from e), and a ``window_fine`` of Wf gives the
two-stage estimate. Both are ordinary configurations, so a coarse-only and a
two-stage result come from two runs (or two instances) with the same stimulus.
The windows are not aligned to any block, so the first Hf + H symbols after the
start are affected by the empty positions and should be skipped, as should the
first beats after a configuration change.

Storage
-------

Each stage keeps the prefix sums of its window input for the two window edges,
21 bits per component for v and for r. The data, erase mask, ramps and four
lane flags (fine stage, joint lock, the 16-QAM grid of the lock and PS-QPSK
for the return) wait in a first delay up to the coarse derotation, and the
same without the fine-stage flag in a second delay up to the final derotation.
The coarse estimates (14 bits and a valid bit per polarization) wait for the
fine estimate in a third delay, and the derotated symbols and erase mask wait
for the joint lock in a fourth. Each store is built from ping-pong pairs of
one-port RAMs through ``tdr_ram_sp``, except a fixed delay small enough for
flops (below). In a window history one pair is written in the clock the beat
arrives and the other one clock later, so that every clock one RAM of each
parity is free and any two neighbouring beats can be read. A fixed delay needs
one pair. Every history and delay registers its input before the RAMs, writes
and addresses the RAMs from registers of the same store, and registers the
read data of every RAM before it selects between them. The parity counts of
the joint lock (two 6-bit running counts per lane over at most ten beats) are
kept in registers, and so is the table step of the fine stage's rotation by
-4*e (the top 10 bits of -e per lane and polarization). It passes eleven
registers from the coarse estimate to its r, and the last of them is the
address register of the table behind the fold. The frequency return needs
only registers (the previous sample's phase and frequency, the sample and G),
and so does ``turn_o``, which leaves from a register beside ``y_o``.

=====  ============  ============  ============  ============  ============  ============  ============  ==========  ========
N      coarse lead   coarse trail  fine lead     fine trail    first delay   second delay  estimates     lock        total
=====  ============  ============  ============  ============  ============  ============  ============  ==========  ========
4      4x17x336      4x34x336      4x17x336      4x34x336      2x31x340      2x38x336      2x36x120      7x196       194 kbit
8      4x9x672       4x18x672      4x9x672       4x18x672      2x24x680      2x31x672      2x28x240      6x392       235 kbit
16     4x5x1344      4x10x1344     4x5x1344      4x10x1344     2x20x1360     2x27x1344     2x24x480      5x784       315 kbit
32     4x3x2688      4x6x2688      4x3x2688      4x6x2688      2x18x2720     2x25x2688     2x23x960      6x1568      479 kbit
64     4x2x5376      4x4x5376      4x2x5376      4x4x5376      2x17x5440     2x24x5376     2x22x1920     6x3136      804 kbit
=====  ============  ============  ============  ============  ============  ============  ============  ==========  ========

Each entry is RAMs x rows x bits. A fixed delay whose two RAMs would each hold
4,096 bits or less, so that the RAM wrapper would build them from flops, is a
register pipeline with one row per clock of delay instead, given as rows x
bits. That is two rows fewer than a ping-pong pair with its input, read and
select registers, and it needs no address decode or read select. At every N
this applies only to the lock delay. A lead or trail row holds the four prefix
sums of every lane. Per lane, a first-delay row holds both symbols, both
ramps, the erase bit and the four flags (85 bits), a second-delay row the same
without the fine-stage flag (84 bits), an estimate row both coarse estimates
with their valid bits (30 bits), and a lock row both derotated symbols and the
erase bit (49 bits).