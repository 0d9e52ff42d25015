Detector (tdr_det)
==================

det decides every aligned, phase-corrected 4D symbol and hands dif a label of
the decided point with a 4-bit reliability. PM-QPSK and PM-16-QAM are rounded
per component (Z4). PS-QPSK and 128-SP-QAM, the even-parity halves of those
two, use the two-candidate D4 rule. PM-2-PPM-QPSK first decides the powered
slot of each pair and then its quadrant. det also forms the EVM sums that mon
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
the beat enters. A clear in cycle c0 drops every beat inside det, so each beat
that entered in cycle c0 or earlier leaves with ``side_o.valid`` low and
``erase_o`` zero. Every lane is decided with its own format: lanes at or above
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

PS-QPSK and 128-SP-QAM
----------------------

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

PS-QPSK in its polarization-switched form is usually decided by a 45 degree
4D rotation followed by comparing ``|I| + |Q|`` of the two rotated
polarizations. On the 8-SP-QAM points this is the same decision as the
nearest even-parity PM-QPSK point above, which needs no rotation.

The rounding and the parity correction form their own module, ``tdr_det_d4``,
with the component width and the threshold as parameters, so that
``make formal`` can prove them against a brute-force search of the lattice.
A bounded proof of depth 3, which reaches every state of the two-stage
pipeline, shows for every input and both QPSK and 16-QAM levels that the
output has even parity, follows the tie rule above and gives the symbol margin
above, with 6-bit components and thresholds 7 and 4. The nearest-point
property is proved over all 256 points with 3-bit components (threshold 2)
and over the minimum of each parity class with 4-bit components
(threshold 5). The same properties run as assertions in a full-width
simulation of 10^6 random symbols.

PM-2-PPM-QPSK
-------------

Lane k of a beat is a first slot when ``(k + phase_k)`` is even. det keeps the
pair phase on its input beats with the rule of pal: in the commit beat the
lanes at or above the commit lane take the commit lane's lowest bit (a force
gives 0), and lanes at or above a slip mark toggle. A slip before the commit
lane in the same beat does not affect the lanes from the commit lane on. The
phase of lane N-1 carries into the next valid beat, and reset and
``clear_i`` set it to 0.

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
smallest of ``|e2 - e1|`` for x and y and the four ``a`` values of the
powered slots.

det checks its pair phase by the violation counts of pal.rst, computed from
its own energies (a slot is powered when ``e >= 256``), on beats that are
valid, all PPM, free of erasures, slip and commit marks, and not in a force
cycle. The hold is fixed at 16 beats. The counts of beat c are compared in
cycle c + 2 with the phase that beat was decided with. A correction toggles
the phase that the input beat of cycle c + 2 leaves behind (after its own
marks), so it takes effect from the beat of cycle c + 3. The two beats
already in flight keep the old phase.

Reliability
-----------

The reliability is ``min(15, g >> r)`` of the symbol margin g, with r = 3 in
PM-16-QAM and 128-SP-QAM and r = 4 in the other formats. det does not apply
the acquisition state; dif sets the reliability to 0 while the link is not
up.

EVM sums
--------

For every lane the decided point p has integer components: +/-256 in the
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

Status of the implementation
----------------------------

All five formats are implemented as above.
