Carrier phase estimator
=======================

``tdr_cpe`` removes the carrier phase left after foe's ramp with a parallel
feed-forward Viterbi-and-Viterbi estimator. For every symbol we sum the fourth
powers over a window centred on it, take the angle, divide by four, and unwrap
the result against the previous symbol. The windows cross lane and beat
boundaries, so the unit keeps a look-ahead of 128 symbols, and the latency is
set by the longest window. cpe also counts cycle slips and returns the total
carrier phase (foe ramp plus its own estimate) of the equalizer's update lanes.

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
``stat_o``          out        ``locked`` level, ``slip_x`` and ``slip_y`` pulses
==================  =========  =========================================================

Configuration
-------------

===================  ====  ==============================================================
Field                Bits  Meaning
===================  ====  ==============================================================
``window``           9     window length W in symbols, 0 is read as 1 and above 256 as 256
``window_fine``      9     window of the second partitioning stage (not built yet)
``slip_threshold``   16    unwrap step, in phase units, above which a slip is counted
===================  ====  ==============================================================

Latency
-------

With TQ = ceil(log2(N)/2),

    cpe_latency(N) = 30 + TQ + 128/N

which is 63, 48, 40, 37 and 35 clocks for N = 4, 8, 16, 32 and 64. Data, erase
mask, ramps and sideband entering in clock c leave in clock c + cpe_latency(N).
Only the rotation changes the data, and only a clear changes the sideband
(see Clear).

Positions
---------

Lane L of the beat entering cpe in clock c has position n = N*c + L. Every
clock is a position, whether the beat is valid or not, so windows and the
unwrap run over clocks, and an invalid beat simply contributes nothing.

Fourth power
------------

Each symbol gives v[n] with exactly the arithmetic and the format-dependent
selection of foe (foe.rst, Fourth power), for both polarizations separately. v
is zero when the symbol is not selected, when the lane is erased, when the beat
is invalid, and for beats that entered at or before a clear (below). The
format of a lane follows the generation rule at ``commit_x`` of the input beat.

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
force in clock t applies from the beat that entered in clock
t - cpe_latency(N) + 24, and for ``slip_threshold`` from the beat that entered
in clock t - cpe_latency(N) + 4.

Angle and quarter
-----------------

theta[n] is the CORDIC angle of S[n] (foe.rst, Angle, with 21-bit inputs held
in 23 bits). The estimate is valid when S[n] is not (0, 0). Then

    e[n] = ((theta[n] + 32768) mod 2^16, read as signed 16-bit) >>> 2

so e lies in -8192 to 8191 (-pi/4 to pi/4). The added half turn removes the
pi of the QPSK fourth power, whose points (+/-256, +/-256) give v = (-256, 0).
An invalid estimate has e[n] = 0.

Unwrap
------

The unwrap decides each symbol against the one before it, position by
position across lanes and beats. With e[n-1] of the previous position (lane
N-1 of the previous clock for lane 0):

* diff = e[n] - e[n-1]
* if both estimates are valid, c[n] = -1 when diff >= 8192, +1 when
  diff < -8192, and 0 otherwise; if either is invalid, c[n] = 0
* step[n] = diff + 16384*c[n], always within -8192 to 8192
* M[n] = (M[n-1] + c[n]) mod 4
* phi[n] = (e[n] + 16384*M[n]) mod 2^16

M and the previous estimate start at 0 and invalid. The RTL forms the running
M of a beat with a prefix tree over the lanes, and only M and the last
estimate carry from one beat to the next.

The output symbol is the input symbol derotated by phi[n] through tdr_rotate,
and the total carrier phase of the symbol is

    total[n] = (ramp[n] + phi[n]) mod 2^16

with the ramp of its polarization.

Cycle slips
-----------

A slip is counted at position n when both estimates are valid, the beat is
valid, and ``|step[n]|`` > ``slip_threshold``. A threshold of 8192 or more counts
nothing. ``stat_o.slip_x`` (``slip_y``) is high in the clock that a beat with
at least one counted slip in x (y) leaves cpe.

