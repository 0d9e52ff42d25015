Control unit (tdr_ctl)
======================

ctl sits beside the one-clock tag stage between tr and eq. Every beat that
leaves tr is tagged by ctl in the next clock with its sideband: the commit
token, the frame marks of both polarizations, the slip mark and the
acquisition state. To place those marks ctl counts symbols, tracks frame
starts from the framer's reports and the slips that tr reports, and runs the
acquisition sequencer that brings the link up. It also holds the pending
generation of the configuration and decides when a switch may be armed.

In this document N is ``SYM_PER_CLK``, D is ``link.pol_delay``, R is
``link.report_delay`` and the latency functions are those of ``tdr_pkg``. Two
derived numbers are used throughout:

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - L_OUT
     - eq + pal + foe + cpe + det + dif latencies
     - clocks from a beat on ``side_o`` to the same beat on the output stream
   * - K
     - R + L_OUT + 1
     - beats from the output beat a report names back to the beat ctl
       processes when the report arrives

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``tr_valid_i``, ``slip_i``
     - in
     - the beat leaving tr in this clock and its slip report
   * - ``side_o``
     - out
     - sideband of the beat on the eq input (registered, one clock after tr)
   * - ``frame_valid_i``, ``frame_number_i``, ``frame_lane_i``
     - in
     - frame start report from the framer
   * - ``*_stat_i``
     - in
     - unit status (locks, loss of signal, track loss, singularity, lead
       swap, overrun)
   * - ``det_side_i``
     - in
     - sideband at the det output, used to see the token leave
   * - ``shadow_i``, ``link_i``
     - in
     - shadow configuration and link settings from csr
   * - ``cmd_i``
     - in
     - single-clock commands from csr (``ctl_cmd_t``)
   * - ``cfg_pend_o``
     - out
     - pending generation, registered
   * - ``cfg_load_o``
     - out
     - beat strobe for fe and tr, high in the clock the token is on ``side_o``
   * - ``cfg_force_o``
     - out
     - loads ``cfg_pend_o`` into every unit at once
   * - ``clear_o``
     - out
     - datapath clear, one clock, at a soft restart
   * - ``fe_clear_o``
     - out
     - ``fe_clear_copies(N)`` copies of ``clear_o`` for fe, one for each
       group of 8 samples, always equal to it
   * - ``acquire_o``
     - out
     - one clock when acquisition starts, tr presets its timing phase
   * - ``pol_swap_o``
     - out
     - polarization assignment, 1 when eq output 1 carries transmitted x
   * - ``eq_start_o``
     - out
     - eq's initial set (``eq_start_e``) for the beat on ``side_o`` (see
       Acquisition escape)
   * - ``sym_count_o``
     - out
     - symbol index of lane 0 of the beat on ``side_o``
   * - ``status_o``
     - out
     - levels and event pulses for csr and mon (``ctl_status_t``)

Every output is a register. All state resets on ``rst_ni`` and nothing relies
on an initial value.

Clocks and symbol index
-----------------------

We call the clock in which a beat leaves tr the processing clock of that beat.
ctl computes the beat's sideband in that clock and presents it on ``side_o``
in the next one, together with the beat on the eq input. A beat is valid when
``tr_valid_i`` is high and ``clear_o`` is low.

The symbol index S of lane 0 of a valid beat is N times the number of valid
beats processed before it since reset or the last soft restart, modulo 2^48.
``sym_count_o`` shows S of the beat on ``side_o``. In a clock where ``side_o``
is not valid it shows the index that the next valid beat will get. Lane L of
the beat has index S + L.

Valid beats are contiguous, because tr raises its valid once after reset or
a clear and keeps it high. ctl relies on this when it converts a framer report
to an index.

Slips
-----

A slip report (``slip_i.valid``) names the lane l of the beat in its
processing clock, and its index is s = S + l. The two directions are defined
as follows:

- An insert at s means lane l holds an inserted symbol. The transmitted symbol
  that would have been at s moves to s + 1, and everything after it moves one
  index later.
- A drop at s means one transmitted symbol was removed just before lane l. The
  symbol at s is the one that followed the dropped symbol, and everything after
  it moves one index earlier.

A slip moves the mark of a frame start p (an index) that lies in the same
beat or later as follows.

.. list-table::
   :header-rows: 1

   * - slip
     - condition
     - mark
   * - insert at s
     - p >= s
     - p + 1
   * - drop at s
     - p > s
     - p - 1
   * - either
     - otherwise
     - p

A start on the dropped symbol itself (p = s) has lost its first symbol, and
its mark goes on the symbol that followed, at s. The start after it is still
counted from p and moves one earlier like any later start. In short, each
start after the slip moves by one, and only the mark of a start on a dropped
symbol stays put.

