Formats and bit mapping
=======================

The receiver carries five formats. Each one maps a group of data bits onto a
4D symbol (one complex value per polarization) and encodes part of those bits
differentially, so that the phase and polarization ambiguities left by the
blind estimators cost only a few symbol errors. The tables here are the
transmitter's and the receiver's common definition. The channel model's
transmitters, the bit-exact model and the RTL (det and dif) all follow them.

The mapping works on the aligned 4D symbol sequence, that is before the
transmitter delays y by the link's polarization delay D and after pal has
removed it. Symbol k of x and symbol k of y form 4D symbol k.

The rules follow Practical Detection Schemes for Power Efficient Modulation
Formats (section 2.1 for the differential encoding, section 3.3 for the
detection), and the quadrant partition of 16-QAM follows A New Algorithm for
16QAM Carrier Phase Estimation Using QPSK Partitioning (section 2).

Constellations
--------------

Every format has the same mean power per polarization (131072 in the symbol
scale of the equalizer output). The points are given per real component.

============== ============ ========================================================
Format         Bits         Points per polarization
============== ============ ========================================================
PM-QPSK        4            component +/-256
PM-16-QAM      8            component +/-b or +/-3b, b = 256/sqrt(5) = 114.4907
PS-QPSK        3            PM-QPSK points with even parity (8 points in 4D)
128-SP-QAM     7            PM-16-QAM points with even parity (128 points in 4D)
PM-2-PPM-QPSK  6 per pair   one slot of a pair at +/-362.0387 (256*sqrt(2)), the
                            other slot 0
============== ============ ========================================================

The transmitter uses the exact real values. The receiver decides with the
integer thresholds 0 and +/-229 (2b rounded) in PM-16-QAM and 128-SP-QAM and
with 0 in the other formats. Where the receiver needs integer points (the EVM
sums of det) it uses 256, 114, 343 and 362.

Quadrants and labels
--------------------

Every format is built from one quadrant index per polarization. A complex
point with sign bits ``s_re`` and ``s_im`` (1 for a negative component) lies in
quadrant ``q``, counted counter-clockwise from the first:

=== ============ ======== ========
q   Quadrant     s_re     s_im
=== ============ ======== ========
0   (+, +)       0        0
1   (-, +)       1        0
2   (-, -)       1        1
3   (+, -)       0        1
=== ============ ======== ========

So ``q[1] = s_im`` and ``q[0] = s_re ^ s_im``. A rotation of the point by
+pi/2 adds 1 to q (mod 4).

The quadrant change ``d = (q_k - q_ref) mod 4`` carries a Gray-coded bit pair
(b0, b1):

=== ==== ====
d   b1   b0
=== ==== ====
0   0    0
1   0    1
2   1    1
3   1    0
=== ==== ====

In logic, ``d[1] = b1``, ``d[0] = b1 ^ b0``, and back ``b1 = d[1]``,
``b0 = d[1] ^ d[0]``.

A 16-QAM point also carries two bits (w0, w1) that say where it sits inside
its quadrant. We rotate the point by -q*pi/2 into quadrant 0, where it becomes
(a, c) with a and c in {b, 3b}. Then ``w0 = 1`` when a = 3b and ``w1 = 1``
when c = 3b. Rotating a point by pi/2 changes q and leaves (w0, w1) alone,
which is what makes these two bits rotation invariant. With the magnitude bits
``m_re`` and ``m_im`` of the point (1 for 3b), w0 is ``m_re`` in even quadrants
and ``m_im`` in odd ones, and w1 is the other.

======= ===================== ============
q       Point from (a, c)     (w0, w1)
======= ===================== ============
0       (a, c)                (m_re, m_im)
1       (-c, a)               (m_im, m_re)
2       (-a, -c)              (m_re, m_im)
3       (c, -a)               (m_im, m_re)
======= ===================== ============

Bit order
---------

Data bits enter the transmitter and leave the receiver as a stream. Each 4D
symbol (each slot pair in PM-2-PPM-QPSK) takes its bits from the stream LSB
first, and at the output they sit in bits [7:0] of the symbol's tdata with
the first bit in bit 0. Unused bits are 0. Bit ``bn`` below is bit n of that
byte.

Differential reference
----------------------

Transmitter and receiver keep one reference quadrant per polarization,
``r_x`` and ``r_y``. Every format uses them and updates them with the
quadrants it sends. Both start at 0, in the transmitter when it starts and
in the receiver (dif) at reset and at a datapath clear.

