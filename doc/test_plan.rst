Test plan
=========

We verify tdr against a bit-exact C model of the chain, written from the
specification without reading the RTL. The top-level testbench drives the
block from a C model of the link (transmitter, optical channel, ADC,
synthesizer and LO) and checks every output beat against the chain model,
which sees the same ADC samples, the same register commands and the same
framer reports. A second, independent check compares the decided bits with
what the transmitter sent, once a framer model has found the frames. Where
the RTL and the model disagree, the specification decides which one is
fixed.

Testbench
---------

The testbench (``dv/tb/tb_top.sv``) is plain SystemVerilog with DPI-C calls
and runs on the simulator and on Verilator. Bulk data is drawn in C. Each
clock the testbench does the following at the falling edge:

1. It hands the output beat presented in this clock to the framer model and
   compares it, with ``synth_freq_o`` and ``lo_offset_o``, against the model's
   beat for the same clock.
2. It asks the framer model for a frame report due in this clock and drives
   ``frame_valid_i``, ``frame_number_i`` and ``frame_lane_i``.
3. It asks the link for the next ADC beat, sampled at the instants that the
   synthesizer word read in this clock sets three clocks later, and steps the
   chain model with that beat and the report.

The chain model is held in reset while ``rst_ni`` is low and for the two
clocks of the reset synchronizer after it rises. After reset every run writes
the link registers and a soft restart, then the format and frame length by
load-now where they differ from the reset values. ``LINK_FLIP_TIMEOUT`` is cut
to eight frames to correct a wrong first polarization assignment quickly.

.. list-table:: Testbench parts
   :header-rows: 1

   * - part
     - file
     - job
   * - link models
     - ``dv/channel/tdr_channel.h``
     - transmitters, channel, ADC, synthesizer, LO, framer, bit checker
   * - DPI glue
     - ``dv/tb/tb_link.c``
     - link, framer and chain model per clock, statistics by name
   * - register map
     - ``dv/tb/tb_regs.c``
     - map of ``doc/registers.rst``, expected reads and PSLVERR, and the
       mirror that turns APB writes into the model's shadow, link and
       command inputs
   * - header table
     - ``dv/tb/tb_regs_header.c``
     - the map as ``sw/tdr_regs.h`` states it, compared with the one above
   * - make fragment
     - ``dv/dv.mk``
     - CI tests, coverage build and acceptance runs

Register writes reach the model in the second access clock of the transfer,
which is when csr hands a command to ctl, and shadow values are visible from
that clock on. The link registers reach the model through the copy that csr
takes in every clock of ACQ_RESET. The mirror predicts PSLVERR from the
address, and for LINK_POL_DELAY also from the whole word that the write would
leave, so a refused delay (0x48, say) changes neither the register nor the
model's link settings.

Link model
----------

The transmitter maps framed bits with the tables of the format
specification and delays y by D. Differential references carry across a
format switch. A frame of ``frame_len`` symbols starts with a 64-bit header
(alignment word 0x1ACFFC1D, frame number, and its complement, LSB first),
followed by random bits. A format switch on the transmitter happens at the
first symbol of a chosen frame. A PM-2-PPM-QPSK frame holds whole slot pairs.

The channel shapes both polarizations with raised-cosine pulses (roll-off
0.2), rotates them with a unitary Jones matrix, applies the carrier offset
and Wiener phase noise common to both, and adds white Gaussian noise to every
T/2 sample. The noise is white over the sample rate. Its variance per
complex sample is twice the symbol energy over Es/N0, which gives a matched
filter the stated Es/N0 and a receiver that takes only the symbol-centred
sample 3 dB less. The ADC scales every lane to an RMS of 32 LSB and
rounds and clips to 8 bits.

Chromatic dispersion is off by default. The setting ``dispersion`` gives the
accumulated dispersion D*L in ps/nm, which the line converts at 25.6 GBd and
1550 nm into k = D*L*lambda^2*Rs^2/c, the group delay in symbols per symbol
rate of bandwidth (5.25e-3 symbols per ps/nm, or -2*pi*beta2*L/T^2). The fiber
multiplies the spectrum of the field by exp(j*pi*k*f^2) with f in cycles per
symbol, so a component at f arrives k*f symbols early, as on standard fiber.
The line applies it by linear convolution in continuous time: every
transmitted pulse is replaced by the raised-cosine pulse through the fiber,
tabulated at 64 points per symbol over its whole spread and read by cubic
interpolation at the exact sampling instant. Rate changes and slips therefore
see the same fiber, and nothing depends on the receiver's block structure.
The fiber acts on the far-end field around the LO frequency of LO word 0, so
a carrier offset c moves every pulse by -k*c and turns the carrier by
pi*k*c^2, while the LO word only turns the received field. Noise and phase
noise are added after the fiber. At zero dispersion the line takes its
earlier path, so every run without dispersion is unchanged bit for bit.

All rates are normalized to the symbol rate. The transmit symbol clock runs
at ``1 + rate_ppm * 1e-6`` with an optional triangle ramp between two limits.
The receiver samples at ``2 * (1 + (word - 2^23) * 2^-32)`` samples per
symbol, with the word read in clock c applied to the ADC beat of clock c + 3.
The LO lowers the carrier offset by ``lo_offset_o / 65536`` cycles per symbol
after four clocks.

.. list-table:: Injections
   :header-rows: 1

   * - setting
     - effect
   * - ``rotate_y``
     - quarter turns added to every later transmitted y symbol
   * - ``slip``
     - moves the transmit clock by one whole symbol over ``slip_length``
       symbols (+1 sends one symbol more). This is a timing jump rather than
       a slip, because the timing detector sees no error after a whole
       symbol and the loop may settle one symbol on without a slip report
   * - ``rate_ppm`` beyond +/-1953 ppm
     - the synthesizer word saturates and the Farrow phase drifts until it
       wraps
   * - ``los``
     - removes the signal and its optical noise, leaving a receiver noise
       floor of 1 LSB RMS per lane
   * - ``carrier_offset``, ``rate_ppm``, ``rate_ramp_ppm``
     - steps and ramps within range, taken at once
   * - ``carrier_target``, ``carrier_slew``, ``rate_target_ppm``, ``rate_slew_ppm``
     - a drift at a fixed rate per symbol that stops at the target
   * - ``pdl_db``, ``sop_start``, ``sop_rate``
     - a loss of ``pdl_db`` on the y axis after the Jones matrix, then a
       rotation of the state of polarization that starts at ``sop_start``
       radians and turns at ``sop_rate`` radians per symbol
   * - ``tx_loss_y_db``
     - a loss of transmitted y ahead of the Jones matrix, which weakens that
       polarization wherever the rotation sends it

The tests force a slip by ramping the rate beyond the synthesizer range,
towards +2,300 ppm for a drop or -2,300 ppm for an insert. They keep the
drift for half a slip period after the slip counter moves, which brings the
phase back to mid-window, and then slew back. The ramp is 0.05 ppm per symbol
up to N = 8 and 6 / N^2 above. It must stay within what tr's integrator
follows, at most about 122 / N^2 ppm per symbol, because a loop that loses
the ramp slides through whole symbols without a counted slip.

The framer model looks only at beats with the search flag and forgets its
history at every beat without it. It skips erased symbols, takes the format of
each lane from TUSER and the commit mark, and accepts a header with at most
three wrong bits in the alignment word and a consistent frame number. It
refuses a header with a drop mark on any symbol after its first, because the
header bits after a drop have moved by one symbol. It therefore cannot find a
frame whose first symbol was dropped. A drop mark on the header's first
symbol means that a symbol before the frame was removed, and the header is
whole. It reports each start ``LINK_REPORT_DELAY`` clocks after the output
beat that carried it, or later by a programmable extra delay. A start found too late
for its report clock is reported at once and counted as late.

The testbench also measures the input-to-output latency of every frame
start that the framer finds. The input position is the slot time of the
frame's first symbol within the ADC beat that samples it, in symbols, and the
output position is the beat and lane where the framer finds it, so the
latency is a fraction of a clock that depends on the sampling phase and not
on the design. With the loop locked it stays within a thousandth of a clock
of ``total_latency(N)``, and any change of the design's latency by a symbol or
a beat shows at once.

The bit checker maps each output symbol to a transmitted symbol from the last
frame start that the framer found, moves one symbol on at a drop (except on
the symbol where it has just anchored a frame), and counts bit and symbol
errors only in beats whose not-locked flag is low. It compares
the whole 8-bit field, so unused bits must be zero.

The link models have their own test (``make -f dv/dv.mk test-channel``).

.. list-table:: Link model test
   :header-rows: 1

   * - case
     - pass
   * - every format through the channel and ADC
     - decoded by the ideal receiver
   * - the points of the format specification's examples
     - checked
   * - all 20 ordered format switches on D = 0 and D = 9 links
     - decoded without error
   * - PM-QPSK BER of a one-sample receiver at 10 dB
     - the closed form at 7 dB within 10%
   * - synthesizer and LO words against a 50 ppm and 0.05 Rs offset
     - offset cancelled
   * - pi/2 step in y
     - costs one or two symbols
   * - one-symbol timing jump
     - the received frames move by one symbol
   * - lost signal
     - the 1 LSB floor
   * - a drop inside a frame header or on the frame's first symbol, in every
       format (``dropped_header``, 640 frames per format fed to the framer as
       ideal decisions)
     - the framer does not find that frame, a frame just after a drop is
       found on its exact symbol with its own number, and the bit checker
       counts no error across any of them
   * - dispersion units: k against D*L times the band in nm, and beta2 of
       17 ps/(nm km) fiber
     - k * 1.2 equal to the spread of the band in symbols, beta2 within
       0.02 of -21.68 ps^2/km
   * - the tabulated pulse at zero dispersion
     - the raised cosine within 1e-6
   * - 2,000, -3,000 and 10,000 ps/nm at a carrier offset of 0.05 Rs, then
       the exact inverse (taps of exp(-j*pi*k*f^2) at two samples per
       symbol, flat to 0.7 and tapered to 0.95 cycles per symbol)
     - the field without dispersion within -40 dB, and the same sign twice
       more than -10 dB away
   * - group delay of 2,000 ps/nm from the cross spectrum of the fields
       with and without it
     - spread over the band within 1% of D*L times the band in nm, offset
       below 0.05 symbol