The invariant is that ``|phi[n] - phi[n-1]|``, taken modulo 2^16 as a signed
value, is at most 8192 (pi/4) except at a counted slip. It is a concurrent
assertion in the RTL.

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
                   in the relative x/y phase        (the joint x/y lock is not built)
128-SP-QAM         visible as odd D4 parity         unwrap steps above the threshold
                                                    (the parity lock is not built)
=================  ===============================  =================================

Lock
----

``stat_o.locked`` is registered. It goes high in the clock after the 256th
valid beat in a row without a counted slip has left cpe, and low in the clock
after a valid beat with a slip leaves. Reset and clear restart the count.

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

* ``phase_x_o[u]`` = total_x[N*c + k_u]
* ``phase_y_o[u]`` = total_y[N*c + k_u - D]
* ``phase_valid_o`` = ``side_i.valid`` of the beat that entered in clock c,
  forced low when a clear came in clocks c to t - 1

D is ``link_i.pol_delay``, registered, with values above 32 read as 32. The
returned phases are in the transmitted polarizations, and the equalizer maps
them to its outputs with the polarization assignment.

Clear
-----

``clear_i`` in clock c0 drops every beat inside cpe and returns the state to
its reset value. With L = cpe_latency(N), the beats that entered in clocks
c0 - L + 1 to c0 leave in clocks c0 + 1 to c0 + L with ``side_o.valid`` low and
``erase_o`` zero, and their data is don't-care. Their other sideband fields
(marks, ``acq`` and slip) pass unchanged, because the generation trackers have
already acted on the marks. A dropped beat counts no slip, so it raises no
``slip_x`` or ``slip_y`` pulse and adds nothing to the lock count, which
restarts at c0. Its phase return is dropped as well, so ``phase_valid_o`` is
low for every return of a beat that entered in clock c0 or earlier and is read
after c0. Every beat that entered in clock c0 or earlier contributes v = 0 to the
windows of later beats, as the positions before reset do. The unwrap of a beat
takes place L - 4 clocks after it entered, and a dropped beat that reaches it
after c0 is derotated by 0 and leaves M at 0, so the first beat after the clear
sees an invalid predecessor and M = 0. The generations held by the trackers
are kept. For example, at N = 8 (L = 48) with a clear in clock 100, the beats
that entered in clocks 53 to 100 leave invalid in clocks 101 to 148, and the
beat entering in clock 101 leaves in clock 149 as the first beat after a reset
would.

Formats
-------

=================  ==================================================================
Format             Built
=================  ==================================================================
PM-QPSK            complete
PS-QPSK            V&V per polarization. The joint x/y lock and the relative phase
                   psi are not built.
PM-16-QAM          first stage of the QPSK partitioning (ring-selected V&V). The
                   second stage over ``window_fine`` is not built.
128-SP-QAM         as PM-16-QAM. The parity-based joint lock is not built.
PM-2-PPM-QPSK      V&V over powered slots, with the empty slot of each pair dropped
                   by its power
=================  ==================================================================

Storage
-------

The prefix sums of v (21 bits for each of the four components of a lane) are
kept for the two window edges, and the data, erase mask and ramps for the
look-ahead. Each store is built from ping-pong pairs of one-port RAMs through
``tdr_ram_sp``. One pair is written in the clock the beat arrives and the other
one clock later, so that every clock one RAM of each parity is free and any
two neighbouring beats can be read. The fixed data delay needs one pair.

=====  =================  =================  =================  ==========
N      lead edge          trail edge         data               total
=====  =================  =================  =================  ==========
4      4 x 17 x 336       4 x 34 x 336       2 x 29 x 324       87 kbit
8      4 x 9 x 672        4 x 18 x 672       2 x 22 x 648       101 kbit
16     4 x 5 x 1344       4 x 10 x 1344      2 x 18 x 1296      127 kbit
32     4 x 3 x 2688       4 x 6 x 2688       2 x 16 x 2592      180 kbit
64     4 x 2 x 5376       4 x 4 x 5376       2 x 15 x 5184      285 kbit
=====  =================  =================  =================  ==========

Each entry is RAMs x rows x bits. A lead row holds the four 21-bit prefix sums
of every lane, and a data row holds both symbols, both ramps and the erase bit
of every lane.