At a generation switch the references are kept. The first symbol of the new
format is encoded and decoded against the quadrants that the old format left,
so a switch costs no error and needs no agreement on a restart point. For
example, after a PM-QPSK symbol in quadrants (3, 1) the first PM-16-QAM symbol
is differenced against x in quadrant 3 and y in quadrant 1.

In PS-QPSK and 128-SP-QAM the receiver's joint lock turns y by a quarter turn
where the x/y parity is odd, and the turn changes at a switch into or out of
those formats whenever the carrier left y a quarter turn from x. The receiver
therefore keeps ``r_y`` in the frame of that turn and turns it together with
the y symbol (*Differential decoder*, Quadrants and references), so such a
switch costs no error either. The transmitter does nothing for it.

The references step on every symbol that the receiver outputs, erased ones
included, and in PM-2-PPM-QPSK once per pair. A timing slip therefore costs
a few symbol errors at most (the polarization aligner specification gives
the count for an insert and a drop under Slips).

PM-QPSK
-------

Per polarization two bits select the quadrant change.

============ ===================================
Byte bits    Use
============ ===================================
b0, b1       x: quadrant change d_x
b2, b3       y: quadrant change d_y
============ ===================================

The transmitter sends ``q_x = (r_x + d_x) mod 4`` at (+/-256, +/-256) with the
signs of the quadrant table, likewise y, and sets ``r_x = q_x``,
``r_y = q_y``. The receiver takes ``d_x = (q_x - r_x) mod 4`` from its decided
signs.

Example from reset (r_x = r_y = 0):

====== ===== ===== ================ ================
Byte   q_x   q_y   x                y
====== ===== ===== ================ ================
0x6    3     1     (256, -256)      (-256, 256)
0xF    1     3     (-256, 256)      (256, -256)
0x0    1     3     (-256, 256)      (256, -256)
0x9    2     2     (-256, -256)     (-256, -256)
====== ===== ===== ================ ================

A rotation of x alone by pi/2 from some symbol on adds 1 to every following
q_x. Only the first difference across the step is wrong, so one symbol is in
error.

PM-16-QAM
---------

Per polarization two bits select the quadrant change, as in PM-QPSK, and two
bits select the point inside the quadrant.

============ ===================================
Byte bits    Use
============ ===================================
b0, b1       x: quadrant change d_x
b2, b3       x: w0, w1
b4, b5       y: quadrant change d_y
b6, b7       y: w0, w1
============ ===================================

The quadrant-0 point is ``(a, c) = ((1 + 2*w0)*b, (1 + 2*w1)*b)``, rotated by
``q*pi/2`` into quadrant q. Example from reset, in units of b:

====== ===== ===== ============ ============
Byte   q_x   q_y   x            y
====== ===== ===== ============ ============
0x00   0     0     (1, 1)       (1, 1)
0x2D   1     3     (-3, 3)      (1, -1)
0xE4   1     2     (-1, 3)      (-3, -3)
0x1B   3     3     (3, -1)      (1, -1)
====== ===== ===== ============ ============

Neighbours inside a quadrant differ in one of w0 and w1, and neighbours across
a quadrant border have the same (w0, w1) and a quadrant change one Gray step
off, so a nearest-neighbour error costs one bit in the absolute mapping.

128-SP-QAM
----------

128-SP-QAM is PM-16-QAM restricted to even parity. Number the levels -3b, -b,
b, 3b as 0 to 3. The parity of a 4D point is the sum of its four level numbers
mod 2, which is the XOR over the four components of ``s ^ m`` (sign bit and
magnitude bit). The parity of one polarization is ``w0 ^ w1 ^ q[0]``.

The mapping is the PM-16-QAM one with y's w1 not sent as data. The transmitter
sets it to make the parity even::

  w1_y = w0_x ^ w1_x ^ w0_y ^ q_x[0] ^ q_y[0]

============ ===================================
Byte bits    Use
============ ===================================
b0, b1       x: quadrant change d_x
b2, b3       x: w0, w1
b4, b5       y: quadrant change d_y
b6           y: w0
============ ===================================

The receiver demaps the decided even-parity point in the same way as
PM-16-QAM and drops w1_y. Example from reset, in units of b:

====== ===== ===== ====== ============ ============
Byte   q_x   q_y   w1_y   x            y
====== ===== ===== ====== ============ ============
0x00   0     0     0      (1, 1)       (1, 1)
0x2D   1     3     0      (-3, 3)      (1, -1)
0x64   1     2     1      (-1, 3)      (-3, -3)
0x1B   3     3     1      (3, -1)      (3, -1)
====== ===== ===== ====== ============ ============

