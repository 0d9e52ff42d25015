Design review
=============

The review worked concrete cases through the receiver plan against the
requirements before design work started: operations that meet on the same
state, errors and resets in mid-operation, mode changes and the budgets. It
found the cases DR-01 to DR-15, a second reading of the plan found R-1 to
R-6, and R-7 onward are faults found in verification. Each row gives the
failing case, its severity, how the design answers it and the test or run
that covers it, by its top-level test name (``dv/dv.mk``) or make target. A
test is named only if it exists and passes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A timing slip while the commit token is still in fe or tr moves the
       token one lane off, or cannot move it back across a beat boundary.
     - high
     - ctl inserts the token after tr, from frame predictions that every slip
       report corrects. fe and tr take their settings from a beat strobe, and
       the y mark is placed D symbols later, corrected for a slip inside D.
     - ``slip_switch`` (drops and inserts on a D = 32 link, slip before, in
       and after the boundary beat and inside D)
   * - DR-02
     - A second arm while the first token travels from eq to dif makes the
       units ahead of the token load the second set, so one frame runs through
       mixed formats.
     - high
     - The pending set is one generation. A new arm replaces it only before
       the token is inserted and is refused from insertion until the token
       has left dif.
     - ``rearm``, ``arm_rules`` (re-arm before insertion, in flight, after
       exit, late arms, disarm)
   * - DR-03
     - A slip on a delayed link misaligns D symbol pairs after pal, up to 32
       wrong 4D symbols, and the inserted x symbol is not marked.
     - high
     - pal moves the leading polarization's read point by one for the D
       symbols after a slip mark, so exactly one 4D symbol is erased.
     - ``slips`` in PM-QPSK (D = 16), PS-QPSK (D = 8 and 32) and
       128-SP-QAM (D = 0 and 8), ``slip_switch`` (D = 32), and the pal unit
       testbench with slip pairs 8 symbols apart on D = 32 and D = 8 links
       (``make -f dv/model/model.mk test-unit-pal``)
   * - DR-04
     - The PPM pair phase is unknown after a slip and at a switch into PPM,
       because the violation counts need PPM symbols and a hold time.
     - high
     - The pair phase is loaded from the token lane at a commit into PPM and
       toggled at each slip mark. The violation counts only check it.
     - ``switch`` at N = 8 on a D = 9 link (commits into and out of PPM,
       also on odd lanes), ``ppm_slips`` (drops and inserts in PPM on a
       D = 9 link, pair phase right without a correction), and
       ``accept-switch`` (every pair into and out of PPM at N = 64)
   * - DR-05
     - Outside PS-QPSK no statistic shows which equalizer output is the
       transmitted x, so a swapped equalizer gives wrong bits or pairs
       symbols 2D apart.
     - high
     - The assignment is a ctl bit held across switches. PS-QPSK tests it
       from the 8-SP-QAM structure, other formats flip it when no framer
       report arrives in time, and a singularity rebuild invalidates it.
     - ``swap_acquire`` in every format of a D = 0 and a D = 16 link;
       ``singularity`` (a rebuild in PS-QPSK, then link up)
   * - DR-06
     - After reset, soft restart or loss of signal in a non-default format
       the link never comes back, because arms need framer reports and
       reports need the right format. A stale arm fires after an outage.
     - high
     - Reset, restart and loss of signal cancel an arm that was not yet
       inserted. Load-now applies the shadow set while the link is down, and
       arms are refused until the first framer report after acquisition.
     - ``restart``, ``los``, ``outage`` (the far end changes its frame
       length, or its format to PM-16-QAM, during the outage), and the
       random-start run of ``restart``
   * - DR-07
     - In 128-SP-QAM a pi/2 ambiguity in one polarization puts the decisions
       on the odd D4 coset half of the time.
     - high
     - cpe's joint lock rotates y by pi/2 when odd parity dominates, and
       counts it as the format's cycle slip.
     - cpe unit test ``sp128`` (quarter turns of y, ``make -f dv/model/model.mk
       test-unit-cpe``), 128-SP-QAM ``traffic`` on D = 0 and D = 16 links,
       ``swap_acquire`` in 128-SP-QAM, and ``rotation`` (a pi/2 step at the
       top level, counted)
   * - DR-08
     - PPM cannot be acquired by CMA, whose cost is flat for a slot that is
       empty or carries sqrt(2) times QPSK.
     - high
     - PPM acquires with a slot-pair energy modulus on both pair phases, then
       tracks with power-decision.
     - PPM ``traffic`` from random polarization rotations on D = 0, 9 and 16
       links (``make test``, formats), and ``swap_acquire`` in PPM from a
       45 degree rotation (``+jones_theta=0.7853982``, D = 0)
   * - DR-09
     - The decision-directed equalizer error used the cpe phase alone, at the
       wrong position for the delayed polarization, and diverges at 1 GHz.
     - high
     - cpe returns, for each polarization, the foe ramp plus the cpe phase
       at that polarization's position after pal. The eq history covers the
       return delay plus ceil(32/N) beats.
     - the D = 32 PM-16-QAM run at 2 GHz (``make -f dv/dv.mk test-long``,
       BER below the target and bit exact)
   * - DR-10
     - The PS-QPSK relative phase psi taken from a long average is stale
       after a switch, because it moves with carrier offset times D.
     - high
     - psi comes from cpe's joint lock on the current window.
     - ``offset_switch`` (a step to 2 GHz on a D = 16 link, then a switch
       into PS-QPSK)
   * - DR-11
     - A timing loop through the synthesizer and the whole sample path
       settles in 16,000 to 25,000 symbols at N = 64, and N = 8 hides it.
     - high
     - The fast loop closes inside tr, on the Farrow output. The integral
       path alone drives the synthesizer, and a feed-forward estimate presets
       the Farrow phase at acquisition.
     - ``timing_lock`` at N = 64 (``make -f dv/dv.mk accept-timing``, three
       seeds: lock time, RMS error and no slip in 10^6 symbols)
   * - DR-12
     - At N = 8 the equalizer alone is several hundred thousand cells, beyond
       whole-block layout.
     - high
     - Layout runs unit by unit at N = 8 (N = 4 for a unit still too large),
       and synthesis of N = 64 is hierarchical.
     - ``make pnr``, ``make synth`` (the README lists the size of each unit's
       layout)
   * - DR-13
     - Flop stores reach about 245 kbit at N = 64, more than the capture RAM.
     - medium
     - Every store over 4,096 bits goes through the one-port RAM wrapper as
       ping-pong pairs, with the storage per N in the specification.
     - make synth memory report
   * - DR-14
     - A capture starting mid-beat needs a partial write at each end, which a
       RAM without a write mask cannot do.
     - medium
     - Beats are rotated by the trigger lane with one beat held. A capture
       index already past is refused.
     - ``capture`` (past index refused, trigger off lane 0)
   * - DR-15
     - A pi/2 rotation of one polarization is invisible to a blind
       fourth-power estimator in PM-QPSK, PM-16-QAM and PPM, so it cannot be
       counted there.
     - medium
     - The specification says which slips are counted in which format. The
       invisible case is a known issue, and the differential code bounds its
       errors.
     - ``rotation`` in all five formats
   * - R-1
     - Nothing recentres the Farrow phase, so a +/-50 ppm ramp moves it by
       about 0.64 symbol and drops a symbol.
     - high
     - A slow term feeds the Farrow phase's distance from mid-window into the
       synthesizer word.
     - ``timing_lock`` at N = 64 (``make -f dv/dv.mk accept-timing``), no
       slip through the +/-50 ppm ramp
   * - R-2
     - The assignment needs a framer report, but a framer that ignores
       not-locked beats never reports, so acquisition never ends.
     - high
     - After foe and cpe lock on a trial assignment the output carries a
       search flag that the framer obeys. The flip timer starts there, and
       link up follows the first report.
     - every top-level test, whose framer model ignores beats without the
       search flag
   * - R-3
     - A framer report that arrives after a slip re-anchors the frame
       prediction and erases that slip's correction, so the token goes one
       symbol late.
     - high
     - ctl keeps recent slips over the longest report delay and applies those
       after the reported start before predicting.
     - ``late_report``
   * - R-4
     - A restart or loss of signal while the token is in cpe leaves eq on the
       new generation and det and dif on the old one.
     - high
     - A switch counts as committed once its token is inserted. A restart
       after that loads the generation into every unit at once.
     - ``inflight`` (restart with the token in flight, in ``make test``) and
       its loss-of-signal variant in ``make -f dv/dv.mk accept-switch``
   * - R-5
     - With an odd D one PPM pair phase cannot serve both equalizer outputs,
       because y's pairs start on the other parity.
     - high
     - Before pal each output keeps its own pair phase, y's equal to x's
       exclusive-or the low bit of D.
     - ``switch`` at N = 8 on a D = 9 link, into and out of PPM
   * - R-6
     - At N = 8 the x and y boundaries never share a beat, so switch tests
       at N = 8 miss a unit that handles one boundary per beat.
     - high
     - The switch acceptance runs at N = 64 for all 20 ordered pairs and
       every start lane, with D values that put y in the same and the next
       beat.
     - ``accept-switch`` at N = 64 (all 20 ordered pairs on D = 8 and D = 32
       links, lane offsets reaching every lane, and a run with a slip between
       every arm and its commit)
   * - R-7
     - Beyond tr's follow range (at N = 64 a rate above about 3,906 ppm or a
       ramp above about 0.005 ppm per symbol) the sampling phase slides
       through whole symbols without a wrap, so symbols are lost with no
       slip report while the lock flag stays set.
     - high
     - A slide detector on tr's output reports each slide as a slip and
       kicks the integrator, and a track-lost flag clears the lock. ctl
       then falls back to ACQ_TIMING without a clear and cancels a pending
       arm. The detector's vector pairs every two neighbouring samples once,
       across the beat boundary too, without which it was biased so far at
       N = 8 that slides went unseen. Below 18 dB at N = 64 some slides are
       still missed, and at N = 8 the onset of a very steep ramp can cost a
       symbol (README, known issues).
     - ``track_ramp`` (N = 4, 8, 16 and 64, ``make test``) and
       ``track_force`` (N = 4, 8 and 16, ``make test``, and N = 64,
       ``make -f dv/dv.mk test-long``), every sent symbol accounted for and
       the distance settled back to its start. The N = 4 ramp is a known
       failure of its track-loss checks, and the N = 8 ramp of its settled
       distance (one symbol lost at the onset)
   * - R-8
     - The slide detector's averages start from zero, which lies in sector
       1, so a pull-in from half a symbol off passes for a slide and reports
       a slip before the link is up.
     - medium
     - The detector takes its side only after its vector has been on time
       since acquisition, and only once its averages have run for four time
       constants after the last hold.
     - ``traffic`` in PM-2-PPM-QPSK on D = 9 and D = 16 links and in PM-QPSK
       (``make test``, formats and top), no slip mark from reset on
   * - R-9
     - More than eight slips inside one framer report's window (above about
       3,000 ppm) overflow ctl's slip history, and the RTL and the model
       counted the extra slips differently.
     - medium
     - The specification states which slips count: the newest eight held
       in the clock after the report, plus those of the next three beats.
     - ``track_force`` at N = 64, bit exact through the overflow
   * - R-10
     - Beyond the synthesizer range the Farrow phase sweeps its window by
       design, but the recentring term keeps integrating it, so after drops
       the integrator winds up past the line rate. When the rate comes back
       inside the range, the loop holds the phase near the window edge with a
       standing timing error, and PM-16-QAM makes a burst of errors (43 to
       166 per slip run at 24 dB).
     - high
     - The recentring term is held at zero while the integrator lies beyond
       the word's range, except while the track is lost.
     - ``slips`` in PM-16-QAM on D = 0, 8, 16 and 32 (``make test``,
       formats), each slip's window and the whole run within the slip cost
       bound of the test plan
   * - R-11
     - A loss of signal that ends with the last ACQ_TIMING beat in the last
       six beats of a foe block leaves that block with outage residue alone.
       It averages to zero and was dropped without touching the lock count,
       so foe's lock never fell, ctl never saw a fresh lock and the link
       waited in ACQ_CARRIER for good (about 2.3% of losses at N = 8).
     - high
     - A dropped block that holds a beat tagged ACQ_RESET or ACQ_TIMING
       still sets the lock count to zero, in the clock an update would have.
     - ``los_repeat`` (``make test``, control), two losses ending inside that
       window in PM-QPSK and PM-16-QAM and one clear of it
   * - R-12
     - Near 8 dB the slide detector's averaged timing vector sometimes fades
       into its own noise while the sampling phase stands still. Its angle
       then wanders through sector 2 into the other side, and a slide was
       reported that never happened: a drop or insert mark, a track loss
       and the link taken down, in 4 of 8 PM-2-PPM-QPSK runs of 10^6
       symbols at 7.8 dB and 1 of 8 PS-QPSK runs at 8.1 dB.
     - high
     - tr keeps the spread of the step between the vectors of consecutive
       beats, and only a vector that stands clear of it (or any vector while
       the track is lost) may set the side of a slide. A weak visit to the
       other side drops the side.
     - ``threshold_track`` (``make test``, link), PM-2-PPM-QPSK at 7.8 dB
       for 10^6 symbols with the link up, seeds 1 and 7, no slip mark and no
       track loss
   * - R-13
     - A slip mark whose symbol did not move (such as the false slide of
       R-12) toggles the PPM pair phase. eq corrects its own phase, but pal's
       hold counter was cleared by every beat that favoured the current
       phase, which at 7.8 dB comes about every 18 beats, so the 256-beat
       hold never completed. det paired on the wrong phase and the framer
       found nothing in either assignment for 400,000 clocks.
     - high
     - pal's hold counter counts down on a contrary beat instead of
       clearing, and both hypotheses count the same N/2 - 1 pairs of a beat.
     - ``ppm_false_mark`` (``make test``, cases), a drop mark forced in
       ACQ_SEARCH at 7.8 dB with no symbol moved, seeds 8, 12 and 14, and
       pal's unit run ``pair_phase``