Checks in every run
-------------------

.. list-table::
   :header-rows: 1

   * - check
     - kind
     - rule
   * - chain model
     - procedural
     - TVALID, TUSER, every lane of TDATA, the synthesizer word and the LO
       word equal the model's in every clock out of reset
   * - AxisValidKnown, AxisKnown
     - assertion
     - no unknown bit on the stream while valid
   * - AxisSteady
     - assertion
     - once valid, TVALID stays high in every clock except after a reset or
       soft restart, so N symbols leave every clock
   * - CommitOnFrame
     - assertion
     - a commit mark only on a symbol that also carries a frame mark
   * - ReliabilityZero
     - assertion
     - reliability is 0 while not locked
   * - OverrunMarked
     - assertion
     - a beat with the overrun flag has a slip mark
   * - UnusedBitsZero
     - assertion
     - decided bits above the format's count are 0
   * - SideOutputsKnown, ApbReadyKnown, ApbErrorWithReady, ApbStable
     - assertion
     - side outputs and the APB handshake are known and consistent
   * - framer agreement
     - procedural
     - every frame that the framer finds in a locked beat carries the frame
       mark, in the transmitter's format
   * - soft restart
     - procedural
     - after every soft restart the output is invalid for the total latency
       L and one clock more, and the first new beat is not locked and not
       searching
   * - watchdog
     - procedural
     - a run that passes ``+max_cycles`` fails, and so does an APB transfer
       that waits more than 64 clocks for PREADY

The soft restart check counts from the CTRL write. csr hands the command to
ctl in the second access clock t, ctl raises ``clear`` in t + 1, and every
beat inside the datapath at that edge is dropped. cdc keeps its samples, but
the beats it held reach tr marked not valid, and cdc marks a beat valid only
when both beats of its block came from the restarted fe. fe, cdc and tr then
refill, so the first valid output beat must appear in clock t + L + 3, where
L = ``total_latency(N)`` (197 clocks at N = 8). After it the stream must stay
valid, which AxisSteady checks from that beat on. That beat was tagged while the
state was still ACQ_RESET, so its TUSER has the not-locked flag set and the
search flag clear. Every test that brings up a link does a soft restart
during bring-up, where the output has not been valid yet and the same clock
applies. The restart and inflight tests add one in mid-traffic.

A tag reordered against the data fails the run, because the model places
each mark on its symbol and beat and the beat-for-beat comparison fails on
any difference.

Tests
-----

Every test prints ``NAME: N passed, M failed`` and exits non-zero on a
failure. CI runs them at N = 8 with seed 1 unless noted. A BER within the
target is at most 3.8e-3.