The slip mark on ``side_o`` is a copy of ``slip_i`` (valid, lane, drop) for
the same beat, with lane 0 when no slip is reported. Every mark that is not
set carries lane 0.

Frame tracker
-------------

Prediction
~~~~~~~~~~

The tracker keeps, for each polarization, the next predicted frame start and
its frame number. It holds the start as a countdown c, the distance in symbols
from lane 0 of the beat being processed, to avoid a 48-bit comparison per
beat. In the processing clock of each valid beat, for the x tracker and then
the same way for the y tracker:

1. The mark position m is c moved by the beat's slip as in the table above,
   with p - s taken as c - l. In the beat right after a start, c is far
   beyond the beat and no start is due.
2. If 0 <= m < N, the start is in this beat. The frame mark of that
   polarization is set on lane m, the frame number increments, and c
   increases by the frame length (below).
3. If c < 0 the start has been missed (possible only after a report that broke
   the limits below). No mark is set, but the number increments and c
   increases by the frame length, as in step 2.
4. If the beat has a slip, c increases by one for an insert or decreases by
   one for a drop, whatever the lane, because the next start always lies
   after the slip.
5. c decreases by N for the next beat.

For example, with N = 8 and a frame length of 2048, a start predicted at lane
2 of a beat with a drop at lane 6 is marked on lane 2, and the next start is
predicted 2047 symbols later.

Frame numbers are 16 bits and wrap. The frame length is ``frame_len`` of the
generation that the frame following the start belongs to. The x tracker uses
the active generation's length, or the pending one's at the start where the
token is inserted. The y tracker keeps a copy of the length, which
switches at the y start that carries ``commit_y``. A force (below) sets both
lengths at once.

Frame marks are set only while the state is ACQ_UP. The trackers hold no
prediction outside ACQ_UP, and the first report in ACQ_SEARCH anchors them.

Reports
~~~~~~~

A report (``frame_valid_i``) in clock t names frame n starting at lane L of
the output beat that was presented R clocks earlier. That output beat was
processed by ctl K clocks before t, and its lane L carries the transmitted x
symbol that had lane L there, because pal keeps x on its own beat and lane.
So the report's start index is

    P = S(t) - N*K + L

where S(t) is the index of lane 0 of the beat processed in clock t. The next
start that the report implies is frame n + 1 at

    c_report = P + frame_len + I - Dr

where I and Dr count the inserts and drops with index after P (below) in
beats processed from the reported beat up to and including the beat of clock
t + 3. A slip index s is after P when (s - P) mod 2^48 lies in 1 to 2^47 - 1.
Slips in the beats of clocks t + 1 to t + 3 always count, and the slip of
the beat of clock t + 4 is applied by the normal per-beat rule.

In the processing clock t + 4 (``REPORT_STAGES`` = 4) ctl compares the
implied start, as a countdown from that beat before its own slip, and number
n + 1 with the x prediction held at the start of that clock. The report
agrees with a prediction when both the start and the number are equal. A
report whose start P holds a recorded drop (a drop at s = P) is ambiguous,
because the frame may have lost its first symbol (see Ambiguous reports), and
it also agrees with the x prediction when that lies one symbol earlier than
its implied start.

- In ACQ_SEARCH a report that is neither ambiguous nor stale anchors both
  trackers and the state moves to ACQ_UP. No mismatch is counted. A report is
  stale when the state was ACQ_RESET or ACQ_TIMING in any of the K + 4 clocks
  before its compare clock, because the beat it names may then have been
  processed before the timing loop locked (see Track loss). An ambiguous or
  stale report anchors nothing and the state stays in ACQ_SEARCH, but the
  search time of rule 6 (Acquisition sequencer) starts again from zero.
- In ACQ_UP a report that agrees with the x prediction changes nothing, and
  it drops the candidate (below) if one is held.
- In ACQ_UP a report that does not agree with the x prediction pulses
  ``report_mismatch``. If a candidate is held and the report agrees with it,
  the report confirms the candidate. Both trackers are then re-anchored with
  number n + 1, x to the confirmed start and y to that start plus D, the
  candidate is dropped and a pending arm is cancelled. Otherwise the report
  becomes the candidate, replacing any candidate held, and the trackers,
  their marks and a pending arm stay as they were.
- In any other state the report is ignored.

The candidate is a third prediction of the x start that produces no marks.
It is anchored to the implied start and number n + 1 in the same way as the
x tracker, advanced by each valid beat with the same rules (steps 1 to 5)
and dropped at a soft restart and whenever the state is not ACQ_UP. Its frame
length is the x length held at the start of each clock, so the pending length
of an armed frame reaches the candidate only after the token has been
inserted. A candidate taken from an ambiguous report is itself ambiguous.

