Polarization aligner (tdr_pal)
==============================

The transmitter delays its y polarization by D symbols, so the x half of a 4D
symbol reaches the receiver D symbols before its y half. pal maps the two
equalizer outputs to the transmitted polarizations and delays the leading one
(transmitted x) through a buffer of fixed depth. The output pairs are the
aligned 4D symbols. Their position is that of the x half, so the sideband and
the x marks pass through with a plain delay, and the latency in clocks is the
same for every D and format.

pal also follows timing slips, so that a slip costs one erased 4D symbol and
no misaligned pairs. It keeps the PPM pair phase and, in PS-QPSK, checks that
the assignment puts the right output in the lead.

Ports
-----

================= ====== ===========================================================
Port              Dir    Use
================= ====== ===========================================================
x_i, y_i          in     equalizer outputs 0 and 1
erase_i           in     erasure mask, common to both polarizations
side_i            in     sideband of the beat
format_pend_i     in     pending format
cfg_pend_i        in     pending ``pal_cfg_t`` (``ppm_hold``)
cfg_force_i       in     load the pending generation at once
link_i            in     ``pol_delay`` is D (0 or 8 to 32)
pol_swap_i        in     0: ``x_i`` carries transmitted x, 1: ``y_i`` does
x_o, y_o          out    aligned transmitted x and y
erase_o           out    erasure mask of the aligned pairs
side_o            out    sideband with ``commit_y`` and ``frame_y`` cleared and
                         ``pair_phase`` set
stat_o            out    ``lead_swap``, ``ppm_fix`` (pulses), ``ppm_phase`` (level)
================= ====== ===========================================================

The configuration follows the generation switch at ``side_o.commit_x``
through ``tdr_gen_track``.

Alignment
---------

Count input positions from the beat in cycle c: lane k of that beat is
position ``n = N*c + k``. With ``a`` the leading stream and ``b`` the lagging
one,

=============== ================== ==================
pol_swap_i      a[n]               b[n]
=============== ================== ==================
0               x_i lane k         y_i lane k
1               y_i lane k         x_i lane k
=============== ================== ==================

and ``e[n]`` the input erase bit, the output in cycle ``c + L`` with
``L = pal_latency(N) = 2 + (32 + N) / N`` (integer division, so 11, 7, 5, 4
and 3 clocks for N = 4, 8, 16, 32 and 64) is, for lane k and ``n = N*c + k``:

.. code-block:: text

    x_o[k]     = a[n]
    y_o[k]     = b[n + D + o(n)]
    erase_o[k] = e[n] | e[n + D + o(n)] | z(n)
    side_o     = side_i of cycle c, with commit_y and frame_y set to 0 and
                 pair_phase as in "PPM pair phase"

``o(n)`` and ``z(n)`` are 0 except near a slip, as below. ``D`` is
``link_i.pol_delay`` through one register (values above 32 are taken as
32), and it must only change while the link is down. The output in every
cycle is defined by this formula, including cycles in which the input beats
it draws on were invalid.

Slips
-----

tr inserts or drops one symbol in both received polarizations at once, and
ctl marks it on ``side_i.slip`` at position s (the inserted symbol, or the
first symbol after the dropped one). A mark counts when ``side_i.valid`` and
``side_i.slip.valid`` are both set. Because y was sent D symbols late, the y
half of the pair at position n lies D transmitted symbols after n, and every
slip in between moves it by one received position. pal therefore counts
transmitted symbols from n with the marks.

Each position p advances the transmitted count by ``u(p)``: 0 when p carries
an insert mark (p holds no transmitted symbol), 2 when it carries a drop mark
(one transmitted symbol was lost before p) and 1 otherwise. For an offset o
let

.. code-block:: text

    f(n, o) = u(n+1) + u(n+2) + ... + u(n+D+o) - D

that is, how many transmitted symbols position ``n + D + o`` lies beyond the
y half of pair n. f never falls as o grows. The y half is at the first
position where f reaches 0, and when f steps from -1 to +1 there, the y half
was the dropped symbol. pal covers offsets from -4 to +4:

.. code-block:: text

    o(n) = the smallest o in -4..4 with f(n, o) >= 0, or 4 if there is none
    z(n) = 1 when f(n, o(n)) != 0 or f(n, -5) >= 0, else 0