.. list-table::
   :header-rows: 1
   :widths: 14 50 26 10

   * - test
     - stimulus
     - pass
     - runs
   * - traffic
     - PM-QPSK with random Jones matrix, +/-0.078 Rs carrier offset,
       +/-50 ppm, linewidth-symbol-time product 1e-5, Es/N0 12 dB, random
       sampling phase
     - link up, BER within the target over 200,000 symbols, no slip, model
       match
     - CI, and N = 64 smoke
   * - offset_edge
     - lock at +/-0.09 Rs, then a drift of 1e-6 Rs per symbol through the
       Rs/8 edge to +/-0.139 Rs, Es/N0 14 dB
     - BER after the drift, FREQ within 10% of 0.139 * 65536, frames, model
       match
     - CI
   * - rotation
     - pi/2 step in y at Es/N0 18 dB (24 dB in the 16-point formats), in the
       format of ``+format``
     - at most 4 symbol errors. In PS-QPSK and 128-SP-QAM the step is counted
       in CNT_CPE_SLIP_X or CNT_CPE_SLIP_Y and nothing is counted in the four
       frames before it. In the other formats the step is invisible to the
       fourth-power estimator and nothing is counted across it (in PM-QPSK
       nothing from link-up on). Model match
     - CI in every format
   * - slips
     - D = 16 link (or ``+pol_delay``) at Es/N0 18 dB, drops and then
       inserts forced by a rate offset beyond the synthesizer range (usually
       two of each). With ``+no_slips`` the rate is held for as long as
       each forcing takes instead
     - slips counted both ways, one overrun beat per drop, an erased symbol
       per insert, symbol errors within the bound of Slip cost in each
       slip's window and over the whole run, the link up throughout, frame
       marks on every found frame, model match. With ``+no_slips``, no slip
     - CI. The formats group repeats it in every format on D = 0, 8, 16
       and 32 wherever no other run slips that pair (PS-QPSK only on a
       delayed link), at 24 dB in PM-16-QAM and 128-SP-QAM. The PM-16-QAM
       links run again with ``+no_slips`` in ``test-long``
   * - registers
     - every register of the map, read in reset, after reset and after
       writes, with strobes, holes, reserved regions and the interrupt, and
       the dispersion equalizer's table window
     - reset values, access types, PSTRB, PSLVERR, header agrees with the
       map, PREADY low in reset, access in the first clock after reset,
       LINK_POL_DELAY refuses every word other than 0 and 8 to 32. Every
       RW register is then written with each of the 16 strobe patterns in
       turn and read back against the mirror
     - CI
   * - restart
     - reset in mid-traffic, access in the first clock after it, then a
       soft restart in mid-traffic
     - link back up each time, the output gap and first tags of the soft
       restart, frames and model match
     - CI, and from a random start state
   * - los
     - signal removed for 3,000 clocks and restored
     - STATUS.LOS, LINK_DOWN and LOS causes, reacquisition, BER within the
       target after it
     - CI
   * - inflight
     - D = 16 link at Es/N0 18 dB, a switch to PM-16-QAM, and a soft restart
       (``+cause=restart``) or a loss of signal (``+cause=los``, with a
       4-beat hold in the new set) while STATUS.IN_FLIGHT is set. The run
       uses the Es/N0 of the PM-16-QAM traffic run, because the chain itself
       crosses the BER target near 17.3 dB
     - COMMITTED and no ARM_CANCELLED, link back up in the new format with
       the BER within the target, model match
     - CI (restart)
   * - late_report
     - report delay of 200 clocks, four slips forced right after a frame
       start has left the output, so each lies between a start and its report
     - no report mismatch, frame marks on every found frame, model match
     - CI
   * - rearm
     - arm, re-arm before insertion with another format, arm during the
       flight, arm after the token has left
     - the replacement commits, the arm in flight is refused, the later arm
       commits, model match
     - CI
   * - commit
     - PM-QPSK, frame lengths of 1 mod N alternating at every commit, each
       armed for the frame that starts on the next target lane
     - every commit on the first symbol of its frame, on every lane in turn,
       COMMIT_LANE and COMMIT_INDEX equal to the framer's lane and N times
       the output beat index plus the lane, latency unchanged across each
       commit and equal to LATENCY, model match
     - CI
   * - arm_rules
     - PM-QPSK: re-arm before insertion, an arm of a passed frame while one
       is pending, an arm in flight, an arm after the flight, an arm of the
       next frame inside the pipeline latency, a disarm
     - replaced without a cause, late leaves the pending arm and PEND_FRAME,
       refused in flight, accepted after, ARM_LATE counted, ARM_CANCELLED and
       no commit after a disarm, model match
     - CI
   * - arm_insertion
     - D = 16 link at Es/N0 18 dB, two switches (to PM-16-QAM and back). For
       each, a second arm is timed from the model's prediction so that its
       command reaches ctl in the clock in which the token is inserted. It
       names a frame ahead of the armed one in the first switch and the
       armed frame in the second
     - the model holds the armed frame's start in the beat of the command's
       clock, ARM_REFUSED and COMMITTED without ARM_LATE, IRQ_STATUS equal
       to the model's, the commit mark on the first symbol of the armed
       frame, the new format after each switch, model match
     - CI
   * - exit_in_dif
     - D = 16 link at Es/N0 18 dB, three switches between PM-QPSK and
       PM-16-QAM. In each the state is taken out of ACQ_UP by a soft restart
       (or a loss of signal, ``+cause=los``), timed from the model's
       prediction of the insertion clock, in the clock in which the token is
       on det's output, one clock later and two clocks later. A loss of
       signal is timed by its delay to the exit, which a first loss before
       the switches measures on the model
     - the model inserts the token, has it on det's output and leaves
       ACQ_UP in the aimed clocks, COMMITTED without COMMIT_DONE or
       ARM_CANCELLED, IRQ_STATUS equal to the model's, no ``commit_done``
       from the model, link back up in the new format with the BER within
       the target, model match
     - CI (both causes)
   * - outage
     - an arm pending 8 frames ahead, loss of signal, the far end moves to a
       new frame length (``+new_format=1``: to PM-16-QAM) in the outage and
       software loads it
     - ARM_CANCELLED, LINK_DOWN and LOS, LOAD_DONE, link up in the far end's
       setting, BER within the target, the cancelled arm never commits
     - CI
   * - los_repeat
     - separate losses of signal (``+outages``, 2 by default) of
       ``+los_cycles`` clocks (1,500), each one starting ``+los_gap`` clocks
       (24,000) after the signal returns. PM-QPSK at 14 dB, other formats at
       20 dB
     - LOS set and the link down in each loss, link up again after each, BER
       within the target between the losses and after the last, frame marks,
       model match
     - CI (three runs)
   * - slip_switch
     - D = 32 link, Es/N0 30 dB, a steady rate offset beyond the
       synthesizer range so that tr slips once per period, drops
       (``+slip_direction=1``) or inserts (``-1``). The period is measured
       from the output, and every switch frame's length puts the next switch
       frame at a chosen distance from the next slip. The next slip is
       predicted from the last one and the period, corrected by the mean
       lateness of the slips so far, each taken within half a period of
       where it was aimed
     - a slip before the boundary beat, in it, inside D and after D, each
       reached at least once. Every commit where the last one, the
       transmitter's length and the slips between put it, and the framer
       finds each committed frame with its mark unless a drop hit its
       header. At most 16 symbol errors per switch, model match
     - CI (both directions), longer runs in test-long
   * - capture
     - D = 16 link, captures of the cpe output with SHIFT 0 at SYM_COUNT plus
       2,000 to 6,000 symbols off lane 0 (the first armed over one that
       still waits 100,000 symbols ahead), an index a pipeline latency back,
       soft restart in WAIT and in FILL, an arm of index 0 in the clock after
       a soft restart, reset in WAIT
     - the captured words, decided by the link models' reference demapper,
       give the output stream's bits symbol for symbol, and the arm over a
       waiting capture leaves STATE in WAIT without CANCELLED. REFUSED and
       PSLVERR on data for a past index, CANCELLED and STATE IDLE in the
       first access after a soft restart, DONE kept through a soft restart,
       and reset values in the first clock after reset
     - CI at N = 8, test-long at N = 64
   * - switch
     - the format order of ``+order`` (default all 20 ordered pairs and back),
       Es/N0 24 dB. A PPM frame is even and the others odd, and each switch
       is armed for the frame that starts five lanes (``+lane_step``) on from
       the last commit, from ``+lane_offset``
     - commit on the first symbol of the armed frame (with ``+exact_lane``
       on the aimed lane itself), commit record, latency unchanged across
       each switch and steady over the run, the frame after each switch
       within the BER target and in the new format, model match
     - CI (N = 8, D = 9, orders 0-1-0-3-0-4-2-0 and 1-4-1-2-1-3-4-3-2-3-1,
       and PPM on odd lanes in the cases group), accept-switch
   * - singularity
     - PS-QPSK on a D = 16 link at 14 dB with the identity Jones matrix.
       Transmitted y is weakened by ``+pdl_db`` (6 dB unless given) and
       turned by 45 degrees onto both receiver axes (``sop_start`` = pi/4),
       so both equalizer outputs start on transmitted x and the blind rules
       give them the same taps. STATUS and CNT_EQ_SINGULAR are read back to
       back until the rebuild is counted, then the loss ends
     - CNT_EQ_SINGULAR counts a rebuild within 40,000 clocks
       (``+event_clocks``), link up after the loss ends, BER within the
       target after it, frames, model match. With ``+pdl_db=0`` the start is
       an equal mixture, which goes singular on some seeds only
     - CI (seeds 1, 2 and 3)
   * - pdl_step
     - PM-QPSK at 16 dB. With the link up, a polarization-dependent loss of
       ``+pdl_db`` (30 dB unless given) is stepped in on the y axis after
       the Jones matrix, with an optional rotation of the state of
       polarization after it (``+sop_rate`` in radians per symbol, 0 unless
       given). The weak polarization sinks into the noise and CMA draws the
       y output onto the x source. STATUS is read back to back until the
       state leaves ACQ_UP, then the loss ends (see the table of losses
       below)
     - the state leaves ACQ_UP within 40,000 clocks and straight for
       ACQ_CARRIER, CNT_EQ_SINGULAR counts a rebuild, LINK_DOWN is set, link
       up again within the link timeout, BER within the target over 200,000
       symbols after, frames, model match
     - CI (cases)
   * - guard_block
     - PM-QPSK at 20 dB, a fixed Jones matrix at ``+jones_theta`` (0.8 rad
       unless given) with a random phase, carrier offset 0.02 Rs, linewidth
       1e-5, LINK_FLIP_TIMEOUT 1,500 and EQ_BLOCK_LOG2 0. ``+acquisitions``
       (five unless given), each a soft restart and a load-now
     - every acquisition up within ``+acquire_clocks`` (12,000 unless
       given), no symbol error over two frames after it, model match. Each
       acquisition prints the rebuilds it took
     - CI (cases)
   * - guard_mixture
     - PM-QPSK at 22 dB near a swap (``+jones_theta``, pi/2 - 0.15 unless
       given), the other settings of guard_block. With the link up,
       transmitted y is weakened by ``+loss_db`` (12 dB unless given) ahead of
       the Jones matrix for ``+loss_clocks`` (3,000 unless given), which
       leaves mixed x filters behind, and then the channel is clean again
     - link up ``+acquire_clocks`` after the loss ends (unless given, 48,000,
       twice the escape time of 16 search timeouts), no symbol error over
       two frames after it, model match. STATUS and the rebuild count are
       printed at every change of state
     - CI (cases)
   * - qam16_diagonal
     - PM-16-QAM at 24 dB, D = 0, a Jones matrix at ``+jones_theta`` (pi/4
       unless given), the other settings of guard_block except the block.
       ``+acquisitions`` (eight unless given), each a soft restart and a
       load-now. ``+trace`` prints every change of the model's state
     - every acquisition up within ``+acquire_clocks`` (48,000 unless
       given, so one escape but not two), no symbol error over two frames
       after the last, model match
     - CI (cases)
   * - los_zero
     - PM-2-PPM-QPSK at 24 dB on a D = 16 link, Jones angle 0.3 rad, the
       channel of guard_block. FE_LOS_THRESHOLD 0 by load-now with the link
       down, then ``+acquisitions`` (four unless given) soft restarts, each
       of which clears fe with the threshold at 0
     - link up within ``+acquire_clocks`` (15,000 unless given) after the
       load and after every restart, FE_GAIN_XI read after each restart
       equal to the model's, no symbol error over two frames after the last,
       model match
     - CI (cases)
   * - search_restart
     - PM-QPSK at 14 dB, three soft restarts each a few clocks after STATUS
       first reads ACQ_SEARCH, while the link waits for its first framer
       report
     - every restart follows a read of ACQ_SEARCH within 12 attempts, the
       output gap and first tags of each restart, link up after the last,
       BER within the target, frames, model match
     - CI (control)
   * - swap_acquire
     - use-case impairments, except a fixed Jones matrix near a swap
       (theta = pi/2 - 0.05, phi = 0.4), Es/N0 14 dB (20 dB in the
       16-point formats)
     - link up, BER within the target over 20,000 symbols (a wrong
       assignment swaps the bits of x and y on D = 0, and pairs symbols 2D
       apart on a delayed link), frames, model match. The run prints
       POL_SWAP and the flip, lead swap and rebuild counts
     - CI in every format of a D = 0 and a D = 16 link
   * - offset_switch
     - PM-QPSK on a D = 16 link at +/-0.01 Rs, 20 ppm, linewidth 1e-5,
       Es/N0 14 dB, a step to +/-0.078 Rs (2 GHz), then after
       ``+settle_frames`` frame lengths (default 2) a switch to PS-QPSK two
       frames ahead
     - link up through the step, commit on the first symbol of the armed
       frame, the frame after the switch within the BER target and in
       PS-QPSK, model match. The run prints the BER of each frame length
       after the step
     - CI (settle 2 and 0)
   * - wrong_report
     - PM-QPSK at Es/N0 16 dB. With an arm pending, one report whose number
       is 5 too high, then two in a row that are 5 and 9 too high, then
       every report 3 too high from then on (the link's ``report_fault``
       and ``report_number_offset`` settings)
     - one mismatch for the single report and two for the pair, with the
       arm kept and committing on its frame. Two mismatches for the lasting
       shift, the pending arm cancelled, NEXT_FRAME three further ahead of
       the framer's frames, no mismatch after, frames, model match
     - CI (control group)
   * - report_anchor
     - PM-QPSK at Es/N0 18 dB with tr slipping steadily, inserts at
       -3,000 ppm and drops at +3,000 ppm (``+slip_rate_ppm``). 1,200
       reports in pairs, each pair with its frame numbers 1,000 too high or
       right again (``report_number_offset``)
     - exactly two mismatches per pair, the second report of each pair
       re-anchors the trackers, at least one re-anchor on a beat with a slip,
       frames, model match. A drop on a reported start makes that report
       ambiguous and must cost no third mismatch
     - CI (readouts group, inserts; link group, drops)
   * - report_ambiguous
     - PM-QPSK at Es/N0 18 dB with drops at +2,600 ppm. The testbench mutes
       the framer's reports (``report_mute``) and drives two of its own: one
       that names a drop on lane 0 as the start of a frame numbered 1,000
       ahead, and one that places the next frame a length less one symbol
       later, as if the first had lost its first symbol there. Then the
       framer's reports return
     - two mismatches for the two reports, the frame after them marked on
       the exact symbol that the second report implies and on neither
       neighbour, two mismatches to return to the framer's frames, every
       frame found after that marked, model match
     - CI (link group)
   * - report_rows
     - PM-QPSK at Es/N0 18 dB, with the symbol rate set to drop one symbol
       (always on lane 0) about every frame and a half beat. The framer's
       reports are muted and the testbench drives its own, with numbers
       1,000 ahead of the framer's. Report A names a start on a drop, or a
       few symbols after it, and becomes the candidate. Report B names the
       next frame where the row (``+row``) of ctl's candidate table needs
       it, taken from the first drop that lies at the right distance after
       A's (each other drop starts a new A). Then the framer's reports
       return. The rows are listed below
     - the row reached within 400 drops, one mismatch per driven report
       but none for C, equal to the model's count of ``report_mismatch``
       events, the row's marks as listed below, every frame found after
       the return marked, model match
     - CI (link group)
   * - track_ramp
     - N = 64, PM-QPSK at Es/N0 18 dB. After link-up the symbol rate ramps
       to +1,500 ppm at 0.05 ppm per symbol, ten times the ramp that tr's
       loop follows, and stays there. An arm eight frames ahead waits
       when the ramp starts. The registers are watched for 200 clocks
       after the ramp (``+ramp_hold``), or 2,000 at N = 4, where the ramp
       ends within 30 clocks and its slip comes later
     - the arm cancelled (ARM_CANCELLED) and never committed, slip
       accounting through the whole run (below), TR_TRACK_LOST read
       within 32 clocks after the model's flag rises and never together
       with TR_LOCKED, the lock flag falls, the TRACK_LOST cause is set
       and drives ``irq_o``, the state falls to ACQ_TIMING and no further.
       Then link up, TR_LOCKED back, BER within the target over 200,000
       symbols and every frame found from then on marked, model match
       throughout. At N = 4 tr may follow the ramp at the cost of one
       slip, so a run whose model keeps its track passes instead when
       TR_TRACK_LOST is never read, the TRACK_LOST and LINK_DOWN causes
       and ``irq_o`` stay clear through the run, the state stays in
       ACQ_UP and the arm commits on its frame. Either way at most one
       slip is marked at N = 4
     - CI (link group) at N = 64, and at N = 4, 8 and 16 with the ramp
       scaled by (64/N)^2 (12.8, 3.2 and 0.8 ppm per symbol). At N = 8 one
       of the three slides at the onset of the ramp goes unreported (known
       failure)
   * - track_force
     - as track_ramp, but the rate ramps to +4,500 ppm at 0.005 ppm per
       symbol, which the loop follows, so the link stays up through the
       wraps beyond the synthesizer range and loses the track only beyond
       twice that range. The rate is held there for 2,000 clocks and ramps
       back to 0 ppm. Above about 3,000 ppm a report window holds more than
       eight slips, so reports may move the frame marks while the link is
       still up, as the control specification allows. Those marks are
       checked against the model only
     - as track_ramp
     - test-long at N = 64, and CI (link group) at N = 4, 8 and 16 with a
       ramp of 0.05 ppm per symbol
   * - threshold_track
     - PM-2-PPM-QPSK on a D = 0 link at Es/N0 7.8 dB with the use-case
       impairments, held up for 10^6 symbols after link-up. Near the
       threshold the averaged timing vector of tr's slide detector fades
       into its noise every 10^5 beats or so. Without the detector's
       confidence rule, seed 1 reports a drop 548 clocks after link-up and
       seed 7 an insert, neither of which moved a symbol
     - with the link up no slip counted in CNT_SLIP_DROP or
       CNT_SLIP_INSERT, no slip mark on the output, TR_TRACK_LOST clear in
       every read and its cause clear in IRQ_STATUS, no track loss in the
       model, STATUS in ACQ_UP in every read, every symbol accounted for
       (a false slide moves the settled distance by one), frames found,
       model match
     - CI (link group, seeds 1 and 7, about 20 s each)
   * - ppm_slips
     - PM-2-PPM-QPSK on a D = 9 link at Es/N0 18 dB, a drop and then an
       insert forced as in slips
     - slips counted both ways, one overrun beat per drop, an erased symbol
       per insert, at most four symbol errors per slip (the pair that the
       slip breaks, the next pair through the differential reference, and
       at a drop the pair that pal erases D symbols before, with its
       successor), no pair phase correction counted in CNT_PPM_FIX, BER
       within the target over PAL_PPM_HOLD beats and two frames after,
       model match
     - CI
   * - ppm_false_mark
     - PM-2-PPM-QPSK on a D = 0 link at Es/N0 7.8 dB with the use-case
       impairments. In the first clocks of ACQ_SEARCH a drop mark is forced
       on ctl's slip input (and on tr's slip output in the model) with no
       symbol dropped, as from a slide that tr reports without a whole-symbol
       move, which leaves pal's pair phase wrong
     - a pair phase correction counted in CNT_PPM_FIX, link up by the second
       assignment flip after the mark, frames found, model match
     - CI (seeds 8, 12 and 14). Not in the netlist runs, which keep no ctl
       port to force
   * - traffic, rotation in PM-16-QAM
     - ``+format=1`` at 18 dB (traffic) and 24 dB (rotation), and traffic on a
       D = 32 link for the decision-directed tracking at 2 GHz
     - as for PM-QPSK, and no cycle slip counted across the pi/2 step
     - CI (qam16 and smoke groups), test-long (D = 32)
   * - ber_point
     - one format at one Es/N0 with every use-case impairment
     - prints the BER, model match
     - accept-ber
   * - timing_lock
     - N = 64, random phase, ramp across +/-50 ppm, 10^6 symbols, TR_PHASE
       and its index read every few clocks
     - the sampling instant that each readout gives, against the channel's
       sample times and the nearest transmitted symbol: steady RMS error at
       most 0.02 symbol (about the mean of the second half), within 0.15
       symbol of that mean from a symbol index of at most 16,384 on, no
       slip, model match
     - accept-timing
   * - pullin
     - N = 64, PM-QPSK at 9.3 dB with random Jones matrix and linewidth
       1e-5, a random sampling phase, and for each acquisition a symbol-rate
       offset drawn in +/-50 ppm and a carrier offset in +/-0.078 Rs. The
       first acquisition starts from reset, and each further one
       (``+acquisitions``) from a soft restart
     - no slip counted in CNT_SLIP_DROP or CNT_SLIP_INSERT and no slip mark
       in the ``+pullin_symbols`` (20,000) after each start, which is past
       the end of the boosted pull-in, TR_PHASE read throughout and with
       ``+edge_acquisition`` at the window edge in that acquisition, model
       match
     - CI (cases, N = 64)
   * - cpe_window
     - PM-16-QAM at 17.5 dB on a D = 16 link (``+pol_delay``), carrier
       offset 0.01 Rs, random Jones matrix, linewidth 1e-5, frames of 4,096
       symbols. Two frames with the reset windows, then CPE_WINDOW and
       CPE_WINDOW_FINE set to 200 (``+window``, ``+window_fine``) and loaded
       by a switch that keeps the format, then 24 frames (``+frames``), with
       FREQ read at the end of each
     - BER within the target over the 24 frames and no frame above twice
       the target, the reset-window frames within the target, frames, model
       match
     - CI (cases)
   * - joint_switch
     - PM-QPSK at 24 dB on a D = 16 link. A switch to PS-QPSK
       (``+other_format``) and one back, then a pi/2 step of transmitted y
       and the same two switches, so that one round runs at an odd x/y
       quarter-turn parity
     - no symbol error from each arm to the end of the frame after its
       commit, no slip of y counted at any of the four switches, at most 4
       symbol errors across the step, frames, model match
     - CI (cases)
   * - tap_snapshot
     - bring-up in the format of ``+format`` (PM-16-QAM at 20 dB, PS-QPSK on
       a D = 16 link, PPM on a D = 9 link), with TAP_CTRL.SNAPSHOT written
       again as soon as the last snapshot's 36 words have been read, from
       the soft restart to four frames after link-up
     - TAP_STATUS reads DONE, and every word equals the filter tap that the
       model's eq shows for the block boundary where it served the same
       request. The model notes the rules of the rows behind each step, and
       the compared steps must cover every rule of the format (CMA, RDE and
       DD, CMA and PSCMA, PAIR and POWER). Model match
     - CI (readouts) at N = 8 and 64
   * - capture_eq
     - PM-QPSK at 16 dB, three captures at SYM_COUNT plus 2,000 to 6,000
       symbols on a random lane other than 0 with a random SHIFT of 0 to 3,
       the first and third of the eq output and the second of the cpe output
     - all 4,096 words equal the model's symbols of the same index at the
       same tap, shifted and clipped as mon stores them, frames, model match
     - CI (readouts), test-long at N = 64 (two captures)
   * - interrupts
     - PM-QPSK at 14 dB. Each cause is raised by its own trigger (a load-now
       while up, an arm of a passed frame, a load-now after a soft restart,
       reports with wrong numbers while an arm is pending far ahead,
       same-format commits, a loss of signal, a search timeout of 24 clocks,
       drops beyond the synthesizer range, a symbol rate of 4,500 ppm
       reached and left at 0.05 ppm per symbol for TRACK_LOST) while W1C
       writes of its bit follow one another every four clocks. Attempt k puts the clear
       clocks on phase k mod 4 of the cycle count and keeps them there
       until the link is up again, so any four attempts in a row offer
       every clock to an event that stays on the frame grid
     - irq_o equals the register mirror in every clock. The mirror sets a
       bit in the clock after the model's ``ctl_status`` event, clears it
       at the edge that ends the W1C's first access clock and keeps it set
       when the two meet, and irq_o is the OR of the bits that IRQ_ENABLE
       enables. IRQ_STATUS reads equal the mirror. Every cause is set and
       cleared, and every cause but ARM_REFUSED, ARM_LATE and LOAD_DONE is
       raised by an event in the clock of a clear (Cover points gives the
       reason for those three). Model match
     - CI (readouts)
   * - irq_again
     - PM-QPSK at 14 dB. Each cause that the link raises is set by one event
       and met by a second: LINK_UP from bring-up, an arm cancelled by
       DISARM and a second one by a loss of signal, a loss with the signal
       back for 64 clocks in the middle (LOS rises twice), two same-format
       commits, two wrong framer reports in a row, a search timeout of 24
       clocks, drops at 2,300 ppm, and 4,500 ppm reached and left at 0.05
       ppm per symbol (TRACK_LOST, and LINK_DOWN again). The bus stays idle
       while the test waits. ctl's status of the next clock is a register of
       the model, so the testbench sees an event one clock ahead and starts a
       W1C of that bit at once, whose first access clock is then the event
       clock
     - for each of the ten causes (all but ARM_REFUSED, ARM_LATE and
       LOAD_DONE) a W1C of its set bit meets a new event, IRQ_STATUS reads
       the bit set after it, irq_o is high in the clock after and equals the
       register mirror in every clock, the mirror counts the meeting with the
       bit set, model match
     - CI (readouts)
   * - offset_drift
     - as offset_edge, with FREQ read every few clocks from the start of the
       drift to its end. ``+foe_block_log2`` loads another foe block length at
       bring-up and ``+carrier_slew`` sets another drift rate
     - every FREQ read lies within 8,192 units (half the Rs/4 alias
       spacing) of the channel's offset at the read, and the checks of
       offset_edge at the end
     - CI (readouts) at N = 8 and 64