A pi/2 rotation of one polarization moves the signal to the odd half. cpe's
joint lock detects that by parity and rotates y back, so det and dif only see
rotations by (k_x, k_y) quarter turns with k_x + k_y even. These keep the
parity and the quadrant differences absorb them.

PS-QPSK
-------

We send PS-QPSK as its 8-SP-QAM form: PM-QPSK points with even parity. Since
the parity of a QPSK quadrant is q[0], even parity means ``q_y - q_x`` is 0 or
2. The difference selects one of the two polarizations of the equivalent
polarization-switched form, so we call ``p = (q_y - q_x)[1]`` the polarization
bit of the point. Both the polarization and the phase are encoded
differentially.

============ ===================================
Byte bits    Use
============ ===================================
b0, b1       quadrant change d of x
b2           change of the polarization bit
============ ===================================

The transmitter computes::

  p_ref = ((r_y - r_x) mod 4)[1]
  q_x   = (r_x + d) mod 4
  q_y   = (q_x + 2 * (p_ref ^ b2)) mod 4

and sends both at (+/-256, +/-256). The receiver decodes
``d = (q_x - r_x) mod 4`` and
``b2 = ((q_y - q_x) mod 4)[1] ^ ((r_y - r_x) mod 4)[1]``. After a switch from
a format that left r_y - r_x odd, the same formula gives p_ref on both sides.

Example from reset:

====== ===== ===== ================ ================
Byte   q_x   q_y   x                y
====== ===== ===== ================ ================
0x4    0     2     (256, 256)       (-256, -256)
0x3    2     0     (-256, -256)     (256, 256)
0x5    3     3     (256, -256)      (256, -256)
0x0    3     3     (256, -256)      (256, -256)
====== ===== ===== ================ ================

After cpe's joint lock the remaining ambiguities are quarter turns
(k_x, k_y) with k_x + k_y even. A half turn of one polarization is the swap of
the two switched polarizations, and (1, 3) is that swap with a common quarter
turn. Each of them shifts q_x by a constant and p by a constant, so only the
symbol at the step is in error. An exchange of the x and y outputs of the
equalizer is not absorbed, and pal resolves it with its lead test.

PM-2-PPM-QPSK
-------------

Two consecutive symbols form a slot pair, and each polarization places a
QPSK symbol in one of the two slots and leaves the other empty. x and y can
therefore be powered in the same slot or in different ones. A pair carries
three bits per polarization: a slot bit, sent as it is, and a quadrant
change against the powered slot of the previous pair.

============ ===================================
Byte bits    Use
============ ===================================
b0, b1       x: quadrant change d_x
b2           x: slot (0 first, 1 second)
b3, b4       y: quadrant change d_y
b5           y: slot
============ ===================================

The first slot of a pair is at an even offset from the frame start, because a
frame holds whole pairs (the frame length must be even). The transmitter
sends x at quadrant ``q_x = (r_x + d_x) mod 4`` with components +/-362.0387 in
the slot chosen by b2 and 0 in the other, likewise y, and updates the
references once per pair.

The receiver decides the pair after its second slot has arrived. All six bits
leave on the output lane of the second slot, and the first slot's lane carries
no bits (tdata[7:0] = 0). Example from reset:

====== ================================ ================================
Byte   x (first slot, second slot)      y (first slot, second slot)
====== ================================ ================================
0x24   (0, 0), (362, 362)               (0, 0), (362, 362)
0x0B   (-362, -362), (0, 0)             (-362, 362), (0, 0)
====== ================================ ================================

A quarter turn of one polarization is absorbed by the quadrant change. It
costs at most two pairs, because a step between the two slots of a pair can
fall between the powered slots of x and y. The pair phase toggles at every
timing slip, and the receiver follows it at the slip mark, so a slip breaks
only the pair it falls in.

Rotation summary
----------------

============== ======================================== ==============================
Format         Ambiguity seen by det and dif            Cost
============== ======================================== ==============================
PM-QPSK        any quarter turns (k_x, k_y)             one symbol per step
PM-16-QAM      any quarter turns (k_x, k_y)             one symbol per step
128-SP-QAM     (k_x, k_y) with k_x + k_y even           one symbol per step
PS-QPSK        (k_x, k_y) with k_x + k_y even           one symbol per step
PM-2-PPM-QPSK  any quarter turns, pair-phase flip       two pairs per step
============== ======================================== ==============================