A report agrees with the candidate when the numbers are equal and one of
these holds. The confirmed start is the one given in the last column.

.. list-table::
   :header-rows: 1

   * - report
     - candidate
     - candidate start against the implied start
     - confirmed start
   * - not ambiguous
     - not ambiguous
     - equal
     - the implied start
   * - ambiguous
     - not ambiguous
     - equal
     - the implied start
   * - ambiguous
     - not ambiguous
     - one symbol earlier
     - the candidate start, one symbol before the implied start
   * - not ambiguous
     - ambiguous
     - equal or one symbol later
     - the implied start

An ambiguous report does not agree with an ambiguous candidate. The start
that a confirmation anchors therefore comes from a report or a candidate that
was not ambiguous, and it is exact.

A single wrong report costs one mismatch and moves nothing. When the framer
settles on a different alignment, its first two reports each count a
mismatch and the second moves the trackers. Two wrong reports that do not
agree with each other count two mismatches and move nothing, and the second
one is held as the candidate. The mismatch count is always the number of
reports that disagreed with the x prediction.

When a report anchors the trackers, the beat of clock t + 4 is still
processed with the old prediction. The trackers take the implied starts,
moved on by that beat and its slip, at the start of clock t + 5, so the first
mark that can move is on ``side_o`` in clock t + 6. Both clocks, t + 4 and
t + 5, refuse arms. A candidate is taken at the start of clock t + 5 in the
same way, and it refuses no arm.

A report whose compare beat is the beat right after a predicted start does
not agree with that prediction, because within the limits below its implied
start lies at least K + 3 beats after the reported one.

Slip history
~~~~~~~~~~~~

A late report must see the slips after its start. ctl keeps the last eight
slips (index and direction, ``SLIP_HISTORY``) for it in a history that a soft
restart or reset empties. At the specified rate offset of at most 50 ppm tr
slips at most once in 20,000 symbols, so eight slips cover a report window of
160,000 symbols. Software must keep N * K at or below that (report_delay up
to 2,372 clocks at N = 64, where L_OUT is 127).

The report looks into the history in clock t + 1, where it holds the last
eight slips of the beats processed up to and including clock t. The slips of
the beats of clocks t + 1 to t + 3 are counted on top of those, so a report
counts at most eleven slips: the history entries after P and every slip of
those three beats. If more than eight slips with index after P lie in beats
up to clock t, the oldest of them are lost. The report then counts mismatches
and can re-anchor the trackers to a start that is off by the lost slips,
until later reports put it right.

An entry also leaves the history at the end of the clock in which bit 46 of
the index of the processed beat (``sym_count_o`` one clock later) changes for
the second time since the entry was recorded. So an entry stays at least
2^46 symbols, far longer than any report window, and is always younger than
2^47 symbols. An older entry would pass the modular test above as a slip
after P on a link that has not slipped for about an hour and a half at the
full symbol rate.

Example (N = 8, K = 174, frame length 16384): a report of frame 7 at lane 3
arrives while ctl processes the beat with S = 80000, so P = 80000 - 1392 + 3 =
78611. A drop at index 79600 and an insert at 79700 are in the history and
the beats of the next three clocks carry no slip, so frame 8 is expected at
78611 + 16384 + 1 - 1 = 94995.

Ambiguous reports
~~~~~~~~~~~~~~~~~

A report cannot tell a drop of the frame's first symbol from a drop just
before the frame, and the next start differs by one symbol between the two.
Take N = 8, frame length L and a drop recorded at index 5000:

- If frame 7 started on the dropped symbol, its first symbol is gone and
  5000 holds its second one. Frame 8 starts at 5000 + L - 1.
- If frame 7 started on the symbol after the dropped one, 5000 holds its
  first symbol. Frame 8 starts at 5000 + L.

In both cases the framer reports frame 7 at index 5000 (in the first case
when it accepts the header without its first symbol), and the slip history
holds the same drop at 5000. Nothing that ctl receives tells the two apart,
so no rule that uses the report alone can anchor exactly. The implied start
of an ambiguous report is therefore taken as the second reading (a drop just
before the frame), and ctl uses it only where a prediction made before the
drop settles the question:

- The trackers and the candidate follow a start from before the drop. The
  tracker marks a start on a dropped symbol on the symbol that followed, at
  s, and predicts the next start one symbol earlier than the implied start of
  an ambiguous report. That is why an ambiguous report also agrees with a
  prediction or a candidate one symbol earlier, and why such a confirmation
  anchors on the candidate's start.
- In ACQ_SEARCH there is no prediction, so an ambiguous report does not
  anchor and the link comes up on the next report, one frame later. That
  report is ambiguous only if another drop falls on its own start.