.. list-table:: report_rows cases
   :header-rows: 1

   * - ``+row``
     - reports
     - row of ctl's candidate table
     - marks
   * - 0
     - B on a drop on the candidate's start
     - ambiguous report, candidate one symbol earlier
     - the frame after B's marked on the candidate's start, moved by the
       drops before it, and on neither neighbour. Two mismatches to return
       to the framer's frames
   * - 1
     - B on a drop a symbol before the candidate's start
     - ambiguous report, equal
     - the frame after B's marked on B's implied start, moved by the drops
       before it, and on neither neighbour. Two mismatches to return to the
       framer's frames
   * - 2
     - A and B both on drops, B on the candidate's start
     - two ambiguous reports
     - no mark on either start, every frame found still marked, no
       mismatch on return
   * - 3
     - A on a drop and B off any drop on the candidate's start
     - ambiguous candidate, equal
     - as row 1
   * - 4
     - A a symbol after a drop, B off any drop on the candidate's start,
       which moves the x prediction there, and C on the next drop if it
       falls exactly on the next predicted start
     - ambiguous report, x prediction one symbol earlier
     - C's frame marked on its dropped start, and the frame after it one
       symbol before C's implied start and on neither neighbour. Two
       mismatches to return to the framer's frames

pdl_step was tried at the losses (``+pdl_db``) and rotations (``+sop_rate``)
below. With any rotation tried, the equalizer followed the rotation instead
and the singularity guard did not fire.

