Detector (tdr_det)
==================

det decides each aligned, phase-corrected 4D symbol and hands dif a label of
the decided point with a 4-bit reliability. PM-QPSK and PM-16-QAM are rounded
per component (Z4). 128-SP-QAM, the even-parity half of PM-16-QAM, uses the
two-candidate D4 rule, and PS-QPSK the polarization-switched rule after a 45
degree 4D rotation. PM-2-PPM-QPSK first decides the powered slot of each pair
and then its quadrant. det also forms the EVM sums that mon
accumulates.

Ports
-----

================= ====== ==========================================================
Port              Dir    Use
================= ====== ==========================================================
x_i, y_i          in     aligned symbols from cpe
erase_i           in     erasure mask
side_i            in     sideband
format_pend_i     in     pending format
cfg_force_i       in     load the pending format at once
dec_o             out    per lane ``decision_t``: ``label`` and ``reliability``
erase_o           out    erasure mask, delayed
side_o            out    sideband, delayed
evm_o             out    EVM sums of one beat (``evm_t``)
================= ====== ==========================================================

``dec_o``, ``erase_o`` and ``side_o`` leave ``det_latency(N) = 3`` clocks after
the beat enters. Each lane is decided in its format. Lanes at or above
``side_i.commit_x`` in the commit beat and every later beat use the pending
format (``tdr_gen_track``).

Component decisions
-------------------

Each of the four components v (``x.re``, ``x.im``, ``y.re``, ``y.im``, in this
order, 12-bit signed) gives a sign bit ``s = (v < 0)`` and ``a = |v|``
(13 bits, so ``|-2048| = 2048``). In the QPSK formats (PM-QPSK, PS-QPSK) the
magnitude bit is ``m = 0`` and the margin is ``g = a``. In the 16-QAM formats
(PM-16-QAM, 128-SP-QAM):

.. code-block:: text

    m = (a >= 229)
    g = m ? a - 229 : min(a, 229 - a)

The decided level is ``(s ? -1 : 1) * (m ? 3b : b)``. Note that v = 0 decides
positive and that the rule is otherwise symmetric in ``|v|``.

The wrong-way rounding of a component (the second candidate level) is: an
outer level goes to the inner level of the same sign, an inner level with
``a < 229 - a`` flips its sign, and any other inner level goes to the outer
level. In the QPSK formats it is a sign flip. Each of these changes the
parity of the point.

Labels
------

The label holds the decided point, four bits per polarization:

======== ============================================================
Bit      Meaning
======== ============================================================
0        x.re sign
1        x.im sign
2        x.re magnitude (1 for 3b)
3        x.im magnitude
4 to 7   the same for y
======== ============================================================

The magnitude bits are 0 in the QPSK formats. PM-2-PPM-QPSK uses a different
layout, given below.

PM-QPSK and PM-16-QAM
---------------------

The label is ``(s, m)`` of the four components. The margin of the symbol is
``g1``, the smallest of the four margins.

128-SP-QAM
----------

The parity of the rounded point is ``P = XOR over the four components of
(s ^ m)``. When P is 0 the rounded point is the decision. When P is 1, the
component with the smallest margin (the first in the order above on a tie) is
rounded the wrong way. The result is the nearest even-parity point, because
moving one component across its nearest threshold costs the least added
squared distance, proportional to its margin.

With g1 and g2 the smallest and second smallest margins (g2 = g1 when two are
equal), the margin of the symbol is ``g2 - g1`` when P was 1 and ``g1 + g2``
when P was 0. These are the distances, in the same units, to the runner-up
even-parity candidate.

The rounding and the parity correction form a separate module,
``tdr_det_d4``, with the component width and the threshold as parameters, so
that ``make formal`` can prove them against a brute-force search of the lattice.
A bounded proof of depth 3, which reaches every state of the two-stage
pipeline, shows for every input and both QPSK and 16-QAM levels that the
output has even parity, follows the tie rule above and gives the symbol margin
above, with 6-bit components and thresholds 7 and 4. The nearest-point
property is proved over all 256 points with 3-bit components (threshold 2)
and over the minimum of each parity class with 4-bit components
(threshold 5). The same properties run as assertions in a full-width
simulation of 10^6 random symbols.

PS-QPSK
-------

PS-QPSK takes the polarization rule of Practical Detection Schemes for Power
Efficient Modulation Formats (section 3.3). We turn the symbol by 45 degrees
in 4D, which maps our 8-SP-QAM points onto the polarization-switched ones,
and compare ``|I| + |Q|`` of the two rotated polarizations. Leaving out the
common factor ``1/sqrt(2)``, the rotated polarizations are
``u = x + y`` and ``v = x - y`` per component, and

.. code-block:: text

    Su = |x.re + y.re| + |x.im + y.im|
    Sv = |x.re - y.re| + |x.im - y.im|

When ``Sv > Su`` the point is on v: the x signs are those of
``(x.re - y.re, x.im - y.im)`` and y is -x. Otherwise (a tie included) it is
on u: the x signs are those of ``(x.re + y.re, x.im + y.im)`` and y is x. A
zero sum or difference decides positive, as a component does. The label is
that of the decided 8-SP-QAM point, with magnitude bits 0, and its parity is
even by construction. The sums are 13 bits and the totals 14 bits wide, so
nothing is rounded or clipped.

The margin of the symbol is the D4 margin of the previous section, taken with
QPSK levels. It equals the distance from the decided point to the runner-up,
so it does not depend on how ties are broken.