- An ambiguous candidate may be one symbol late, so the report that confirms
  it may lie one symbol earlier, and the anchor then comes from that report.

For example, with the link up and the x prediction right, the framer moves to
a new alignment whose first report (frame 20) is ambiguous because a drop
fell on its start. That report disagrees with the x prediction and becomes an
ambiguous candidate. If frame 20 had lost its first symbol, the candidate
predicts frame 22 one symbol late, and the report of frame 21 implies a start
of frame 22 one symbol before the candidate's. The two agree, the trackers
are anchored to the start implied by the report of frame 21, and the mark of
frame 22 is on its exact symbol, after two mismatches.

Limits
~~~~~~

The tracker is exact only if at most one frame start lies between a reported
start and the processing clock of its report, and if arms see at most one
start in the latency window. Software must therefore program

    frame_len >= N * (R + total_latency(N) + 4)

For example, with R = 16 and the total latency of 197 clocks at N = 8 that
is 1,736 symbols, and with 177 clocks at N = 64 it is 12,608 symbols. A
shorter frame is not refused, but marks and commits after it are unspecified
until two reports in a row agree with each other.

The y boundary
--------------

The transmitter delays y by D, so the y start of a frame is predicted D
symbols after the x start and then follows its own slips. When the x tracker
is anchored at c, the y tracker is anchored at c + D with the same number.
Every slip is then applied to each tracker by a separate comparison, so a
slip inside the D symbols after an x start moves only the y start.

Example (N = 8, D = 16): frame F starts at index 1000 (beat 125, lane 0), so
``commit_x`` is on lane 0 of beat 125. With no slip ``commit_y`` is on lane 0
of beat 127 (index 1016). An insert at 1005 puts it on lane 1 of beat 127
(1017), and a drop at 1003 puts it on lane 7 of beat 126 (1015).

Generations
-----------

The shadow set (``shadow_i``) is whatever software has written. ctl holds one
pending set (``cfg_pend_o``). Units from eq on switch to the pending set at
the commit mark, fe and tr at ``cfg_load_o``, and every unit at
``cfg_force_o``.

Force
~~~~~

``cfg_force_o`` is high for one clock, with ``cfg_pend_o`` already holding the
set it loads, in these cases:

.. list-table::
   :header-rows: 1

   * - cause
     - set loaded
     - clock of ``cfg_force_o``
   * - reset
     - the shadow set (csr reset values)
     - cycle 1, the second clock after the internal reset is released
   * - load-now accepted
     - the shadow set
     - the clock after the command
   * - the state leaves ACQ_UP while the token is in flight
     - the in-flight generation
     - the clock after the cause, with ``clear_o`` for a restart

We count the clocks after reset the way fe and tr do: cycle 0 is the first
clock after the internal reset (the output of the reset synchronizer) is
released. ctl copies ``shadow_i`` into the pending set at the edge that ends
cycle 0, so the reset force looks like this:

.. list-table::
   :header-rows: 1

   * - cycle
     - ``cfg_pend_o``
     - ``cfg_force_o``
   * - 0
     - all zero
     - 0
   * - 1
     - csr reset values
     - 1
   * - 2 and later
     - csr reset values
     - 0

The units load the set at the edge that ends cycle 1 and run on their own
reset settings in cycles 0 and 1.

A load-now lets acquisition start in the far end's format after an outage.
It is accepted only when the state is not ACQ_UP. Otherwise ``arm_refused``
pulses and nothing changes. A token is in flight only in ACQ_UP, and a
load-now therefore cannot meet one.

Arm
~~~

An arm command carries a frame number F. ctl decides in the command's clock
t, by the first rule that applies:

.. list-table::
   :header-rows: 1

   * - condition in clock t
     - result
   * - state is not ACQ_UP, or leaves ACQ_UP in this clock
     - refused
   * - ``shadow_i.format`` is not one of the five formats, or it is PS-QPSK
       and D is 0
     - refused
   * - a token is in flight, including the clock in which it is inserted
     - refused
   * - a report anchors the trackers in this clock or the next (its compare
       clock t + 4 or the clock t + 5)
     - refused
   * - (F - x number) mod 2^16 >= 2^15, so frame F has passed
     - late
   * - F equals the x number and its countdown (before this beat's slip) is
       below N * total_latency(N)
     - late
   * - otherwise
     - accepted

Here the x number and countdown are the prediction held at the start of
clock t. An accepted arm copies ``shadow_i`` into the pending set and F into
the pending frame number at the end of clock t. If an arm was already pending
it is replaced (no cancel event). A refused or late arm changes nothing, and
an earlier pending arm stays pending.

Insertion
~~~~~~~~~

While an arm is pending, the x start whose number equals F carries the token,
unless the arm is cancelled in the same clock (then no token is inserted).
In that beat ``commit_x`` is set on the same lane as ``frame_x``,
``cfg_load_o`` is high in the clock the beat is on ``side_o``, the x tracker
takes the pending frame length for the next start, and ``committed`` pulses.
ctl records the commit index (S + lane) and lane. The output beat that carries
the first new symbol has the same index and lane, L_OUT clocks later.

``commit_y`` is set on the y start of frame F, D symbols later with the y
tracker's slips, in the same beat or a later one.

The token is in flight from insertion until it leaves dif. When
``det_side_i.commit_x.valid`` is high in clock c, the flight ends and
``commit_done`` pulses in clock c + dif_latency(N). An arm in that clock is
judged as if no token were in flight.

Cancel and restart
~~~~~~~~~~~~~~~~~~

A pending arm that was not inserted is cancelled (``arm_cancelled``) by a
disarm, by a confirmed re-anchor and by any exit from ACQ_UP (soft restart,
loss of signal, track loss or singularity). A single mismatching report does
not cancel it. A token that has been inserted is not cancelled and counts as
committed. If the state leaves ACQ_UP while the token is in flight, ctl ends
the flight and forces the in-flight generation into every unit. All units
then run the new generation whether or not the token reached them, and a
unit that the token reaches later loads the same set again, which changes
nothing.

``cmd_i`` carries at most one command in a clock. csr chooses it when a
CTRL write sets several bits, as the interface specification gives under
Where requests meet.

Acquisition sequencer
---------------------

The state goes into ``side.acq`` of every beat processed in that clock, so the
units see it with the data.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
     - leaves for
     - when
   * - ACQ_RESET
     - after reset, soft restart or loss of signal
     - ACQ_TIMING
     - a valid beat (``tr_valid_i`` high and ``clear_o`` low) with
       ``fe_stat.los`` low (``acquire_o`` pulses in the next clock)
   * - ACQ_TIMING
     - tr locks
     - ACQ_EQUALIZE
     - ``tr_stat.locked`` and not ``tr_stat.track_lost``
   * - ACQ_EQUALIZE
     - eq converges
     - ACQ_CARRIER
     - ``eq_stat.converged`` (fresh after an escape), or a fresh
       ``foe_stat.locked`` (below)
   * - ACQ_CARRIER
     - foe and cpe lock on the trial assignment
     - ACQ_SEARCH
     - a fresh ``foe_stat.locked`` (below) and ``cpe_stat.locked``
   * - ACQ_SEARCH
     - the framer searches (search flag on the output)
     - ACQ_UP
     - a report that is neither ambiguous nor stale reaches the compare
       stage (clock t + 4)
   * - ACQ_UP
     - link up, arms accepted
     - 
     - 

The following rules override the table. Only the first rule that applies
acts:

1. A soft restart puts the state in ACQ_RESET, with ``clear_o`` high in the
   next clock.
2. ``fe_stat.los`` high in any state other than ACQ_RESET puts it in
   ACQ_RESET. The state stays there while ``los`` is high.
3. ``tr_stat.track_lost`` high in ACQ_EQUALIZE, ACQ_CARRIER, ACQ_SEARCH or
   ACQ_UP puts it in ACQ_TIMING (see Track loss). The datapath is not
   cleared and ``acquire_o`` does not pulse.
4. An acquisition that has not come up within E clocks escapes to
   ACQ_TIMING, which restarts the equalizer (see Acquisition escape).
5. ``eq_stat.singular`` in ACQ_CARRIER, ACQ_SEARCH or ACQ_UP puts it in
   ACQ_CARRIER, so the assignment is trialled again. ``pol_swap_o`` keeps its
   value.
6. The search time counts the clocks in ACQ_SEARCH. The clock in which the
   state entered it is the first, and the count starts again at one in the
   clock after a report (ambiguous or stale) reaches the compare stage. If no
   report reaches the compare stage in the T-th clock, with
   T = ``link.flip_timeout``, the state returns to ACQ_CARRIER after that
   clock, ``pol_swap_o`` toggles and ``assign_flip`` pulses. A timeout of
   0 never flips. A report in the T-th clock wins. The rule does not act while
   the active format is PS-QPSK and D is not 0, because pal's lead test
   (rule 7) decides the assignment there, and the search then goes on until a
   report arrives.
7. ``pal_stat.lead_swap`` in ACQ_CARRIER or ACQ_SEARCH toggles ``pol_swap_o``,
   pulses ``assign_flip`` and puts the state in ACQ_CARRIER. It is ignored in
   the other states.
8. ``cpe_stat.pair_random`` in ACQ_CARRIER or ACQ_SEARCH toggles
   ``pol_swap_o``, pulses ``assign_flip`` and puts the state in ACQ_CARRIER,
   when the active format is 128-SP-QAM, D is not 0 and the pair timer
   (below) has reached H = total_latency(N) + 512.

The active format is the format in ``cfg_pend_o`` in the last clock in which
``cfg_force_o`` or ``cfg_load_o`` was high, and PM-QPSK before the first such
clock. It is the format that every unit runs outside ACQ_UP, because no token
is in flight there. A pending arm that was cancelled does not change it,
although it leaves its set in ``cfg_pend_o``.

Locks that drop in later states are not followed. Once past a state, only the
rules above bring the sequencer back, and tr's lock is followed only through
``track_lost``. ``pol_swap_o`` is 0 after reset and is held across format
switches and restarts.

The pair timer counts clocks and saturates at H. It returns to zero at the
end of every clock in which the assignment flips (by any rule), in which
``cpe_stat.locked`` is low, or in which the state is neither ACQ_CARRIER nor
ACQ_SEARCH. cpe raises ``pair_random`` when the pairs of its last block of
256 beats have a random 128-SP-QAM parity, which is what a wrong assignment
gives on a delayed link (Carrier phase estimator, Pair test). After a flip
the pairs formed on the new assignment need total_latency(N) clocks to reach
cpe and at most two blocks to fill a whole one. H keeps the cue from acting
again on a block that still holds pairs of the old assignment, or pairs
taken before the carrier was locked. A wrong first assignment then costs
about H clocks plus cpe's lock time instead of the search timeout of rule 6,
which still applies.

ACQ_EQUALIZE also ends when foe locks, because the convergence flag alone
cannot end it in the 16-QAM formats. The flag is a level test of a filtered
modulus error, and under CMA that error stays above the threshold near the
formats' working Es/N0 (an ideal equalizer gives a ring weight of about
15,500 at 16 dB against the reset threshold of 14,336). foe locks only on a
steady fourth-power tone, which needs an equalizer that has separated the
polarizations, so its lock marks the point where CMA has done its part and
the radius-directed rule of ACQ_CARRIER can take over. Moving on earlier, on
a fixed time, lets RDE pull the gain towards the inner ring. In PM-QPSK eq
converges well before foe can complete its four blocks, so the flag decides
there. A tone from one output is enough for foe, though, so foe can also lock
when only one output has separated. The acquisition escape below catches the
acquisitions that stall there.