.. list-table:: pdl_step losses tried
   :header-rows: 1

   * - loss (dB)
     - rotation (radians per symbol)
     - singularity guard
   * - 20
     - 0
     - fired after 22,200 clocks
   * - 30
     - 0
     - fired after 12,508 clocks
   * - 10, 15
     - 0
     - not within 80,000 clocks
   * - 12
     - 1e-3
     - not within 20,000 clocks
   * - 20
     - 1e-4, 3e-3, 3e-2
     - not within 20,000 clocks
   * - 25
     - 1e-2
     - not within 20,000 clocks
   * - 30
     - 1e-4
     - not within 40,000 clocks
   * - 40
     - 1e-3
     - not within 40,000 clocks
   * - 40
     - 1e-2
     - not within 60,000 clocks

The slip accounting of the track tests follows every output beat. It takes
the symbols that the channel sent before sample 0 of the ADC beat that the
output beat came from (a total latency earlier), less the drops plus the
inserts marked on the output so far, less the symbols out. The Farrow window
spans a symbol and a half either way and a slide is reported some beats after
its symbol left, so this distance may move by up to three symbols from its
first value. A symbol lost or repeated without a slip report moves it for
good, and at 4,500 ppm a design that does not count slides moves it by
thousands. The test also takes the same distance with the fraction of the
symbol in progress at sample 0 of the ADC beat. Once the link is back and
the loop has settled, the sampling phase is near mid-window again, so this
distance must return to within half a symbol of its first value. A single
symbol that went without a mark fails this check, although it stays within
the three symbols above.

A slip during the timing pull-in is rare, about one acquisition in ten to
forty, so a single top-level run says little about it. The model study
``make -f dv/model/model.mk test-model-pullin`` (part of ``ci-model``)
therefore runs fe, cdc and tr in closed loop over the testbench channel at
N = 64 for 160 acquisitions on each of seeds 1 and 2, each from reset with its
own link, a symbol-rate offset drawn in +/-50 ppm, a random sampling phase, a
carrier offset in +/-0.078 Rs, random Jones matrix and linewidth 1e-5, at
9.3 dB. Each runs for 40,960 symbols, past the end of the pull-in and of the
acquisition boost, and any slip fails the study. It prints the rate, phase and
first slip index of every acquisition that slipped, and takes about a minute per
seed. ``make -f dv/model/model.mk pullin-study`` gives the longer statistic
outside CI, 320 acquisitions on each of seeds 1 to 5. The pullin test at the
top level covers such acquisitions on the RTL, bit exact. On seed 14 its first
acquisition stops tr's phase at the window edge during the boost, where a tr
that wrapped instead would count a slip. Seed 6, whose second acquisition
slipped there before tr stopped at the edge, no longer reaches it and is
listed as a known failure.

The link tests (report_ambiguous, report_rows, track_ramp, track_force and
threshold_track) sit in ``dv/tb/test_link.svh`` and take ``+row``, ``+slip_rate_ppm``,
``+ramp_target``, ``+ramp_slope``, ``+ramp_hold``, ``+force_ppm``,
``+force_ramp`` and ``+force_hold``.

Two slips closer than D cannot be made at the top level. tr's wrap
hysteresis needs more than a sample of travel between slips, at least five
beats, which is 40 symbols at N = 8, so pal's rule for close slips is left to
its unit testbench (``dv/unit/tb_pal.sv``, ``make -f dv/model/model.mk
test-unit-pal``). It drives random symbols with erasures and random frame and
y commit marks, places 60 pairs of slip marks per run, and compares every
output beat (symbols, erasure mask, sideband and status) with the model's
``pal`` step.

.. list-table::
   :header-rows: 1

   * - test
     - link and format
     - slip pairs
   * - drops
     - D = 32, PS-QPSK
     - two drops 8 symbols apart
   * - inserts
     - D = 32, 128-SP-QAM
     - two inserts 8 symbols apart
   * - drop_insert
     - D = 32, PS-QPSK, polarizations swapped
     - a drop and an insert 8 symbols apart, in both orders
   * - far
     - D = 32, 128-SP-QAM
     - two slips 40 symbols apart, every pair of directions
   * - short
     - D = 8, PS-QPSK, polarizations swapped
     - two slips 8 symbols apart, every pair of directions
   * - pair_phase
     - D = 8, PM-2-PPM-QPSK, PAL_PPM_HOLD 16
     - two slips 8 symbols apart, every pair of directions

The second mark of a pair is always placed in a later beat, since a beat
carries only one. The testbench also finds the offset at which the model read
each y half and fails a run in which no pair was read two positions away
(one for drop_insert, far, short and pair_phase), so a schedule that stops
exercising the rule cannot pass unnoticed.

pair_phase drives slot pairs instead of random symbols, with one slot in six
given the wrong power, and moves their phase by one symbol every 100 to 200
beats without a mark. The pair phase correction is on only in this run, and
the run fails unless the model corrects the phase at least twice.

cpe's two stages and the timing of its configuration fields are checked in
its own unit testbench (``dv/unit/tb_cpe.sv``, ``make -f dv/model/model.mk
test-unit-cpe``), at N = 8, 4 and 64 with seeds 1, 2 and 3. It drives
PM-16-QAM or 128-SP-QAM symbols with a Wiener carrier phase
(linewidth-symbol-time product 1e-5) and white Gaussian noise straight into
tdr_cpe, and compares every output beat (symbols, erasure mask, sideband,
phase return and status) with the model's ``cpe`` step. The configuration is
forced once before the first valid beat, with W = 32 and Wf = 20 unless the
table says otherwise.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - what it checks
   * - qam
     - PM-16-QAM, 16 dB
     - both stages, with the fine estimate in place of the coarse one
   * - qam_coarse
     - as qam, Wf = 0
     - the coarse estimate alone, with the fine stage off
   * - sp128
     - 128-SP-QAM with even D4 parity, 18 dB, a quarter turn of y every 700
       clocks
     - both stages on the 128-SP-QAM points, and each turn counted as a slip
       of y by the joint lock
   * - sp128_coarse
     - as sp128, Wf = 0
     - the joint lock behind the coarse estimate alone
   * - commit
     - PM-16-QAM at 14 dB, with commits on lanes 0 to 7 and a force at fixed
       clocks, then a clear
     - each field taken at its own stage from a commit or a force. The fine
       window steps through 40, 20, 7 (by the force), 0 on a commit into
       128-SP-QAM, 20 in PM-16-QAM and 33 on a commit into 128-SP-QAM
   * - mixed
     - random formats, windows (0 to 511, both windows), slip thresholds,
       commits, forces, clears, erasures, ramps and D, 11 dB
     - the generation rule and the clear rule of both stages in every
       format, and the phase return on delayed links
   * - phase
     - PM-16-QAM, 16 dB, W = Wf = 20
     - the phase error of the RTL's return, as in accept-phase
   * - edge
     - PM-16-QAM with the carrier held at pi/4, 16 dB, a clear at clock 1500
     - neighbouring coarse estimates on either side of +/-pi/4, derotated a
       quarter turn apart, in one fine window
   * - loud
     - PM-16-QAM at 20 dB, with one beat in 16 at 2.5 times and one in 64 at
       6 times the symbol scale, a clear at clock 1200
     - fourth powers at the 12-bit rail in the fine window sums, and input
       symbols clipped at full scale

Each run also prints the fine-stage cases that the model met, and fails if
one that it was written for is missing. Every run must turn middle-ring
symbols both ways (s = +1 and s = -1). loud must put a fine input at the
rail, edge must see neighbouring coarse estimates more than pi/4 apart,
which only the edge can cause, commit and mixed must take a commit that changes
the fine window, and commit, mixed, edge and loud must clear. The rail is
reached through the saturation of the fourth power, because the turned fourth
power of a middle-ring symbol stays below 503 in each part and cannot reach
the saturation of the turn. The model self-test checks the fine stage on its
own as well: noiseless middle-ring symbols, which the coarse stage leaves
out, must return their carrier phase within 24 units with the fine stage on
and a phase of 0 with it off. Noiseless symbols on all rings at 0.6 rad must
come within the same 24 units with the fine stage on or off. There the coarse
derotation drops 39 units of e, and a turn back by -4*e instead of the
applied angle would put the two-stage estimate about 48 units high.

Dispersion equalizer
~~~~~~~~~~~~~~~~~~~~