Dispersion equalizer
--------------------

The plan's section on the dispersion equalizer was reviewed in the same way
once the rest of the receiver ran, and found DR-16 to DR-20. DR-21 came
from the unit's own model runs at the reach that the plan first stated.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-16
     - cdc's latency lies in the synthesizer path of the timing loop, which
       grows from 30 to about 62 clocks at N = 64. A loop slowed down to
       stay stable with that delay leaves a quarter of a +50 ppm offset
       after 256 clocks, and the Farrow phase leaves its window, so lock
       and the no-slip run fail on every link.
     - high
     - tr adds to its Farrow phase the phase of the words that are still
       inside cdc (a Smith predictor over cdc_latency(N) + 1 words, in
       ``tdr_tr_predict``), so the integral path sees the 30 clocks that the
       gains were chosen for. The specification gives the window, the
       arithmetic and the loop analysis.
     - ``make -f dv/dv.mk accept-timing`` (N = 64, three seeds, cdc in
       place with its zero-dispersion table), tr's unit runs with the
       synthesizer path closed through the full delay, and the model's
       ``predictor_frozen_word`` (a known failure for the residue of the
       side samples, see the README)
   * - DR-17
     - The reach counted the symbol rate alone. At N = 64 and 700 km with a
       +2 GHz offset the top of the band needs more delay than the overlap
       holds and wraps into the last lanes of every beat, and a double
       model with the same overlap-save hides it.
     - high
     - The reach counts the roll-off and twice the largest carrier offset
       (and, after DR-21, a margin of 30 dB). The channel applies
       dispersion by linear convolution, independent of the block.
     - ``cdc_reach`` (``make test``, cdc) in all five formats at the reach
       and +/-0.098 Rs with every use-case impairment, bit exact and below
       the BER target at each format's traffic Es/N0. The BER crossing
       sweep at the reach is not run yet.
   * - DR-18
     - After compensation the link delay moves with the LO frequency. An
       LO step of 0.3 GHz jumps the timing by 0.73 symbol at the reach for
       N = 64, tr settles a whole symbol off without a slip mark, and a
       commit lands late.
     - medium
     - foe's LO word moves at a programmable slew limit (FOE_LO_SLEW),
       derived in the specification from the dispersion so that the delay
       moves well within tr's follow rate. foe's digital estimate still
       follows a carrier step at once.
     - ``cdc_carrier_step`` (``make test``, cdc), a far-end carrier step and
       the LO pull-in at the reach with PPM running and a switch armed,
       every symbol accounted for by the marks and the commit exact
   * - DR-19
     - A soft restart that flushes cdc feeds tr at least 30 beats of zeros
       and a half-zero block, so tr's preset is taken on no signal, and
       clearing about 0.8 million flops at N = 64 needs a reset tree.
     - medium
     - cdc keeps its data and tables through a soft restart. fe marks its
       beats valid, cdc passes the mark on, and tr takes no beat before
       fe_latency(N) + cdc_latency(N) + 1 clocks after a reset or clear and
       then only marked beats, so its preset, loop and lock timer start on
       whole blocks of new input.
     - ``cdc_restart`` (``make test``, cdc, N = 8, and
       ``make -f dv/dv.mk test-long`` at N = 64), reset and soft restart in
       traffic with the lock time measured and a table access in the first
       clock after each, and the model's ``tr_restart_valid`` with clears
       at many distances from a reset
   * - DR-20
     - The budgets were low: both tables are read whole every clock, so
       they cannot sit behind the one-port RAM wrapper, the radix-2 squared
       transform needs about 9,900 multipliers at N = 64, and about 0.8
       million flops were not counted.
     - medium
     - Both tables are flop arrays, exempt from the RAM rule for that
       reason. The budgets are restated per N in cdc's specification, and
       the unit is laid out at N = 4.
     - cdc's specification (Storage and multipliers), ``make
       synth-full-cdc`` (N = 64) and ``make pnr-cdc`` (N = 4), with their
       figures in the README.
   * - DR-21
     - At the reach first stated (N symbols of delay spread over
       Rs(1 + rho) + 2 * 0.098 Rs) the band edges of a signal at the largest
       carrier offset are delayed to the edges of the overlap, and their
       response spreads past it into the first or last lanes of every beat.
       With the table that held its delay at the band-edge value outside the
       band, the worst lane kept 14.1 dB (N = 4), 14.4 dB (N = 8) and
       15.7 dB (N = 64) of signal over the wrapped residue at +0.098 Rs, and
       13.7, 13.9 and 14.2 dB at -0.098 Rs, where PM-16-QAM's crossing needs
       about 30 dB to stay within 0.3 dB.
     - high
     - Outside the band the table's delay now returns in a straight line to
       the centre at half the sample rate, with unit gain and the band
       unchanged. The reach is the largest dispersion at which the worst
       lane keeps 30 dB at either offset: 0.58, 0.72, 0.83, 0.90 and 0.95 of
       the first figure for N = 4 to 64, against 0.39 to 0.93 with the old
       table.
     - ``make -f dv/model/model.mk cdc-reach`` (30 dB or more at the reach,
       less one step beyond, for N = 4 to 64), and ``link_reach``
       (``make test``, model) at N = 4, 8 and 64