Loss of signal does not clear foe. During an outage the equalizer output
shrinks to its rounding residue, which can hold a steady fourth-power tone,
and foe could lock on it and keep that lock after the signal returns. foe
therefore restarts its lock count at every block that holds a beat tagged
ACQ_RESET or ACQ_TIMING, including a block that it drops because its average
is zero (Frequency offset estimator, Block average). As a result the lock
falls during the outage or right after it and forms again only on blocks that
eq has started to adapt.

ctl counts a foe lock, in ACQ_EQUALIZE and in ACQ_CARRIER alike, only when it
is fresh: ``foe_stat.locked`` must have been low in an earlier clock since the
state last left ACQ_TIMING (a clock in ACQ_EQUALIZE or later). This covers
the clocks in which the old lock is still shown because the first block with
such a beat has not yet been estimated. After a reset or soft restart foe
starts unlocked, so every later lock is fresh.

Acquisition escape
~~~~~~~~~~~~~~~~~~

The 16-QAM rules can settle on a solution in which one or both outputs carry
a mix of the two transmitted polarizations, with a centre determinant that
is not small enough for the singularity guard. The same can happen when a
rebuild by the guard starts from x filters that are themselves a mix. None
of the lock rules then leads anywhere. ACQ_EQUALIZE and ACQ_CARRIER wait on
locks that do not come, and the search timeout flips the assignment on taps
that it keeps. Near a 45-degree rotation about one PM-16-QAM acquisition in
four stalls like this. ctl therefore gives every acquisition a time limit
and restarts the equalizer when it is exceeded.

The acquisition time A counts the clocks in ACQ_EQUALIZE, ACQ_CARRIER and
ACQ_SEARCH. The clock in which the state enters one of them from any other
state is the first, and the count goes on through every move among the three
(the table, the singularity rule and every flip). A is zero in every other
state. With T = ``link.flip_timeout`` and E = 16 max(T, 1024), rule 4 acts
in the E-th clock, unless a report that is neither ambiguous nor stale reaches the
compare stage in that clock and brings the link up. A timeout of 0 never
escapes. E is kept well above a good acquisition, which can take a wrong
first assignment and its search timeout. With the usual timeout of eight
frames a PM-16-QAM acquisition at 18 dB takes about three search timeouts.
The floor of 1,024 keeps E at 16,384 clocks or more, because a short
timeout (tests raise flips with T = 24) would otherwise escape before an
acquisition reaches ACQ_SEARCH, about 3,000 clocks at N = 8.