The two rules pick the same point except on exact ties, which is why det
takes the rotated one. Write the correlation of the input with a point c of
signs ``s_c`` (+1 or -1) as ``C(c) = sum of s_c * v_c`` over the four
components. The squared distance to c is ``|v|^2 + 4 * 256^2 - 2 * 256 * C(c)``,
so the nearest point is the one with the largest correlation, and the same
holds after the rotation, which keeps distances. On u the best correlation
is ``Su`` (each sign matched to its component) and on v it is ``Sv``.
Comparing ``Su`` with ``Sv`` and taking the signs of the larger is therefore
the nearest-point decision, and so is the parity-corrected rounding. With the
identity ``|a + b| - |a - b| = 2 * sgn(a) * sgn(b) * min(|a|, |b|)`` we get

.. code-block:: text

    Su - Sv = 2 * (sr * min(|x.re|, |y.re|) + si * min(|x.im|, |y.im|))

where ``sr`` is +1 when x.re and y.re decide the same sign and -1 otherwise,
likewise si. When the rounded point has even parity, sr = si, and both rules
keep the rounded point. When it is odd, sr = -si, and the rotated rule picks
the polarization whose pair has the larger minimum, which flips the component
with the smallest margin, as the D4 rule does. The rules part only where two
candidates are equally near, for example a zero x with an even rounded point
on v, where ``Su = Sv`` sends the rotated rule to u. As a second example,
x = (10, 100), y = (10, -100) has both at the same distance. The D4 rule
flips x.re (first in the order) and decides x = (-1, 1) * 256, while the
rotated rule finds ``Sv = 200 > Su = 20`` with a zero difference on the real
part and decides x = (1, 1) * 256, y = (-1, -1) * 256.

The same relation gives the margin. On u the runner-up is either one sign
flipped on u, at ``2 * 256 * 2 * min(|x.re + y.re|, |x.im + y.im|)`` more
squared distance, or the best point on v, at ``2 * 256 * (Su - Sv)`` more.
In units of ``4 * 256`` that is ``min(|x.re + y.re|, |x.im + y.im|,
(Su - Sv) / 2)``, which equals ``g1 + g2`` or ``g2 - g1`` above, because the
sum of the two smallest of four magnitudes grouped in pairs is the smallest of
the two pair sums and the sum of the two pair minima.

The rotated decision is a separate module, ``tdr_det_ps``, with the component
width as a parameter and the two register stages of ``tdr_det_d4``.
``make formal`` runs it over every input with 5-bit components against a
brute-force search of the eight points. It checks that the decision has even
parity and the largest correlation, that the D4 margin is half the gap to the
second largest, and that the two rules differ only on ties.

PM-2-PPM-QPSK
-------------

pal decides where the slot pairs start and sends the pair phase p of lane 0 of
every beat in ``side_i.pair_phase``. det takes the lane phases from p and the
marks of the beat with the rules of pal (*Polarization aligner*, PPM pair
phase). Marks count only in valid beats. Lane k is a first slot when
``(k + phase_k)`` is even. det keeps no phase of its own. A force, a clear or
a correction by the violation counts of pal therefore reaches det with the
beat it applies to.

The pair of a second-slot lane k is lanes (k-1, k), and for k = 0 the first
slot is lane N-1 of the previous valid beat, which det carries in a register.
Per polarization and slot the energy is ``e = |re| + |im|``, and the second
slot is powered when ``e2 > e1`` (a tie means the first slot). The powered
slot gives the sign bits.

The label of a second-slot lane is:

======== ============================================================
Bit      Meaning
======== ============================================================
0, 1     x.re and x.im signs of x's powered slot
2        x slot (1 when the second slot is powered)
3        1, the pair is complete
4, 5     y.re and y.im signs of y's powered slot
6        y slot
7        0
======== ============================================================

A first-slot lane gets label 0 and reliability 0. The margin of a pair is the
smallest of the slot margins ``|e2 - e1|`` of x and y and the QPSK margins
``a`` of the four components of the powered slots.

Reliability
-----------

The reliability is ``min(15, g >> r)`` of the symbol margin g, with r = 3 in
PM-16-QAM and 128-SP-QAM and r = 4 in the other formats. det does not apply
the acquisition state. dif sets the reliability to 0 while the link is not
up.

EVM sums
--------

For each lane the decided point p has integer components: +/-256 in the
QPSK formats, +/-114 and +/-343 in the 16-QAM formats, and in PPM +/-362 on a
powered slot (with the signs of the lane's own components) and 0 on an empty
one. In PPM a first-slot lane takes its slot decision from its pair when the
pair lies inside the beat. A lane is counted
when the beat is valid, the lane is not erased, and it is not a PPM first
slot at lane N-1 (its pair is decided in the next beat). Per polarization
the sums over counted lanes are

.. code-block:: text

    error_x = sum (x.re - p.re)^2 + (x.im - p.im)^2
    ref_x   = sum p.re^2 + p.im^2

and likewise for y, each 32 bits (they cannot overflow at N = 64). ``evm_o``
is registered and holds the sums of the beat that was on ``dec_o``
``2 + ceil(log4(N))`` clocks earlier (3 clocks at N = 4, 4 at N = 8 and 16,
5 at N = 32 and 64). It is 0 for beats with no counted lane.

Clear
-----

A clear in cycle c0 drops every beat inside det, so each beat that entered in
cycle c0 or earlier leaves with ``side_o.valid`` low and ``erase_o`` zero.