tdr_cdc is verified alone first and then in the chain (see Dispersion
equalizer in the chain below). The model self-test of the unit
(``make -f dv/model/model.mk test-model-cdc``, part of ``ci-model``) runs at
every N from 4 to 64 in both builds:

* The double build matches the reference below within 1e-9 LSB for random
  tables, the reach table, Gaussian samples and impulses, which checks the
  transform's structure, bin order, conjugate swap and scaling.
* In the fixed build the zero-dispersion table leaves a mean square per
  component of at most 0.07 LSB^2 on Gaussian samples at RMS 128, and none at
  N = 4, as the specification states.
* The table of ``sw/tdr_cdc_table.c`` at zero dispersion is (-j)^k exactly,
  and inside the band it is exp(-j*pi*k*f^2) with the delay of N samples
  within half an LSB of Q1.14 in each part.
* At the reach for a roll-off of 0.2 and a carrier offset of +/-0.098 Rs, the
  link's dispersed field through the reference with that table must come
  within 30 dB of the undispersed field N samples earlier in every lane,
  which keeps the penalty at PM-16-QAM's crossing (17.3 dB) under 0.3 dB
  (``link_reach``, N = 4, 8 and 64). The reach itself is searched per N by
  ``make -f dv/model/model.mk cdc-reach``, which also checks that a step
  beyond it falls below 30 dB.

The unit testbench (``dv/unit/tb_cdc.sv`` with ``dv/unit/unit_cdc.c``,
``make -f dv/model/model.mk test-unit-cdc``, part of ``ci-unit``) runs every
test at N = 8, 4 and 64 with seeds 1, 2 and 3, and the first test also from
a random start state. In every clock it compares ``valid_o``, both output
beats (zero when not valid), ``coef_o`` and the three status bits with the
model. It also keeps both tables itself by the specification's rules and
checks the model's reads and status against them, and the directed rows
check their outcomes against values worked out by hand from the rules.

Every valid output beat is also computed by a double-precision overlap-save
with a plain DFT (``dv/unit/cdc_reference.c``), which shares no code with the
model, using the table that the specification's timing makes active for that
block (the one active F + 3 clocks before the beat leaves). Over a run the
mean square per component must stay within 0.07 LSB^2 for beats of the
zero-dispersion table. For other tables without gain it must stay within
1/12 LSB^2 for the rounding to the output grid, plus for each internal
rounding a quarter of its LSB squared times the gain of the stages after it
(1/16 after a twiddle layer of the FFT, and 1/16 at even log2(4N) or 1/8 at
odd after the table product and the inverse transform's layers). That is
0.130, 0.208 and 0.193 LSB^2 at N = 4, 8 and 64. A beat that lies nearer the
reference of the table before or after its own fails, so a block that used a
neighbouring table is caught. Saturated beats and tables with gain are left
out of this comparison.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - pass
   * - random
     - Gaussian samples at RMS 128 with one beat in 20 not valid, a few bins
       of the standby table rewritten or a table of -1 to 1 times the reach
       written, and swaps at random clocks
     - model match, at least six swaps
   * - impulse
     - an impulse on every position of a beat in turn, one every other beat,
       through the zero-dispersion table, the reach table and -0.5 times the
       reach
     - model match, reference within its bound for both kinds of table
   * - tone
     - four pairs of tones on and between bins at an amplitude of 250
       through the zero-dispersion and the reach table
     - as impulse
   * - table
     - every bin written with values over the whole 16-bit range, writes
       beyond the table (N < 64), both tables read at all 256 indices before
       and after a swap, then a walk in which each bin alone holds 1.0 for
       one swap under Gaussian traffic
     - model match, zero read beyond the table, each of the 4N single-bin
       tables carries traffic that matches the reference
   * - swap
     - Gaussian traffic through the reach table and -0.7 times it, swapped at
       random clocks, a third of them with a second swap in the pending
       clock
     - model match, every accepted swap done once, no block nearer the other
       table, one output beat for every input beat
   * - saturate
     - full-scale samples through the zero-dispersion table, Gaussian
       samples at RMS 200 through a table of gain two, and full-scale tones
       through (32767, 32767) in every bin, then at N = 64 four edge blocks
       whose bin 0 product sum is exactly the 17-bit limit (below)
     - model match, saturation pulses as the model gives them, at least one,
       and no saturation in any edge block
   * - restart
     - reset mid-traffic with a swap pending and again with none, each with
       an access in the first clock after it, then one and five beats
       without valid as fe gives after a soft restart, the first with a swap
       pending across it, and an access in the first valid clock after each
     - model match, the zero-dispersion table and no pending swap after
       reset with the access served, tables and the pending swap kept across
       the beats without valid
   * - contention
     - the rows of the specification's table: a write in the swap's clock
       and while it is pending, reads of both tables while it is pending, a
       swap while one is pending, an access in the first clock after reset,
       and writes and reads beyond the table
     - model match and the outcome of every row

cdc has no soft-restart input, so the restart test stands in for a soft
restart with what fe delivers after one.

The edge blocks check that a sum which lands exactly on its limit is not
taken as saturated. Each block holds -512 - 512j on the N samples either
side of block position 0 and zero elsewhere, and the table delays by N with
a gain of 2.83, so the kept output is near zero. Bin 0 is then (-32768,
-32768) exactly, and with the coefficient (-32768, 32767) its product sum is
65535. Only at N = 64 can the table product reach its limit, because at the
smaller sizes the same block gives at most half of it. The testbench works
out this product sum itself and requires the model to flag none of the four
blocks.

Dispersion equalizer in the chain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the chain cdc sits between fe and tr, and the model has it in the same
place. The register mirror hands the table port to the model in the clocks
that the register map gives: a CDC_COEF read and a CDC_CTRL.SWAP in the
first access clock, a CDC_COEF write in the second. The write keeps the
bytes of the standby entry whose strobe is low. Every CDC_COEF read in every
test is compared with the model's table as it stood in the first access
clock, and every output beat with the model's beat, so a table that differs
in one bin shows up in the data as well.

A test runs on a fiber link when ``+dispersion`` (ps/nm) or ``+reach`` is
given. The line then applies that dispersion, and ``start_link`` writes the
table of ``sw/tdr_cdc_table.c`` for it over APB between the reset and the
soft restart of the bring-up, swaps it in and reads both tables back. The
reach runs take the whole reach that ``tdr_cdc_reach_ps_nm`` gives for the
line's roll-off of 0.2, which keeps 30 dB of signal over the wrapped residue
in every lane (785 ps/nm at N = 8, 8,292 ps/nm at N = 64). The share of it
is the one constant ``CDC_REACH_FRACTION`` in ``dv/tb/test_cdc.svh``.

.. list-table::
   :header-rows: 1
   :widths: 14 50 26 10

   * - test
     - stimulus
     - pass
     - runs
   * - cdc_swap
     - PM-QPSK with the use-case impairments at 12 dB on a 150 ps/nm fiber
       (``+swap_ps_nm``), up on the reset table, whose residual eq takes
       up. The 150 ps/nm table is loaded and swapped in, then the
       zero-dispersion table, each on the live link. With
       ``+fiber_switch`` the link starts without dispersion and the fiber
       changes with each swap, from the ADC beat one before the first input
       beat whose block uses the new table (T - F - fe_latency for a swap
       that reaches cdc in clock T)
     - BER within the target before and after each swap, the link up
       throughout, no slip mark, every sent symbol accounted for with the
       settled distance back within half a symbol, frame marks, both tables
       read back, CDC_SWAP_COUNT and SWAP_DONE, model match
     - CI, seed 1 on the fixed fiber and seed 2 with ``+fiber_switch``
   * - cdc_contention
     - PM-QPSK at 14 dB on a 100 ps/nm fiber. A swap, a read and a write
       each in the first clock after a reset, then on the live link with
       back-to-back transfers: a CDC_COEF write followed by the swap, the
       swap followed by a write, the swap followed by a read of either
       table, two swaps, a CDC_INDEX write followed by two reads, a read at
       INDEX 255, a W1C of SWAP_DONE right after its swap, and a swap in the
       clock of a soft restart
     - the outcome of each row of the interface specification's table,
       every read equal to the model, both tables read back after each row,
       BER within the target at the end, model match
     - CI
   * - cdc_reach
     - the format of ``+format`` at the reach with the use-case impairments,
       the carrier offset at +/-0.098 Rs (``+offset_sign``), at the Es/N0
       of the format's traffic run (12 dB, 18 dB in the 16-point formats),
       PS-QPSK on D = 16 and PM-2-PPM-QPSK on D = 9
     - BER within the target over 50,000 symbols, no slip from link-up
       on (slips during acquisition are printed), frames, model match
     - CI with one sign per format, the other signs and PM-QPSK at N = 64
       in ``test-long``
   * - cdc_carrier_step
     - PM-2-PPM-QPSK at the reach with the LO loop on, FOE_LO_SLEW from
       the dispersion as foe's specification chooses it and FOE_LO_SHIFT 1,
       so that the word pulls in within a few thousand clocks. A switch to
       PM-QPSK is armed four frames ahead, then the far-end carrier steps
       from 0.02 to 0.098 Rs. The word counts as settled once it stays
       within 64 LSB for 2,000 clocks
     - the commit on the first symbol of its frame with the commit record,
       the link up, every sent symbol accounted for by the slip marks, with
       the settled distance within half a symbol of the range from 0 to the
       link delay's own move (B times the word change over 65,536, in
       symbols), since tr's recentring takes the sampling phase back
       slowly, BER within the target after the pull-in, model match
     - CI
   * - cdc_restart
     - PM-QPSK at 14 dB at the reach, a reset in traffic with CDC_COEF read
       in the first clock after it, the table loaded again, then a soft
       restart with CDC_COEF read in the clock of the clear, and a second
       soft restart while the state is ACQ_TIMING
     - the zero-dispersion table in both halves after reset and CDC_INDEX
       and CDC_SWAP_COUNT back to 0, both tables and the count kept by the
       soft restart, link up after each with the time printed and tr's lock
       index within 16,384 symbols, BER within the target, model match. The
       restart in ACQ_TIMING reaches the cover point
       ``acquisition_cg.exit.timing_to_reset``, which the bring-up's own
       restart no longer does because tr's first valid beat now comes after
       it
     - CI, and at N = 64 in ``test-long``
   * - cdc_saturate
     - PM-QPSK at 14 dB, then the zero-dispersion table times 1.9 for 500
       clocks, the unit table back and a soft restart, because the clipped
       blocks can leave eq and cpe anywhere while the link stays up
     - CNT_CDC_SATURATED 0 before, equal to the model's count after and 0
       after CNT_CLEAR, the link back on the unit table with BER within the
       target, model match
     - CI