An escape puts the state in ACQ_TIMING after that clock. It does not clear
the datapath, ``acquire_o`` does not pulse and ``pol_swap_o`` keeps its
value, so no ``assign_flip`` pulses. From there the link comes back by the
normal sequence, as after a track loss. Usually tr is locked and the state
spends one clock in ACQ_TIMING, so one beat is tagged ACQ_TIMING. eq takes
the initial set that ``eq_start_o`` names at the hold of that beat, and
foe starts its lock count again. A report whose beat lies before the escape
is stale in ACQ_SEARCH (see Reports), because the state
was ACQ_TIMING within its reach.

eq's convergence flag reaches ctl a few clocks after the hold, so in the
first clocks of ACQ_EQUALIZE it still shows the filtered error of the taps
that stalled. After an escape ctl therefore counts the flag only when it is
fresh, in the same sense as foe's lock: ``eq_stat.converged`` must have been
low in an earlier clock since the state last left ACQ_TIMING. This holds
from the end of the clock in which rule 4 acts until the end of the first
clock whose next state is ACQ_UP or ACQ_RESET. Otherwise ACQ_EQUALIZE would
end at once, and in PM-16-QAM the radius-directed rule of ACQ_CARRIER would
start on the new initial set instead of CMA. Until the first escape of an
acquisition, and after a track loss from a link that is up, the flag counts
as it always has.

The start set changes at every escape, so a restart from the same set
cannot fall into the same mixed solution again and again. ctl keeps a start
code r (``eq_start_e``). At the end of a clock in which rule 4 acts it moves
from START_DIRECT to START_LINEAR, from START_LINEAR to START_CIRCULAR and
from START_CIRCULAR back to START_DIRECT. It returns to START_DIRECT at the
end of every clock whose next state is ACQ_RESET (reset, soft restart and
loss of signal). A track loss keeps it. ``eq_start_o`` is r registered
beside ``side_o``. It shows in clock t + 1 the value of r in clock t,
together with the state of clock t on ``side_o``, and it is START_DIRECT in
the clock after a soft restart command. So every beat tagged ACQ_RESET
carries START_DIRECT, and the escapes of an acquisition restart eq from the
two rotated sets and then from the first set in turn. Of the two rotated
sets, one starts within 45 degrees on the Poincare sphere of the inverse of
any channel at a 45-degree rotation (Adaptive equalizer, Initial taps).

Example (N = 8, T = 1500, so E = 24,000): the state enters ACQ_EQUALIZE in
clock 5,000 and moves among ACQ_CARRIER and ACQ_SEARCH without reaching
ACQ_UP. Clock 28,999 is the 24,000th clock. Rule 4 acts there, the state is
ACQ_TIMING in clock 29,000, ``side_o`` carries ACQ_TIMING with
``eq_start_o`` at START_LINEAR in clock 29,001, and with tr locked the state is
ACQ_EQUALIZE again from clock 29,001 on.

Track loss
~~~~~~~~~~

tr raises ``tr_stat.track_lost`` while its loop cannot follow the drift, and
``tr_stat.locked`` is low whenever it is high. tr may then lose symbols that
it does not report as slips, and then neither the frame prediction nor the
equalizer input can be trusted. Rule 3 takes the state back to ACQ_TIMING from
ACQ_EQUALIZE, ACQ_CARRIER, ACQ_SEARCH or ACQ_UP in the clock after the flag
is seen, and the state stays there while the flag is high. From there the
link comes back by the normal sequence, without a clear and without a new
timing preset:

- ACQ_TIMING ends on ``tr_stat.locked`` with ``track_lost`` low.
- eq holds its taps on beats tagged ACQ_TIMING, so its convergence flag
  usually ends ACQ_EQUALIZE at once.
- foe sets its lock count to zero at the first block that holds a beat
  tagged ACQ_TIMING, and at least one such beat is sent because ACQ_TIMING
  lasts a clock or more. Its lock therefore falls and forms again only on
  four blocks after the track loss. ctl takes that lock as fresh in
  ACQ_EQUALIZE and ACQ_CARRIER, and never a lock left over from before the
  loss, because freshness counts only from the clock the state left
  ACQ_TIMING. Neither state can wait on a lock that cannot fall.
- ACQ_SEARCH waits for the next report that is neither ambiguous nor stale,
  with the search timeout of rule 6.

Only a soft restart and a loss of signal take precedence over rule 3, and
no escape and no assignment flip act in a clock in which rule 3 acts. A track loss that
leaves ACQ_UP acts on the arm, the token and the trackers like any exit
from ACQ_UP:

- A pending arm that was not inserted is cancelled (``arm_cancelled``), and
  the frame whose start is in the beat of that clock gets no token.
- A token in flight counts as committed. ctl ends the flight and forces the
  in-flight generation into every unit in the next clock, without
  ``clear_o``, so every unit runs the armed format when the link comes back.
  ``commit_done`` does not pulse.
- Arms are refused in that clock and until the link is up again, which needs
  a report in ACQ_SEARCH, so no arm can fire at an index predicted across the
  loss.
- The candidate is dropped. The trackers go on applying the per-beat rules
  to every valid beat and reported slip, but they mark nothing outside
  ACQ_UP and no rule reads them, because slips that tr did not report may lie
  in the same stretch. The slip history keeps recording every reported slip.
  The first report in ACQ_SEARCH that is neither ambiguous nor stale
  replaces the prediction with an exact one. The stale rule keeps out a
  report queued by the framer before the loss, whose beat may lie before
  symbols that were lost without a slip report. Such a report can reach
  ACQ_SEARCH only when foe locks again in fewer than about K clocks (short
  foe blocks and a long report delay).

In ACQ_RESET and ACQ_TIMING the flag has no effect beyond holding ACQ_TIMING.
``status.track_lost`` shows it one clock late, and csr raises the TRACK_LOST
interrupt cause on its rising edge.

Soft restart
~~~~~~~~~~~~

A soft restart command in clock t sets ``clear_o`` in clock t + 1. ctl's
stream state (symbol count, trackers, slip history, report stages and the
sideband register) returns to its reset value at the end of clock t.
Configuration, ``pol_swap_o`` and the commit record are kept.

Neither the beat processed in clock t nor the one in clock t + 1 is tagged
or counted. ``side_o`` is not valid in clocks t + 1 and t + 2, and it carries
ACQ_RESET from clock t + 1 until the state moves on. The beat that tr
delivers in clock t + 1 is still high on ``tr_valid_i``, but it is not a
valid beat because ``clear_o`` is high, and it cannot move the sequencer out
of ACQ_RESET. The state leaves
ACQ_RESET on the first beat that tr delivers after its own clear. That beat
gets index 0, and its sideband still carries ACQ_RESET.

Example (N = 8): the command reaches ctl in clock 1000. ``clear_o`` is high
in clock 1001 and the state is ACQ_RESET from clock 1001 on. Say tr's valid
falls after its clear and rises again in clock 1018. That beat is processed
in clock 1018 with index 0 and ACQ_RESET. The state is ACQ_TIMING from clock
1019, ``acquire_o`` is high in clock 1019, and the beat of clock 1019 is the
first one tagged ACQ_TIMING.

Status
------

``ctl_status_t`` carries levels and single-clock pulses. csr turns the pulses
into sticky interrupt causes and mon counts them.

.. list-table::
   :header-rows: 1

   * - field
     - kind
     - meaning
   * - ``acq``
     - level
     - acquisition state
   * - ``link_up``
     - level
     - state is ACQ_UP
   * - ``los``
     - level
     - ``fe_stat.los``, registered
   * - ``track_lost``
     - level
     - ``tr_stat.track_lost``, registered
   * - ``arm_pending``
     - level
     - an arm waits for its frame
   * - ``in_flight``
     - level
     - a token is between insertion and the dif output
   * - ``pol_swap``
     - level
     - ``pol_swap_o``
   * - ``pend_frame``
     - level
     - frame number of the pending or last accepted arm
   * - ``next_frame``
     - level
     - number of the next predicted x start (valid in ACQ_UP)
   * - ``commit_index``, ``commit_lane``
     - level
     - symbol index and lane of the last inserted token
   * - ``arm_accepted``, ``arm_refused``, ``arm_late``, ``arm_cancelled``
     - pulse
     - arm outcomes (``arm_refused`` also for a refused load-now)
   * - ``committed``
     - pulse
     - token inserted
   * - ``commit_done``
     - pulse
     - token left dif
   * - ``load_done``
     - pulse
     - an accepted load-now loaded the shadow set
   * - ``report``
     - pulse
     - a report reached the compare stage in ACQ_SEARCH or ACQ_UP, whether
       or not it anchored
   * - ``report_mismatch``
     - pulse
     - a report in ACQ_UP disagreed with the x prediction (whether or not
       it re-anchored the trackers)
   * - ``assign_flip``
     - pulse
     - the polarization assignment toggled
   * - ``overrun``
     - pulse
     - ``dif_stat.overrun``, registered

Every pulse is high in the clock after its cause, when the state it describes
is already visible in the levels.