So a pair whose y half was dropped is erased, and so is a pair whose y half
lies more than four positions from ``n + D``. With D = 0 nothing moves
(``o(n) = z(n) = 0``). The rule holds for any sequence of marks. Wraps in
tr are at least five beats apart. A slide report can follow a wrap in the
next beat, but slides build up over many beats of tr's averaged timing
vector, so o stays well inside the limit of four on any link that tr can
follow. The limit is only reached by marks that are much closer, which
pal's unit testbench makes.

For a single slip the rule gives the following, and every other pair keeps
``o(n) = 0``:

=================== ====================== ======== ========
Slip at s           s - n                  o(n)     z(n)
=================== ====================== ======== ========
insert              1 to D                 +1       0
drop                1 to D - 1             -1       0
drop                D                      0        1
=================== ====================== ======== ========

After an insert the pairs in front of the mark skip the inserted y symbol,
and the mark's own pair is erased by tr's erase bit on the x half. After a
drop the y half of pair ``s - D`` was the dropped symbol, so pal erases that
pair. Slips closer together than D add up. For example with D = 32, an
insert at s and another at s + 8 give o = +2 for the pairs from s - 25 to
s - 1, o = +1 for those from s - 32 to s - 26 and from s to s + 7, and o = 0
elsewhere. With a drop at s + 8 instead of the second insert, the pairs from
s - 32 to s - 26 read at o = +1, pair s - 25 is erased, the pairs from s - 24
to s - 1 read at o = 0 and those from s to s + 7 at o = -1.

Note that the two erased pairs are not alike. The pair erased at an insert
(position s, which also carries the slip mark) holds no transmitted symbol.
The pair erased at a drop (position ``s - D``, no slip mark) holds the
transmitted x symbol of its position with a y half that belongs to the next
pair, so it still takes one place in the transmitted sequence. A bit checker
on the output must therefore skip only a symbol that has both the erased and
the slip bit in a beat without the overrun bit, and count every other erased
symbol as a transmitted one that is not compared.

After the differential decoder an insert normally costs no symbol error. The
erased pair reads the same y symbol as the pair before it, and its x half is
tr's repeat of that pair's x, so both decide to the quadrants the decoder
already holds. A drop costs up to two errors. The y half of pair
``s - D + 1`` is decoded against the erased pair, which already holds that
same y symbol, and the x half of pair s against the x symbol before the
dropped one. With D = 0 only the second one remains. These counts assume
that the symbols next to the slip are decided right. In PM-16-QAM and
128-SP-QAM the equalizer's taps reach across the slip and distort the
symbols within two positions of it, so a slip there can cost up to eight
errors.

For example, at D = 8 with a drop marked at s = 100, pairs 93 to 99 read y
from 100 to 106 (one behind the normal 101 to 107), pair 92 is erased, and
from pair 100 on y is read at n + 8 again. The received y symbol at 100
carries transmitted y of x position 93, so every pair around the slip is
matched.

pal computes f from a running count of inserts less drops that it keeps
beside the sideband history, and picks y through a one-hot select over the
nine offsets, which is registered one clock ahead of the pick.

PPM pair phase
--------------

In PM-2-PPM-QPSK two consecutive symbols form a slot pair. pal decides where
the pairs start and hands that on in the sideband, so that det pairs the same
lanes. Each output beat carries the pair phase p of its lane 0 in
``side_o.pair_phase``: with p = 0 lane 0 opens a pair, and with p = 1 it
closes the pair that lane N-1 of the beat before opened. The marks of the
beat then give the phase ``p_k`` of each lane k:

* In a commit beat the lanes at or above the commit lane take the commit
  lane's lowest bit, so the commit lane opens a pair. This only matters when
  the new format is PM-2-PPM-QPSK.
* The lanes at or above a slip mark toggle, except when the slip lies below
  the commit lane of the same beat.
* The other lanes keep p.

Lane k is a first slot when ``k + p_k`` is even. det applies the same two
rules to the marks it receives (*Detector*, PM-2-PPM-QPSK). Marks count only
in valid beats, so the marks that a beat dropped by a clear still carries
change nothing.

The p of a valid beat is ``p_{N-1}`` of the valid beat before it, so pairs
run on across beats and across invalid ones. Three things change it:

* A force in clock t sets p = 0 for the beat that leaves in clock t + 1
  (before that beat's own marks), also when the hold below completes in the
  same clock. ``ppm_fix`` is still pulsed then.
* Reset and ``clear_i`` set it to 0.
* The violation counts below invert it after ``cfg.ppm_hold`` beats of
  evidence.

The counts check the phase on the output. A slot counts as powered when
``|re| + |im| >= 256``. For a hypothesis h (0 or 1), each pair of lanes
(k, k+1) with ``k + h`` even and ``k + 2 < N`` is a violation in x when both
or neither of its x slots are powered, likewise in y. V(h) is the number of
violations in the beat. Both hypotheses see N/2 - 1 pairs per polarization
(the last pair of h = 0, lanes N-2 and N-1, is left out), so a beat of
unrelated slots, as eq gives before it converges, favours neither of them.
A beat is counted when it is valid, every lane is PPM, no lane is erased, it
carries no slip or commit mark, and no force falls in the clock in which it
leaves.

The counts of a beat that leaves in clock t are compared in clock t + 1
against the beat's own ``pair_phase`` h, taken inverted when ``ppm_fix`` is
high in clock t + 1. On a counted beat a hold counter is incremented when
``V(1 - h) < V(h)``, decremented when ``V(1 - h) > V(h)`` unless it is 0,
and kept when they are equal. When it reaches ``cfg.ppm_hold`` in clock
t + 1, the counter is cleared, ``ppm_fix`` is high in clock t + 2, and p is
inverted from the beat that leaves in clock t + 2 on. That beat is two beats
after the one that completed the hold, and the beat between them keeps the
old phase, which is why its own comparison takes h inverted.
``ppm_hold = 0`` disables the correction. ``stat_o.ppm_phase`` is p of the
next beat to leave, before any correction.

The counter steps down rather than clearing because a wrong phase must be
found near the BER threshold too, and one is to be expected after a track
loss, where tr can lose symbols without a slip mark. At 7.8 dB and N = 8,
empty slots that cross the power threshold make about one counted beat in
eighteen favour a wrong phase. A run of 256 beats in a row would then take
some 40 million beats to complete, while the up and down count rises by
about 0.75 per beat and fixes the phase in some 350 beats. On the right
phase it falls as fast and stays near 0.

For example at N = 8, a PPM beat with p = 0 and a slip mark on lane 5 gives
lanes 0 to 4 phase 0 and lanes 5 to 7 phase 1. The pairs are (0, 1), (2, 3),
(5, 6) and lane 7 with lane 0 of the next beat, whose p is 1. Lane 4 opens a
pair that is never closed, the one pair that the slip breaks.

PS-QPSK lead test
-----------------

On a delayed link the polarization assignment also decides which output
leads, and a wrong one pairs symbols 2D apart. In PS-QPSK the transmitted y
of an aligned pair is plus or minus its x, so the square of ``conj(x) * y``
has the same phase for every pair, while pairs of unrelated symbols average
to zero. pal measures this for the current assignment and for the other one
on lane 0 of every output beat, and reports ``lead_swap`` when the other one
is clearly stronger. ctl then flips the assignment.

A beat is checked when ``side_o.valid`` is set, lane 0 is not erased, D is not
0 and lane 0 is PS-QPSK. The format is that of the beat on the output. It
switches at ``side_o.commit_x``, and a force switches it for the beat that
leaves in the clock of the force. With n the position of lane 0, the current
pair is (``x_o[0]``, ``y_o[0]``) and the other pair is (b[n], a[n + D]). For
each pair (u, v):

.. code-block:: text

    cr = u.re*v.re + u.im*v.im
    ci = u.re*v.im - u.im*v.re
    sr = cr >>> 12,  si = ci >>> 12          (13 bits)
    tr = sr*sr - si*si,  ti = 2*sr*si

The terms are summed over 1024 checked beats into (Sr, Si) for each
hypothesis, and then ``m = |Sr >>> 10| + |Si >>> 10|``. When ``m_other`` is
greater than ``2 * m_current``, ``lead_swap`` is high for one clock, 8 clocks
after the last beat of the block was on ``x_o``. The sums start again after
every block, at ``clear_i``, and whenever ``pol_swap_i`` changes, so a block
never mixes two assignments.

Reset and clear
---------------

Reset and ``clear_i`` clear the slip history, the erase history, the pair
phase and the hold counter. The data buffers are not reset, and the output is
don't-care until ``side_o.valid`` rises. A clear in cycle c0 drops every beat
inside pal, so each beat that entered in cycle c0 or earlier leaves with
``side_o.valid`` low and ``erase_o`` zero.
