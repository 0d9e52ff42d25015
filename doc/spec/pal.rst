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
side_o            out    sideband with ``commit_y`` and ``frame_y`` cleared
stat_o            out    ``lead_swap``, ``ppm_fix`` (pulses), ``ppm_phase`` (level)
================= ====== ===========================================================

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
    side_o     = side_i of cycle c, with commit_y and frame_y set to 0

``o(n)`` and ``z(n)`` are 0 except near a slip, as below. ``D`` is
``link_i.pol_delay`` through one register (values above 32 are taken as
32), and it must only change while the link is down.
The output in every cycle is defined by this formula, including cycles in
which the input beats it draws on were invalid.

Slips
-----

tr inserts or drops one symbol in both received polarizations at once, and
ctl marks it on ``side_i.slip`` at position s (the inserted symbol, or the
first symbol after the dropped one). Because y was sent D symbols late, the D
output pairs just before s would pair an x half from before the slip with a y
half from after it. pal moves the y read point for those pairs.

For output position n let s be the position of the nearest slip mark with
``1 <= s - n <= D`` (a mark counts when ``side_i.valid`` and
``side_i.slip.valid`` are both set). Then:

=================== ====================== ======== ========
Slip                s - n                  o(n)     z(n)
=================== ====================== ======== ========
insert              1 to D                 +1       0
drop                1 to D - 1             -1       0
drop                D                      0        1
none in range                              0        0
=================== ====================== ======== ========

After an insert the pairs in front of the mark skip the inserted y symbol,
and the mark's own pair is erased by tr's erase bit on the x half. After a
drop the y half of pair ``s - D`` was the dropped symbol, so pal erases that
pair. Every other pair stays aligned.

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
dropped one. With D = 0 only the second one remains.

Example at D = 8, a drop marked at s = 100: pairs 93 to 99 read y from 100 to
106 (one behind the normal 101 to 107), pair 92 is erased, and from pair 100
on y is read at n + 8 again. The received y symbol at 100 carries transmitted
y of x position 93, so every pair around the slip is matched.

With D = 0 nothing moves. Two slips closer than D symbols are not handled:
each pair follows only the nearest slip after it, so some pairs between the
two are misaligned.

PPM pair phase
--------------

In PM-2-PPM-QPSK two consecutive symbols form a slot pair. The pair phase
``ppm_phase`` says which output lanes start a pair: lane k of a beat is a
first slot when ``(k + ppm_phase)`` is even. It is kept on the output beats
(``side_o``) and equals the phase that applies to lane 0 of the next beat.

* At every commit (``side_o.commit_x``) the phase is loaded so that the
  commit lane is a first slot, that is with the lane's lowest bit. It only
  matters when the new format is PM-2-PPM-QPSK. A force loads 0.
* At a slip mark the phase toggles. A slip before the commit lane of the same
  beat has no effect.
* The phase is checked by violation counts and corrected as follows.

A slot counts as powered when ``|re| + |im| >= 256`` on the output. For a
hypothesis h (0 or 1), each pair of lanes (k, k+1) inside the beat with
``k + h`` even is a violation in x when both or neither of its x slots are
powered, likewise in y. V(h) is the number of violations in the beat. A beat
is counted when it is valid, every lane is PPM, no lane is erased, it carries
no slip or commit mark, and no force falls in its clock. On a counted beat a
hold counter is incremented when ``V(1 - phase) < V(phase)``, cleared when
``V(1 - phase) > V(phase)`` and kept when they are equal. When it reaches
``cfg.ppm_hold`` the phase toggles (after the marks of the beat then on the
output), ``ppm_fix`` is pulsed for one clock and the counter is cleared.
``ppm_hold = 0`` disables the correction. The counts use the output of the
previous clock, so a correction takes effect one beat after the beat that
completed the hold.

Reset and clear
---------------

Reset and ``clear_i`` clear the slip history, the erase history, the pair
phase and the hold counter. The data buffers are not reset, and the output is
don't-care until ``side_o.valid`` rises. A clear in cycle c0 drops every beat
inside pal, so each beat that entered in cycle c0 or earlier leaves with
``side_o.valid`` low and ``erase_o`` zero. The configuration follows the
generation switch at ``side_o.commit_x`` through ``tdr_gen_track``.

PS-QPSK lead test
-----------------

On a delayed link the polarization assignment also decides which output
leads, and a wrong one pairs symbols 2D apart. In PS-QPSK the transmitted y
of an aligned pair is plus or minus its x, so the square of ``conj(x) * y``
has the same phase for every pair, while pairs of unrelated symbols average
to zero. pal measures this for the current assignment and for the other one
on lane 0 of every output beat, and reports ``lead_swap`` when the other one
is clearly stronger. ctl then flips the assignment.

A beat is checked when ``side_o.valid`` is set, lane 0 is not erased, D is
not 0 and lane 0 is PS-QPSK. With n the position of lane 0, the current pair
is (``x_o[0]``, ``y_o[0]``) and the other pair is (b[n], a[n + D]). For each
pair (u, v):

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

Status of the implementation
----------------------------

Alignment, slip handling, the PPM pair phase with its correction and the
PS-QPSK lead test are complete. The pair phase is a status output only. det
keeps and checks its own copy by the same rules (det.rst), because no port
carries the phase from pal to det.