The register test covers the new registers with the rest of the map: reset
values, access types, strobes and the header. CDC_COEF reads a table rather
than a stored value, so the loops over the map read it but do not write it,
and a part of the register test of its own writes a pattern into the
standby table, reads both tables, wraps INDEX at 255 with STANDBY kept,
reads zero past the table and swaps.

A swap is pending only within the second access clock of its own CDC_CTRL
write, so from the bus no table access and no second swap can meet a
pending one. Those cases of cdc's own table (a write in the swap's clock or
while it is pending, a read while it is pending, a swap while one is
pending) are covered by the unit testbench, and the top-level test takes
the nearest ones the bus allows, the back-to-back transfers above. A W1C of
SWAP_DONE cannot reach csr in the clock in which cdc reports the swap
either, since that clock is at the earliest the setup clock of the next
transfer. The contention test clears it in the next clock and checks that
the clear wins there.

Slip cost
~~~~~~~~~

The slips test charges symbol errors to its slips by where they fall. The
bit checker logs the output index of every symbol error. Each slip mark
opens a window from 256 symbols before it to 2,048 after it. That holds the
pair that pal erases D symbols before a drop, the differential references on
both sides and the equalizer's span, with room to spare. Windows that
overlap merge and share their slips. The stretches between the forcings and
after the last one, where the line rate is back where it started, give the
background: the errors per compared symbol there outside every window. They
must hold at least 40,000 symbols (about 51,000 at N = 8). Then:

* each window may hold at most 8 errors per slip above its symbols times the
  background rate, and
* so may the whole measured span (windows, quiet stretches and the forcing
  between).

The second rule charges to the slips any error that the forcing causes away
from a mark, so a window that misses part of a slip's cost cannot hide it.
Compared symbols are the indices of a range less its erased ones. For
example, a PM-16-QAM run at 24 dB on D = 0 has a background of 0 in 50,768
quiet symbols, 2, 1, 1 and 0 errors in its four windows and 2 elsewhere, 6
over the run. Without the hold of tr's recentring term beyond the
synthesizer range (design review R-10), the same run failed the second rule
with 176 errors over the run, a burst away from the marks while the loop
recovered from the forcing.

BER acceptance
--------------

We sweep the chain model rather than the RTL, because sweeping the RTL in
0.1 dB steps over millions of symbols per point would take days in
simulation. ``dv/channel/ber_sweep.c`` runs the chain over the link model with every
impairment of the traffic use case, walking up from 6 dB in 0.1 dB steps
until the BER falls below the target, and interpolates the crossing in log BER.
It is built once against the fixed-point model and once against the double
model. The chain starts from the register reset values of the size it runs
at (``ACCEPT_SIZE``), as the RTL and the top-level runs do, so the timing
loop shifts and the frequency estimator block follow N, and the first line
of each sweep file gives them (at N = 8, ``ki_shift`` 7, ``kc_shift`` 6 and
``block_log2`` 8). A format passes when the two crossings lie within 0.3 dB and an RTL
``ber_point`` run at the fixed-point crossing matches the fixed-point model
beat for beat. The RTL therefore shares the fixed-point model's BER curve
wherever the two have been compared.

Cover points
------------

The cover points sit in ``dv/tb/tdr_cover.sv``, one module that the
testbench binds into ``tdr_top``. It reads the units' internal signals
through the bind's port list, so the unit RTL carries none of them, and it
is compiled into every simulator run and into the coverage build. The
points are cover properties and covergroup bins written without sequence
operators, which the coverage build would not check. The testbench itself
adds three cover properties: the link coming up, a drop on the output and a
commit mark on the output.

``make coverage`` prints every point with its count from the merged data of
the CI runs (``pass cover NAME (N hits)``). A point that no run reaches
prints ``FAIL cover NAME`` and fails the target, unless
``dv/tests/known_failures.txt`` names it with its reason. Line and branch
coverage must each stay at 90% or above.

.. list-table::
   :header-rows: 1

   * - cover point
     - points
     - reached by
   * - each acquisition state, and every exit of each
     - ``acquisition_cg.state``, ``acquisition_cg.exit``
     - traffic, restart, los, outage, swap_acquire, singularity,
       search_restart for ACQ_SEARCH to ACQ_RESET, and pdl_step for ACQ_UP
       to ACQ_CARRIER
   * - slip drop and insert, in each format, on D = 0, 8, 16 and 32
       (PS-QPSK not on D = 0)
     - ``slip_cg.slip``, 38 bins
     - slips in every format (the formats group), slip_switch
   * - a slip before, in and after the boundary beat of a commit, and
       inside D
     - ``slip_before_boundary``, ``slip_in_boundary``,
       ``slip_after_boundary``, ``slip_inside_delay``
     - slip_switch, both directions, and seed 3, whose scatter puts a slip
       in the beat just before a boundary beat
   * - commit in each of the 20 ordered format pairs, at every start lane
     - ``commit_cg.pair``, ``commit_cg.lane``
     - switch seeds 3 and 4 (17 pairs between them), switch seed 1 of the
       cases group (PS-QPSK to PM-2-PPM-QPSK and PM-2-PPM-QPSK to PM-QPSK)
       and offset_switch (PM-QPSK to PS-QPSK) for the pairs, and every lane
       from the commit and switch runs
   * - x and y commit marks in the same beat and in consecutive beats
     - ``marks_same_beat``, ``marks_next_beat``
     - commit and switch runs on D = 0 and D = 9 links
   * - arm accepted, refused, late, replaced, cancelled
     - ``arm_accepted``, ``arm_refused``, ``arm_late``, ``arm_replaced``,
       ``arm_cancelled``
     - rearm, arm_rules, registers
   * - report match, mismatch, and a slip between a start and its report
     - ``report_match``, ``report_mismatch``, ``report_after_slip``
     - traffic, late_report, wrong_report, slips
   * - each interrupt cause set, cleared and raised again in its clear clock
     - ``irq_NAME_set``, ``irq_NAME_cleared``, ``irq_NAME_again`` for the
       thirteen causes of IRQ_STATUS
     - interrupts (every cause set and cleared), registers, arm_rules,
       outage, and irq_again for ``irq_NAME_again`` of the ten causes that
       the link raises. ARM_REFUSED, ARM_LATE and LOAD_DONE cannot be raised
       in a clearing clock at all, because ctl raises them in the clock after
       the CTRL write's second access clock, before any later transfer
       reaches its first access clock
   * - every register read and written, with each strobe pattern
     - ``register_cg.read``, ``register_cg.write``, ``register_cg.strobe``,
       ``register_read_only_write``
     - registers
   * - each equalizer rule in use
     - ``rule_cg.rule`` (CMA, radius-directed, decision-directed, slot-pair
       energy, power decision, PS-CMA)
     - traffic in every format
   * - each capture state and its exits, trigger on every lane
     - ``capture_cg.state``, ``capture_cg.lane``, ``capture_armed``,
       ``capture_refused``, ``capture_wait_trigger``,
       ``capture_wait_cancel``, ``capture_wait_rearm``,
       ``capture_wait_reset``, ``capture_fill_done``,
       ``capture_fill_cancel``, ``capture_done_rearm``,
       ``capture_done_restart``
     - capture, seed 3 with ten captures for the lanes. Each capture run
       arms its first capture over one that still waits
   * - cdc swap pending, a swap with the link up, a saturated beat
     - ``cdc_swap_pending``, ``cdc_swap_in_traffic``, ``cdc_saturated``
     - cdc_swap, cdc_contention, cdc_saturate
   * - tr taking beats marked not valid after a reset or soft restart, and
       the first valid one
     - ``tr_invalid_beat``, ``tr_first_valid_beat``
     - every run that brings a link up

Use cases and corner cases
--------------------------

Each status names the run that measured it. The CI runs pass in the last CI
run, and the acceptance runs outside CI give the figures of the README's
results table.

