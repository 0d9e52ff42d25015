Differential decoder and output (tdr_dif)
=========================================

dif turns the labels from det into data bits with the mappings of *Formats and
bit mapping* and builds the AXI4-Stream beat. Each lane is decoded against the
reference quadrants left by the last lane before it that updates them, so the
differential chain runs across lanes and across beats. The format of each lane
follows the commit mark through ``tdr_gen_track``.

Ports
-----

================= ====== ==========================================================
Port              Dir    Use
================= ====== ==========================================================
dec_i             in     per lane label and reliability from det
erase_i           in     erasure mask
turn_i            in     joint turn J of each lane from cpe, det_latency(N) later
side_i            in     sideband
format_pend_i     in     pending format
cfg_force_i       in     load the pending format at once
axis_valid_o      out    ``m_axis_tvalid``, equal to ``side.valid``
axis_data_o       out    N symbols of 16 bits, lane 0 in bits [15:0]
axis_user_o       out    6-bit user word of the beat
stat_o            out    ``overrun`` and ``erased`` pulses with the output beat
================= ====== ==========================================================

Everything leaves ``dif_latency(N) = 3`` clocks after the beat enters. Lanes
at or above ``side_i.commit_x`` in the commit beat and every later beat use
the pending format.

Quadrants and references
------------------------

From a label the quadrants are ``q_x = {l[1], l[0] ^ l[1]}`` and
``q_y = {l[5], l[4] ^ l[5]}`` (bits of the label l, as in the quadrant table
of *Formats and bit mapping*). A lane updates the references when its format
is not PM-2-PPM-QPSK, or when it is and label bit 3 is set (the lane completes
a pair). Such a lane is an updater.

The references of lane k come from the nearest updater before it, looking
back at most three lanes through lanes k-1, k-2 and k-3 of the stream (the
last three lanes of the previous valid beat continue the current one). If
none of the three is an updater, lane k-3 is used. Gaps of one, two and three
lanes are the only ones that PPM pairs and their slips produce. dif keeps the stored quadrants (below) of the last three lanes of
every valid beat. Reset and ``clear_i`` set them to 0 and mark the lanes as
updaters, so the first symbol is decoded against (0, J) with the J of its own
lane. Invalid beats change nothing.

cpe's joint lock turns y by a quarter turn where J is 1 (*Carrier phase
estimator*, Joint lock), and J reaches dif on ``turn_i`` with its lane. dif
keeps the y reference in the frame of J. It stores the quadrants of a lane as
s_x = q_x and s_y = (q_y - J) mod 4, and turns the stored y quadrant by the J
of the lane that it decodes. With (s_x, s_y) of the reference lane, lane k is
decoded against

* r_x = s_x
* r_y = (s_y + J[k]) mod 4

Where J of the two lanes is the same, r_y is the quadrant of the reference
lane as before. Where it differs, the current y symbol and its reference are
turned alike, so a change of J costs no error. J changes at a switch into or
out of the joint formats whose x/y quarter-turn parity is odd, and when the
joint lock corrects a quarter turn of y. For example, a PM-QPSK lane (J = 0)
with q_y = 1 followed by the first PS-QPSK lane of a switch, with J = 1 and
q_y = 2, gives s_y = 1, r_y = 2 and d_y = 0, where the plain quadrant of the
reference would give d_y = 1. The within-quadrant bits below still follow
q_y as it stands, because det decided the label on the turned symbol.

Bit demapping
-------------

With ``d_x = (q_x - r_x) mod 4``, ``gray(d) = {b0 = d[1] ^ d[0], b1 = d[1]}``
and the within-quadrant bits ``(w0, w1)`` taken from the magnitude bits as in
*Formats and bit mapping* (swapped in odd quadrants), the byte of a lane is:

=============== ==========================================================
Format          Bits [7:0], bit 0 first
=============== ==========================================================
PM-QPSK         gray(d_x), gray(d_y), then 0
PM-16-QAM       gray(d_x), w0_x, w1_x, gray(d_y), w0_y, w1_y
128-SP-QAM      gray(d_x), w0_x, w1_x, gray(d_y), w0_y, then 0
PS-QPSK         gray(d_x), ``((q_y - q_x) mod 4)[1] ^ ((r_y - r_x) mod 4)[1]``,
                then 0
PM-2-PPM-QPSK   on an updater: gray(d_x), label bit 2, gray(d_y), label bit 6,
                then 0. Other lanes: 0
=============== ==========================================================

For example, take a PM-16-QAM lane with label 0x2B after a lane in quadrants
(1, 2). The x signs (1, 1) give q_x = 2, and since q_x is even the magnitudes
(0, 1) give (w0, w1) = (0, 1). The y signs (0, 1) give q_y = 3 with
magnitudes (0, 0). Both quadrant changes are 1, which maps to (b0, b1) =
(1, 0), so the byte is 0x19.

Output beat
-----------

For lane k the 16-bit symbol is:

========= ==================================================================
Bits      Value
========= ==================================================================
7:0       decided bits
11:8      reliability from det, 0 when ``side.acq`` is not ``ACQ_UP``
12        ``side.frame_x.valid`` and k is its lane
13        erase bit of the lane
14        ``side.commit_x.valid`` and k is its lane
15        ``side.slip.valid`` and k is its lane
========= ==================================================================

The user word is:

======= ===============================================================
Bit     Value
======= ===============================================================
0       overrun: ``side.slip.valid`` and ``side.slip_drop``
1       not locked: ``side.acq`` is not ``ACQ_UP``
2       search: ``side.acq`` is ``ACQ_SEARCH`` or ``ACQ_UP``
5:3     format of lane N-1
======= ===============================================================

``axis_valid_o`` is ``side.valid``. Data and user word are driven in every
cycle, and only beats with ``axis_valid_o`` high carry meaning.
``stat_o.overrun`` is the user bit 0 of a valid beat and ``stat_o.erased`` is
set when a valid beat has an erased lane, both in the cycle the beat leaves.

Clear
-----

A clear in cycle c0 drops every beat inside dif, so each beat that entered in
cycle c0 or earlier leaves with ``axis_valid_o`` low and raises no status
pulse.