.. list-table::
   :header-rows: 1

   * - requirement
     - test
     - status
   * - traffic in every format with all impairments, BER within 0.3 dB of
       the double model
     - traffic and the formats group (CI), accept-ber (all formats)
     - every format's fixed-point crossing lies within 0.05 dB of the double
       chain's, and the RTL run at each crossing is bit exact. Traffic in
       every format passes in CI at N = 8 and in test-long at N = 64
   * - live format switch, 20 pairs, 64 lanes, equal latency
     - switch (CI subset at N = 8), accept-switch
     - all 20 ordered pairs commit on their frame at N = 64 on D = 8 and
       D = 32 links with lane offsets that together reach every lane, with
       the latency unchanged and no bit error in the frame after, also with
       a slip between every arm and its commit
   * - timing lock through Doppler at N = 64
     - accept-timing
     - three seeds at 9.3 dB lock within 0.15 symbol from the first readout
       on, with an RMS error of 0.013 to 0.015 symbol and no slip in 10^6
       symbols
   * - PM-16-QAM phase accuracy against the double model
     - accept-phase
     - every point within 0.5% of the double model, and the two-stage
       estimate better than the coarse one at 16 dB (0.0453 against
       0.0659 rad at W = 20, 0.0349 against 0.0364 rad at W = 200)
   * - pi/2 slip costs at most four symbol errors and is counted
     - rotation
     - passes in every format. PS-QPSK (D = 16) costs two symbol errors
       and 128-SP-QAM (D = 0, 24 dB) none, and both count one slip of y.
       PM-QPSK, PM-16-QAM and PPM (D = 9) cost one symbol error each and
       count nothing, as the step is invisible there
   * - start at the CMA singularity
     - singularity (PS-QPSK, D = 16, y weakened by 6 dB and turned onto both
       axes)
     - passes on seeds 1, 2 and 3: one rebuild each, counted in ACQ_SEARCH
       4,344, 4,240 and 3,856 clocks after the start, link up 288, 368 and
       248 clocks after the loss ends, and no bit error in 600,000 bits
       after it. Seed 2 with ``+pdl_db=0``, the equal mixture that this test
       used before, comes up without a rebuild and fails the rebuild check
   * - offset near the Rs/8 edge
     - offset_edge, offset_drift
     - passes at N = 8, where FREQ stays within 644 units of the offset
       through the drift. At N = 64 it stays within 816 units with a block
       of 32 beats, the reset value there. With a block of 256 beats
       (16,384 symbols) the drift outran foe's lock step and the estimate
       took the Rs/4 alias at the edge
   * - wrong PPM pair phase after a timing slip
     - ppm_slips, ppm_false_mark
     - ppm_slips passes on a D = 9 link with the pair phase right and no
       correction needed. ppm_false_mark passes with one correction and at
       most one flip for seeds 1 to 16, except seed 5, whose link is still in
       ACQ_CARRIER after the 20,000 clocks of the link timeout. A hold
       counter that clears on a contrary beat instead of stepping down fails
       seeds 8, 12, 14, 15 and 16, and CI runs three of them
   * - loss of signal and reacquisition
     - los, outage, los_repeat
     - pass, also with a far-end change to PM-16-QAM during the outage.
       The control runs ``+los_gap=21839`` and ``+format=1,+los_gap=22095``
       end a loss with its last ACQ_TIMING beat in the last six beats of a
       foe block, which holds only the outage residue and is dropped for its
       zero average. foe still restarts its lock count at such a block, so
       the lock falls and the link comes back (1,800 clocks after the second
       loss in the first run). Single losses outside CI are listed below
   * - switch armed during a slip
     - slip_switch
     - passes for drops and inserts on a D = 32 link
   * - reset alone, in mid-traffic, access in the first clock after
     - registers, restart, capture
     - passes
   * - soft restart drops the beats in flight, then ACQ_RESET tags, and an
       access in the next clock
     - every test, restart and capture in mid-traffic
     - passes
   * - illegal polarization delay written by software
     - registers
     - passes
   * - random initial state
     - restart from a random start state of tdr_top
     - passes

Outside CI, los_repeat also ran with single losses (``+outages=1``). Losses
of 1,544 to 1,551 clocks in seeds 1 and 2, of 1,545, 1,547 and 1,550 clocks
in seed 3, of 3,083 and 3,339 clocks (the same end phase) and of 1,547
clocks in PM-16-QAM all pass with the model matched, as does seed 3 at
``+los_gap=21839``. The link is back 1,542 to 1,804 clocks after the loss in
seed 1, 2,822 to 3,082 in seed 3 and 5,125 to 5,132 in seed 2. The lengths
just outside the window (1,544 and 1,551) take about as long as those inside
it.

Netlist checks
--------------

Outside CI the synthesized and routed netlists are checked against the RTL.
``make pnr-<unit>`` lays out one unit and fails on a missing report or a line
that ``syn/pnr_summary.py`` cannot read, an unrouted net, a router DRC
violation, negative setup or hold slack at the slow or the fast corner, a
port without both a minimum and a maximum delay, or an equivalence verdict
other than proved for the routed netlist against the unit's RTL. ``make
gls`` synthesizes the whole design at N = 8 and runs the PM-QPSK traffic
test on the netlist with the PDK's cell models, every output beat checked
against the model as in RTL simulation. The cover points are bound only into
the RTL, because the netlist keeps neither tdr_top's parameter nor its
internal names. ``make gls-xstart`` starts the same netlist with every flop
unknown, applies reset and checks that every control output is known from
the first clock after reset and that an ID read in that clock returns the
ID. A unit whose RTL changes is laid out again and the gate-level runs are
repeated before a release.

Design review cases
-------------------

``doc/design_review.rst`` names the run that covers each case of the design
review, and every run it names is in CI or in one of the acceptance
targets.

Known failures
--------------

A test that fails when it is added stays in the suite. Each of its failing
runs gets a line in ``dv/tests/known_failures.txt``: the run's name as the
runner prints it (``slips N=8 seed 1``), then `` -- `` and the reason. The
runner then prints ``known failure: NAME (reason)`` and does not count the run
as failed, and the number of such runs appears on its own line above the
closing line. A listed run that passes prints ``now passes, remove from
known_failures.txt: NAME`` and fails its group, so a line is removed as soon
as its run passes. A run that has passed once is never listed, so any
regression fails CI. The model self-test and the link model test report no
single runs, so each counts as one run (``model selftest`` and
``channel test``). The list itself records which runs fail.

Running
-------

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
   * - ``make test``
     - link model test, model tests, unit tests, the top-level, control,
       PM-16-QAM, format, case, swap and readout tests at N = 8, the link
       tests, the random-start run and the N = 64 smoke run
   * - ``make coverage``
     - the CI runs at N = 8 in the Verilator build, ``COVERAGE_PARALLEL``
       (default 4) at a time, each with its own data file and log, with the
       merged line and branch summary and every cover point with its count
       in ``build/dv/coverage/summary.txt``
   * - ``make mutants``
     - every mutant of ``dv/mutants/mutants.tsv`` that has a catching test,
       each on its own copy of the design
   * - ``make -f dv/dv.mk test-long``
     - the PM-16-QAM runs at N = 64 and on a D = 32 link, 36 to 40 switches
       across slips in each direction, and the capture at N = 64. Short
       N = 64 traffic runs in PS-QPSK, 128-SP-QAM and PPM (70 to 120 s
       each) are listed as ``FORMAT_SMOKE_RUNS`` and run with
       ``LONG_RUNS='$(FORMAT_SMOKE_RUNS)'``
   * - ``make -f dv/dv.mk test-link``
     - report_ambiguous and report_anchor with drops at N = 8, track_ramp
       at N = 4, 8, 16 and 64, track_force at N = 4, 8 and 16, and
       threshold_track at N = 8. It is one
       of the ``make test`` groups, and track_force at N = 64 runs in
       test-long
   * - ``make -f dv/dv.mk accept-ber``
     - BER crossing per format, fixed-point against double chain, and an RTL
       run at the crossing
   * - ``make -f dv/dv.mk accept-timing``
     - timing lock at N = 64 on three seeds at 9.3 dB, with the lock time
       and RMS timing error from the TR_PHASE readout
   * - ``make -f dv/dv.mk accept-switch``
     - format-switch acceptance
   * - ``make pnr``, ``make pnr-<unit>``
     - layout of every unit (or one), its summary and the equivalence of
       each routed netlist with its RTL
   * - ``make gls``, ``make gls-xstart``
     - the gate-level traffic run and the unknown-start run of the whole
       design at N = 8

A single run is started with the simulator on ``rtl/tdr_sim.f``,
``dv/tb/tb_top.sv`` and the C files of ``dv/dv.mk``, with ``+test=NAME``,
``+seed=N`` and ``-GSYM_PER_CLK=N``. Further plusargs are ``+format``,
``+pol_delay``, ``+frame_len``, ``+esn0_db``, ``+measure_symbols``,
``+link_timeout`` and ``+max_cycles``, and for single tests ``+order``,
``+lane_offset``, ``+lane_step``, ``+exact_lane`` and ``+slips``
(switch), ``+slip_direction``, ``+max_slips`` and ``+all_slips``
(slip_switch), ``+new_format`` (outage), ``+outages``, ``+los_cycles``
and ``+los_gap`` (los_repeat), ``+captures`` (capture and
capture_eq), ``+timing_symbols`` and ``+lock_bound`` (timing_lock),
``+jones_theta`` (swap_acquire), ``+pdl_db`` and ``+event_clocks``
(singularity and pdl_step), ``+settle_frames`` (offset_switch),
``+foe_block_log2`` and ``+carrier_slew`` (offset_drift), ``+acquisitions``,
``+pullin_symbols`` and ``+edge_acquisition`` (pullin), ``+window``,
``+window_fine`` and ``+frames`` (cpe_window), and ``+other_format``
(joint_switch). The tests of the power-efficient formats and 128-SP-QAM sit
in ``dv/tb/test_formats.svh``, the tap snapshot, capture, interrupt and foe
drift tests in ``dv/tb/test_monitors.svh``, and cpe_window, joint_switch and
pullin in ``dv/tb/test_carrier.svh``, all of which ``tb_top.sv`` includes.

``make -f dv/dv.mk test`` runs its groups (``test-top``, ``test-control``,
``test-smoke``, ``test-qam16``, ``test-formats``, ``test-cases``,
``test-swap``, ``test-readouts``, ``test-link``, ``ci-unit``, ``ci-model``,
``ci-channel`` and ``test-random-start``) as many at a time as ``DV_JOBS`` sets (4 by
default), and shows each group's output in one piece when it ends. Every
group closes with ``NAME: N passed, M failed``, and the whole set with
``dv: N passed, M failed``, counting groups. The ``ci-`` groups run the model
and unit targets of ``dv/model/model.mk`` through the known-failures list.
Coverage (``ci-coverage``) and the mutants (``test-mutants``) are the
top-level targets ``make coverage`` and ``make mutants``, which CI runs beside
``make test``. A single group can be run alone, for example
``make -f dv/dv.mk test-top TOP_TESTS="restart los"``.

The testbench lints clean with the design under Verilator at every size:

.. code-block:: text

    verilator --lint-only -Wall --timing rtl/lint.vlt -f rtl/tdr_sim.f \
      dv/tb/tb_top.sv --top-module tb -GSYM_PER_CLK=8

Its waivers sit in the testbench sources, each with its reason.
