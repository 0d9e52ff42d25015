# tdr: coherent receiver DSP

tdr is a five-format coherent receiver for 100G-class optical inter-satellite
terminals, written in synthesizable SystemVerilog. It takes four ADC lanes at
two samples per symbol, removes chromatic dispersion on fiber links,
recovers timing, polarization, frequency and phase, decides the symbols and hands N decided symbols per clock to the FEC framer
over AXI4-Stream, on one 400 MHz clock. The format is chosen at run time and
switched on an exact frame boundary. This version follows release 1.0 and
carries its number: the ID register reads 0x54445210, whose low byte holds
the release number (`sw/tdr_regs.h`).

```
 ADC lanes                                                                   AXI4-Stream
 XI XQ YI YQ -> fe -> cdc -> tr -> [ctl tag] -> eq -> pal -> foe -> cpe -> det -> dif -> FEC
                             |                    ^                 |
                 synth word <+                    +--- cpe phase ---+
                                                      foe -> LO offset word (slew limited)
 ctl: generations, commit token, frame tracker, polarization assignment, acquisition
 mon: EVM, readouts, counters, tap readback   csr: APB4 registers, cdc tables, interrupt
```
The width is set by the top-level parameter `SYM_PER_CLK` (N), any power of
two from 4 to 64. The full-size design is N = 64 (`make synth`), layout runs
unit by unit at N = 8, or at N = 4 for the six largest units (`make pnr`),
and most simulation runs at N = 8.

## Features

- Input: four lanes (XI, XQ, YI, YQ) of 2N 8-bit samples per clock, always
  valid. Output: N symbols per beat with up to 8 decided bits, a 4-bit
  reliability and frame, commit, erasure and slip tags, no back-pressure.
- fe: DC removal, per-lane fractional skew, Gram-Schmidt IQ
  orthogonalization, AGC held through a loss of signal and trained on valid
  beats only, gain preset from the first non-zero input power at or above
  the loss-of-signal threshold, gains of all four lanes reported.
- tr: Gardner detector over the whole block, PI loop closed on its own cubic
  Farrow output, integral and recentring paths to the 24-bit synthesizer word,
  feed-forward preset at acquisition, a Farrow phase that stops at the
  window edge instead of wrapping during the acquisition boost, counted
  slips with N symbols per clock kept, a slide detector that reports a slip
  where the sampling phase slides through a symbol faster than the loop
  follows, a track-lost flag with its interrupt, and a readout of the
  sampling instant with its symbol index.
- eq: 2x2 butterfly with 9 T/2-spaced taps, block delayed LMS on a decimated
  lane subset, with CMA, radius-directed and decision-directed rules, PS-CMA
  on the aligned PS-QPSK pair with the relative phase psi from cpe, and for
  PM-2-PPM-QPSK a slot-pair energy rule on the followed pair phase followed by
  power decisions. Singularity guard, which counts only steps taken with a
  gradient, and atomic tap snapshot. A restart can load the direct, a linear
  or a circular 45-degree initial set.
- pal: polarization delay removal (D = 0 or 8 to 32) with fixed latency,
  pairs kept aligned through any sequence of slips, PS-QPSK lead test, PPM
  pair phase carried in the sideband.
- foe: fourth-power frequency estimate with exact per-lane integer phase
  ramps and the LO offset word. cpe: parallel feed-forward Viterbi-and-Viterbi
  with windows across lanes and beats, and for PM-16-QAM and 128-SP-QAM the
  two-stage QPSK partitioning of Rice, Rice and Cowley (A New Algorithm for
  16QAM Carrier Phase Estimation Using QPSK Partitioning, section 2), whose
  second stage turns the middle ring onto the QPSK points and sums every
  symbol in the input's frame, a parity-based joint x/y lock for 128-SP-QAM
  and PS-QPSK, parallel unwrap, counted cycle slips, carrier phase returned
  to the equalizer, and the carrier frequency measured from the slope of
  that phase returned to foe's ramp once both are locked, so that long
  windows see no residual frequency.
- det: Z4 rounding, D4 two-candidate even-parity decoding for 128-SP-QAM, the
  polarization-switched rule after a 45-degree 4D rotation for PS-QPSK, PPM
  slot decisions on the sideband pair phase, reliability from the candidate
  margin. dif: differential decoding and bit demapping of all five formats,
  with the y reference kept in the frame of cpe's joint turn, so a switch
  into or out of the joint-lock formats costs no error.
- ctl: shadow configuration committed at the first symbol of an armed frame
  through a token that travels with the data, slip-corrected frame tracker
  with exact re-anchoring rules for framer reports that a dropped symbol makes
  ambiguous, polarization assignment, acquisition sequencer with a
  frame-search flag, a fall-back to timing acquisition when tr loses
  track, and an escape that restarts the equalizer from the next initial
  set when an acquisition stays down for 16 search timeouts (at least
  16,384 clocks).
- csr: APB4 register map with a C header (`sw/tdr_regs.h`) and a level
  interrupt. mon: EVM sums, readouts, event counters, tap readback and a
  4,096-symbol capture of the equalizer or cpe output from an exact symbol
  index.
- cdc, the frequency-domain chromatic-dispersion equalizer for fiber links,
  between fe and tr (`doc/spec/cdc.rst`): overlap-save with a 4N-point
  radix-2 squared FFT and IFFT per polarization per clock, active and
  standby coefficient tables loaded over APB with a swap between two
  blocks, a saturation counter, a beat-valid mark from fe through cdc to
  tr, and `sw/tdr_cdc_table.c` to compute a table from the accumulated
  dispersion. Reset loads the zero-dispersion table, a pure delay, so a
  free-space link runs as before with a longer fixed latency. tr
  compensates the words that cdc adds to its synthesizer path with a Smith
  predictor, and foe's LO offset word moves at a programmable slew limit,
  so that the timing follows an LO pull-in on a dispersed link.

The specification is in `doc/` (reStructuredText): `doc/spec/overview.rst`
and one page per unit, the five formats' tables in `doc/spec/formats.rst`, the
ports, timing, reset and contention rules in `doc/interface.rst`, the register
map in `doc/registers.rst`, the design review in `doc/design_review.rst` and
the test plan in `doc/test_plan.rst`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, `tdr.f` (synthesis list) and `tdr_sim.f` (with the RAM macro models) |
| `dv/model/` | C reference model, bit exact and double precision from one source |
| `dv/channel/` | transmitters, channel, ADC, synthesizer, LO and framer models |
| `dv/tb/`, `dv/unit/` | top-level testbench and the tr, eq, cpe, pal and cdc unit testbenches |
| `dv/formal/` | D4 and PS-QPSK decision proofs and their assertions |
| `dv/mutants/` | mutation table and runner |
| `dv/coverage/` | coverage report and its exclusion list |
| `doc/` | specification |
| `syn/` | constraints and layout settings |
| `sw/` | register header, and the coefficient table function of cdc |
| `tools/` | everything specific to the synthesis, layout, simulation and equivalence tools, with their versions (`tools/README.rst`) |

## Use

`make lint test elab coverage formal mutants` is the check that CI runs.
`.ci/run` installs what it needs first and runs the six targets side by
side, with each target's jobs sized from the machine's cores and coverage,
the longest chain, started first. On this version it took 26 minutes on
the eight cores of the development machine, with test the longest at
26 minutes and coverage taking 25 (193 minutes of processor time). On two
of the cores (`taskset -c 0,1`) release 1.0 took 35.5 minutes, and this
version was not timed there. `lint` lints the
design at N = 4, 8 and 64 and the testbench, `test` runs the self-checking tests
(`dv/dv.mk`), `elab` reads the design for latches, loops and undriven or
multiply driven nets, `coverage` measures line and branch coverage and the
cover points, `formal` runs the D4 decision proofs and the exhaustive
PS-QPSK decision check, and `mutants` runs every mutant that has a catching
test.
The other targets are `make mutants-all` (the whole mutant table, equivalence
proofs included), `make synth`, `make synth-units`, `make pnr`, the gate-level
runs `make gls` and `make gls-xstart`, the long acceptance runs in `dv/dv.mk`
(`accept-ber`, `accept-phase`, `accept-timing`, `accept-timing-n8`,
`accept-switch`, `test-long`), and two studies of the model, the PM-16-QAM
loss study (`make -f dv/model/model.mk loss-study`) and the slip accounting beyond tr's
tracking range (`make -f dv/model/model.mk track-study`). Everything that
names the synthesis, layout, simulation and equivalence tools, with their
versions, is in `tools/` (`tools/README.rst`).

## Results

Every figure below names the make target that measured it. The `make test`
figures were measured on this version, at N = 8 unless the row says
otherwise. A row or paragraph whose figures come from an earlier run says
so: some are release 1.0's, and some come from this version before cdc
joined the chain and were not run again. Simulation figures come from the
fixed seeds of that target.

### Traffic, switching and acquisition

| figure | result | target | make target |
|---|---|---|---|
| double-precision model against closed-form AWGN BER at 3.8e-3, PM-QPSK | 9.33 against 9.23 dB | within 0.2 dB | `make test` (model, awgn ber) |
| the same, PM-16-QAM | 15.80 against 15.75 dB | within 0.2 dB | `make test` (model, awgn ber) |
| BER crossing of 3.8e-3 with every use-case impairment, fixed-point against double chain, N = 8: PM-QPSK, PM-16-QAM, PS-QPSK (D = 16), 128-SP-QAM, PM-2-PPM-QPSK | 10.14/10.12, 17.15/17.10, 8.04/8.04, 15.20/15.17 and 7.70/7.75 dB, every sweep point with the link up, and the RTL bit exact at each crossing rounded to 0.1 dB (BER 3.96e-3, 3.95e-3, 4.09e-3, 3.87e-3 and 3.83e-3) | within 0.3 dB | `make -f dv/dv.mk accept-ber` |
| PM-QPSK at N = 8 with every use-case impairment, 12 dB | BER 3.5e-4, every output beat equal to the bit-exact model | bit exact | `make test` (top, traffic) |
| the same at N = 64 | BER 3.3e-4, bit exact | bit exact | `make test` (smoke) |
| PM-16-QAM at N = 8, use-case impairments, 18 dB | BER 2.0e-3, bit exact | bit exact, below 3.8e-3 | `make test` (qam16) |
| PS-QPSK at N = 8, use-case impairments, 12 dB, D = 16 and D = 9 | no bit error in 150,000 bits each, bit exact | bit exact | `make test` (formats) |
| 128-SP-QAM at N = 8, use-case impairments, 18 dB, D = 0 and D = 16 | BER 1.0e-4 and 4.3e-5, bit exact | bit exact | `make test` (formats) |
| PM-2-PPM-QPSK at N = 8, use-case impairments, 12 dB, D = 0, 9 and 16 | no bit error in 150,000 bits each, bit exact | bit exact | `make test` (formats) |
| N = 64 traffic, PM-16-QAM (18 dB), PS-QPSK (12 dB), 128-SP-QAM (18 dB), PPM (12 dB) | BER 1.48e-3 over 400,384 bits, no error in 150,144 bits, 2.85e-6 over 350,336 bits and no error in 150,144 bits, bit exact | bit exact | `make -f dv/dv.mk test-long` |
| PM-16-QAM decision-directed tracking at 2 GHz on a D = 32 link, 18 dB | BER 1.89e-3 over 1.6 million bits, bit exact | below 3.8e-3 | `make -f dv/dv.mk test-long` |
| phase error of the PM-16-QAM two-stage estimator, RTL against the double model, windows of 20 and 200 symbols, 6 to 20 dB | every one of 16 points within 0.5% (0.48% at most), and the two-stage estimate better than the coarse stage alone at 16 dB (0.04529 against 0.06592 rad at W = 20, 0.03485 against 0.03637 rad at W = 200) | within 10%, fine better | `make -f dv/dv.mk accept-phase` |
| pi/2 rotation of one polarization: PM-QPSK, PM-16-QAM, PS-QPSK, 128-SP-QAM, PPM | 1, 1, 0, 2 and 1 symbol errors, counted as a y slip in PS-QPSK and 128-SP-QAM | at most 4, counted where visible | `make test` (top, qam16, cases) |
| two forced drops and two inserts: PM-QPSK D = 16, PS-QPSK D = 8 and 32, 128-SP-QAM D = 0 and 8 (24 dB) | 3, 2, 3, 3 and 5 symbol errors over the run against a background of 0, at most 3 in any slip's window, every frame mark kept, bit exact; the other format and D combinations within the target too, PM-16-QAM on D = 0, 8, 16 and 32 with 7, 14, 6 and 3 (2, 5, 0 and 1 of them outside the slip windows, at most 6 in a window) | at most 8 per slip above the background, in each slip's window and over the run | `make test` (top, formats) |
| PM-16-QAM slip links without the forcing, D = 0, 8, 16 and 32 (24 dB) | no symbol error in 205,760 symbols each | background | `make -f dv/dv.mk test-long` |
| four forced slips in PPM on a D = 9 link | pair phase right without a correction, no bit error after | bounded, counted | `make test` (cases, ppm_slips) |
| PS-QPSK start at the CMA singularity, seeds 1 to 3 | one rebuild of y in each, link up 288, 368 and 408 clocks after the loss ends, no bit error in 600,000 bits after | link up | `make test` (cases, singularity) |
| polarization-dependent loss of 30 dB stepped in on a live PM-QPSK link, 16 dB | fails, a known failure: no singularity rebuild, because tr's slide detector reports a false slide on the weakened vector 5,276 clocks after the step (Known issues) and the link leaves ACQ_UP straight for ACQ_TIMING with one slip mark, where the run expects one rebuild of y and an exit through ACQ_CARRIER. Link up again 2,232 clocks after the loss ends, no bit error in 800,000 bits after, bit exact | link back | `make test` (cases, pdl_step) |
| acquisition near a polarization swap, every format on D = 0 and D = 16, and PPM from a 45 degree mix | link up in every case, bit exact | link up | `make test` (swap) |
| a drop mark with no symbol dropped, forced in ACQ_SEARCH, PM-2-PPM-QPSK at 7.8 dB on a D = 0 link, seeds 8, 12 and 14 | one pair phase correction in each, link up 620, 620 and 2,412 clocks after the mark with 0, 0 and 1 assignment flips, bit exact | correction counted, link up by the second assignment flip | `make test` (cases, ppm_false_mark) |
| singularity guard with EQ_BLOCK_LOG2 = 0, PM-QPSK at 20 dB and 0.8 rad, five acquisitions | all five up in 3,357 to 5,553 clocks (none came up before the guard counted only gradient steps) | link up | `make test` (cases, guard_block) |
| y weakened by 12 dB for 3,000 clocks on a live PM-QPSK link near a swap, 22 dB | link back 14,772 clocks after the loss ends through one escape, 37 rebuilds (rebuilt for ever before the escape) | link up | `make test` (cases, guard_mixture) |
| PM-16-QAM at 45 degrees, 24 dB, eight acquisitions | eight of eight up, the slowest after one escape in 31,261 clocks (two of eight stalled for good before) | every acquisition up | `make test` (cases, qam16_diagonal) |
| PM-2-PPM-QPSK with FE_LOS_THRESHOLD = 0, four soft restarts | every acquisition up in 1,581 to 2,861 clocks (every one stalled before) | link up | `make test` (cases, los_zero) |
| PM-16-QAM with both cpe windows at 200 symbols, loaded by a switch, 17.5 dB, D = 16 | BER 3.0e-3 over 24 frames, worst frame 161 symbol errors, bit exact (4.9e-3, stretches 45 degrees off, before the frequency return) | below 3.8e-3 | `make test` (cases, cpe_window) |
| switches into PS-QPSK and back at both x/y quarter-turn parities, 24 dB | no symbol error and no y slip at any of the four switches, bit exact | no error | `make test` (cases, joint_switch) |
| acquisitions at N = 64 across +/-50 ppm from a random sampling phase, 9.3 dB, closed-loop model of fe, cdc and tr | no slip in 1,600 acquisitions (14 of 160 slipped before the stop at the window edge) | no slip | `make -f dv/model/model.mk test-model-pullin` (two seeds in CI), `pullin-study` |
| the same in the RTL, seed 14, whose first acquisition draws -49.732 ppm | the Farrow phase stops at the window edge (20 reads there), no slip, bit exact. A model with the wrap instead of the stop inserts a slip at the same step | no slip | `make test` (cases, pullin) |
| switch into PS-QPSK after a carrier step to 2 GHz | no bit error in the frame after the switch | within target | `make test` (cases, offset_switch) |
| carrier offset drifting at 1e-6 Rs per symbol through the Rs/8 edge, N = 8 and N = 64, outside the operating range at twice its drift (Known issues) | every FREQ read within 660 and 971 units of the true offset (half the alias spacing is 8,192), BER 1.5e-5 at N = 64 | no alias | `make test` (top, offset_edge; readouts, offset_drift) |
| configuration commit at N = 8 on every start lane | first symbol of the armed frame, latency 197.497 to 197.504 clocks | exact, latency unchanged | `make test` (control, commit) |
| switches among all five formats at N = 8 on a D = 9 link, into and out of PPM on odd lanes, and the ten pairs that complete the 20 | each on the first symbol of its frame, latency 197.498 to 197.502 clocks, no bit error in the frame after. In the exact-lane run of seed 1 two switches (PM-QPSK to PPM and PPM to PS-QPSK) committed on lanes 2 and 4 where lanes 1 and 3 were aimed at, so that run failed. The testbench has since changed that run's aim, and no run with the new aim is in these results | exact | `make test` (qam16, cases) |
| format switches at N = 64, all 20 ordered pairs, D = 8 and 32, four lane offsets together reaching 53 of the 64 lanes, and with a forced slip between every arm and commit | 20 of 20 exact in each of seeds 1 to 5, latency 177.500 clocks, and 177.492 to 177.508 with a slip between arm and commit, no bit error in the frame after. At N = 8 on a D = 9 link 20 of 20, latency 197.499 to 197.502 clocks | all 20 exact | `make -f dv/dv.mk accept-switch` |
| a second arm whose command reaches ctl in the clock of the token's insertion, two switches (to PM-16-QAM and back) on a D = 16 link, 18 dB | ARM_REFUSED and COMMITTED without ARM_LATE in both switches, two commit marks, bit exact | refused, armed frame committed | `make test` (control, arm_insertion) |
| exit from ACQ_UP while the token is on det's output or one or two clocks later, by a soft restart and by a loss of signal, three switches between PM-QPSK and PM-16-QAM on a D = 16 link, 18 dB | the flight ended with no token left and no COMMIT_DONE, link up again after 2,021 to 3,558 clocks (soft restart) and 2,021 to 4,836 clocks (loss of signal) in the new format, bit exact | COMMITTED without COMMIT_DONE, link back in the new format | `make test` (control, exit_in_dif) |
| switches armed across slips (drop and insert, before, in and after the boundary beat, inside D) | every commit exact | exact | `make test` (control, slip_switch) |
| outage of 1,000 clocks, and restart or loss of signal with the token in flight | link back, BER target met after reacquisition | below 3.8e-3 | `make test` (control, top) |
| two losses of signal of 1,500 clocks, the second ending with its last ACQ_TIMING beat in a foe block dropped for its zero average, PM-QPSK 14 dB and PM-16-QAM 20 dB | link back 2,057 and 3,849 clocks after the second loss, BER target met, bit exact, with two slip marks before the PM-QPSK link came back. The gaps (21,839 and 22,095 clocks) were chosen on the chain without cdc, and the logs do not show whether the last ACQ_TIMING beat still falls in a dropped foe block | link back | `make test` (control, los_repeat) |

### Timing recovery, frame tracking and readouts

| figure | result | target | make target |
|---|---|---|---|
| timing at N = 64 with cdc in place (zero-dispersion table), random sampling phase, rate ramping across +/-50 ppm, 9.3 dB, 3 seeds | within 0.15 symbol from symbol 9,024 on (readouts come about 1,300 symbols apart), RMS error 0.0141, 0.0121 and 0.0154 symbol, no slip in 10^6 symbols. Not run at the reach | 16,384 symbols, 0.02 symbol, no slip | `make -f dv/dv.mk accept-timing` |
| timing at N = 8, the same test: random sampling phase, no carrier offset or phase noise, rate starting at random within +/-50 ppm and ramping between -50 and +50 ppm at 2e-4 ppm per symbol, 10^6 symbols, 4 seeds at 11 and 9.3 dB. TR_PHASE and its index are read every 20 clocks against the channel's sampling times, and the RMS is taken about the mean over the second half of the readouts | RMS error 0.0314, 0.0298, 0.0315 and 0.0299 symbol at 11 dB and 0.0385, 0.0361, 0.0383 and 0.0360 at 9.3 dB, so every run fails the RMS check (Known issues). Within 0.15 symbol from symbol 1,368 on, except seed 1 at 9.3 dB, where a readout leaves that bound until symbol 85,208. No slip in 10^6 symbols, bit exact | 16,384 symbols, 0.02 symbol, no slip | `make -f dv/dv.mk accept-timing-n8` |
| PM-2-PPM-QPSK held up for 10^6 symbols near the threshold (7.8 dB, D = 0, use-case impairments), N = 8, seeds 1 and 7 | no slip counted or marked in 125,012 clocks with the link up, TR_TRACK_LOST clear and STATUS in ACQ_UP in all 15,625 reads, distance 0 to +1 symbol (settled -0.037 and -0.001), BER 3.48e-3 and 3.61e-3 over 3,000,288 bits, bit exact | no slip and no track loss | `make test` (link, threshold_track) |
| rate ramp of 0.05 ppm per symbol to 1,500 ppm at N = 64, ten times steeper than tr's loop follows, 18 dB | 26 drops marked, and on seed 1 every sent symbol accounted for by the marks (distance 0 to +2 symbols, settled distance +0.006 symbol from its start), TR_TRACK_LOST and its interrupt, state back to ACQ_TIMING only, link back 1,372 clocks after, no bit error, bit exact | every symbol counted, link back | `make test` (link, track_ramp) |
| the same ramp scaled by (64/N)^2 at N = 16, 8 and 4 (0.8, 3.2 and 12.8 ppm per symbol), 18 dB | 6, 3 and 1 drops marked, distance -1 to +1, 0 to +3 and 0 to +2 symbols, settled distance -0.001, +1.015 and +0.030 symbols from its start, no bit error after, bit exact; TR_TRACK_LOST at every N. At N = 8 the settled distance moves by 1.015 symbols, so one symbol at the onset is lost without a mark (known failure) | every symbol counted, link back | `make test` (link, track_ramp) |
| forcing at 4,500 ppm at N = 64, 18 dB | 1,663 drops and 46 inserts marked, distance -1 to +2 symbols and 0 at the end, lock and track lost, link back after the forcing with BER 2.5e-6 over 800,000 bits, bit exact | every symbol counted, link back | `make -f dv/dv.mk test-long` (track_force) |
| forcing at 4,500 ppm at N = 16, 8 and 4 (0.05 ppm per symbol), 18 dB | 215 drops and 4 inserts, 170 drops and 150 drops marked, distance -1 to +1, 0 to +2 and 0 to +2 symbols (settled +0.001, +0.006 and +0.014), lock and track lost, no bit error after, bit exact | every symbol counted, link back | `make test` (link, track_force) |
| slip accounting of the chain model beyond tr's follow range, N = 64, 18 dB, 12 dB and 9.3 dB, and the track tests' ramps and forcing at N = 4, 8 and 16, 18 dB | every symbol counted at 18 dB at every N and on the N = 64 ramp at 12 dB; at N = 64 up to 3 symbols missed on the ramp at 9.3 dB and up to 3 and 14 at 4,500 ppm at 12 and 9.3 dB (release 1.0's run, before cdc joined the chain, not run on this version) | every symbol counted (missed below 18 dB) | `make -f dv/model/model.mk track-study` |
| the +/-50 ppm use case at 9.3 dB, N = 64 (3 seeds), 16, 8 and 4 | no slip and no track loss in 10^6 symbols (release 1.0's run, before cdc joined the chain, not run on this version) | no slip | `make -f dv/model/model.mk track-study` |
| wrong framer reports (single, paired, lasting) and re-anchoring on a link dropping at 3,000 ppm | one mismatch and no move for a single wrong report, two for a lasting shift, frames and beats equal to the model | as specified | `make test` (control, wrong_report; link, report_anchor) |
| first framer report made ambiguous by a drop on the frame's first symbol | no link-up on it, link up on the next report, the next frame marked on its exact symbol | exact | `make test` (link, report_ambiguous) |
| the rows of ctl's candidate table with an ambiguous report or candidate, on drops of a link at about 2,440 ppm: anchor on the candidate one symbol before the report's implied start, anchor on the implied start, two ambiguous reports, an ambiguous candidate met exactly, and an ambiguous report on the x prediction | the next frame marked on the start the table gives and on neither neighbour (no move for two ambiguous reports), one mismatch per report and none for the report that agrees with the prediction one symbol earlier, equal to the model, bit exact | as specified | `make test` (link, report_rows) |
| tap snapshot read over APB against the model, every equalizer rule (PM-16-QAM, PS-QPSK D = 16, PPM D = 9), N = 8 and 64 | every one of the 36 words equal to the model's taps in 14 to 36 snapshots a run, and every run shows a step of each rule of its format (at N = 8 for PM-16-QAM 12 CMA, 1 radius-directed and 22 decision-directed snapshots) | equal | `make test` (readouts, tap_snapshot) |
| capture of the equalizer and cpe outputs from a random lane with a random shift | 3 x 4,096 words equal to the model at N = 8, and the eq and cpe captures at N = 64 (`test-long`) | equal | `make test` (readouts, capture_eq), `make -f dv/dv.mk test-long` |
| interrupts: every cause set and cleared, and raised again in the clock of its clear where the bus can reach it | every cause set and cleared, ten of the 13 met by a clear in their event clock (the other three cannot be, see Known issues), irq_o equal to the register mirror in every one of 85,158 clocks, bit exact | equal | `make test` (readouts, interrupts) |
| each of the ten causes that the link raises set, then raised again by an event in the first access clock of the W1C that clears it | the bit read back set and irq_o high after all ten meetings, irq_o equal to the register mirror in all 45,448 clocks, bit exact | bit stays set | `make test` (readouts, irq_again) |
| EVM windows, across a soft restart and under hold | equal to the model's sums | equal | `make test` (readouts, evm) |

### Verification

| figure | result | target | make target |
|---|---|---|---|
| tr, eq, cpe, pal and cdc unit testbenches at N = 4, 8 and 64 | 104 runs bit exact with the model | bit exact | `make test` (unit) |
| pal's pair phase on PM-2-PPM-QPSK slot pairs whose phase moves by one symbol without a mark, with slips 8 symbols apart, D = 8, N = 8, 4 and 64 | every beat equal to the model (1,658, 3,003 and 496 beats), 11, 18 and 4 pair phase corrections, no pair lost | bit exact, phase corrected | `make test` (unit, pal pair_phase) |
| D4 decision: even parity and nearest point | proved at 3-bit components over all 256 points, parity and tie rule at 6 bits, bounded depth 3, which covers the two-stage pipeline | proved | `make formal` |
| PS-QPSK decision against the rotated polarization rule | checked for every one of the 1,048,576 inputs at 5-bit components by exhaustive simulation, no error | no error | `make formal` |
| line and branch coverage of the CI runs at N = 8 | 93.6% of lines (1,604 of 1,713) and 94.3% of branches (1,018 of 1,080), cdc included, no exclusion. cdc_contention is left out of the coverage runs (Known issues) | 90% | `make coverage` |
| cover points of the test plan | 272 of 275 reached in 116 coverage runs. Not reached, with their reason in the known-failures list: the three causes that the bus cannot meet with a clear in their event clock (ARM_REFUSED, ARM_LATE, LOAD_DONE) | every point | `make coverage` |
| mutation table, 38 deliberate one-line test bugs, every one on a live line, 19 in control logic, six of them on cdc | 31 killed by their named tests, 5 proved equivalent on this version (M04, M08, M11, M16 and M39), 2 waived | all caught | `make mutants`, and the proofs by `python3 dv/mutants/run_mutants.py run M04 M08 M11 M16 M39` (part of `make mutants-all`) |

### Synthesis and layout

Every unit port has an arrival time (`syn/constraint.sdc`). The receiving
unit takes it as its input delay and the driving unit as an output delay of
the rest of the period, so the two checks of a path between units add up to
the period. Unit ports are timed on a virtual clock. Synthesis counts their
delays from the clock at the unit's registers, and most ports arrive at
0.2 T there. Once the clock tree is built, layout counts them from the clock
at the unit's clock pin and gives every unit's tree a budget of 400 ps at
the slow corner (`syn/clock_tree.tcl`), so most ports arrive 400 ps plus
0.2 T after that edge. A unit with a deeper tree spends its own output
share, and a shallower one leaves its receiver less of the period. Hold
counts from the clock pin, and every unit port changes no earlier than
100 ps after the edge. csr's requests to mon and cdc arrive at 0.3 T, mon's
answer at 0.5 T, and ctl's cfg_load_o and cfg_force_o at 0.16 T, which
leaves the top's gate into fe and tr 50 ps after the clock uncertainty. The
top's ports, and the unit ports wired straight to them, take 0.2 T in and
out on the real clock, counted from its source with the tree included.
`make synth-top` times the top's logic between the units and the reset from
its synchronizer to every unit. The output ports of fe, tr, eq, ctl, foe
and cdc that missed their budget in earlier versions leave flops of their
own (copies of the internal registers, written from the same next value
and checked against them by assertions), so every port keeps its value and
clock. tr's valid_o and lock flag, and ctl's clear, pending and swap
outputs, still share their flop with logic inside the unit.

`make synth` synthesizes each unit of the N = 64 design alone and the top
with the units as black boxes, because one run of the whole design went past
16 GB. The first line of each unit's summary gives the worst estimated setup
slack over every kept module of that unit, with the buffers layout adds. The
estimate gives each kept module's border a share of the period, so a path
that crosses a kept border is timed in pieces. Large modules that repeat
across lanes are kept whole, because each is then built once for all its
places, which keeps a unit's run within memory. Small modules whose ports
are combinational are flattened into their parents in the units that list
their kept modules in the `Makefile` (`SYNTH_KEEP_<unit>`), so their paths
are timed from register to register:

| unit | modules kept at N = 64 | why |
|---|---|---|
| tr | the Farrow interpolator and the adder trees | most of tr's cells; the Gardner detector, the preset with its CORDIC, the weight table and the slide detector pass the loop's sum, the preset's valid, the Farrow phase and the Farrow output between their ports without a register |
| eq | the butterfly lanes and the error lanes | 83% of eq's cells, every output from a register; the rotators, the lead pick, the history, the adaptation and the delay lines have combinational ports |
| foe | the fourth powers, the beat sums, the CORDIC and the rotator's multipliers | outputs from registers; the phase ramp reaches the table rotator's coefficient register through its fold, table read and signs |
| cdc | the transforms and the table products | built once for the four transforms and the two polarizations; the samples and bins between them, the table's next value into each product's own copy of the active table, and the product's saturation flag go straight into a register on the receiving side |
| every other unit | every module | |

The rows of fe, cdc, tr, eq, ctl and the top were run on this version's
RTL and constraints. The rows of pal, foe, cpe, det, dif, mon and csr were
not run again, because this version changes neither their RTL nor their
constraints. The first
slack is the worst of the estimate over the unit's kept modules, with the
buffers layout adds, as the unit's summary gives it. The second is
synthesis's own verdict on the unit, as its log states it, the lower of
that estimate and a timing of the whole unit with longer wires and less
repair. Over 4 million cells it leaves out the paths across kept borders.

| unit | cells at N = 64 | worst estimated setup slack, N = 64 (ps) | whole unit (ps) | worst path | make target |
|---|---|---|---|---|---|
| fe | 1,550,589 | +0.2 | +5 | the DC update from the block sum (`u_dc_sum/sum_o` to `dc_q`), and next the skew products (`tap_q` to `product_q`) at +4.7 | `make synth-full-fe` |
| cdc | 4,269,392 | +4.0 | +4 | the inverse transform's output into the kept samples (`u_inverse/data_o` to `kept_q`), and next the table product's own copy of the active table at its border (`active_next_i` to `active_q`) at +4.1 | `make synth-full-cdc` |
| tr | 1,127,976 | +0.5 | +0 | a product of the kept Farrow (`tap_q` to `product_q`) | `make synth-full-tr` |
| eq | 3,873,438 | +4.5 | +23 | an error lane's row input across its kept border (`row_i` to `row_in_q`), and in the whole unit an error lane's gradient product (`error_q` to `product_q`) | `make synth-full-eq` |
| pal | 65,920 | +4.1 | +4 | `y_o` into the lead test across its kept border | `make synth-full-pal` |
| foe | 752,399 | +4.4 | +12 | cpe's frequency valid into the lane offsets | `make synth-full-foe` |
| cpe | 4,352,507 | +0.6 | +1 | the slip flags into the unwrapped phase (`fresh_step_q` to `phase_q` in the unwrap), after the tracker's lock input got a register of its own | `make synth-full-cpe` |
| det | 252,007 | +2.8 | +145 | the EVM adder tree | `make synth-full-det` |
| dif | 10,172 | +1.1 | +286 | | `make synth-full-dif` |
| ctl | 9,458 | +1.5 | +190 | | `make synth-full-ctl` |
| mon | 59,991 | +11.4 | +25 | | `make synth-full-mon` |
| csr | 2,383 | +3.6 | +29 | | `make synth-full-csr` |
| top, units as black boxes | 10,771 | +347.4 | +21 | ctl's cfg_force_o through the top's gate into fe's cfg_load_i | `make synth-top` |

The estimate moves by up to about 30 ps from run to run on the same paths,
so margins of a few picoseconds either way are not settled. cdc at N = 8
and N = 32, `make synth-units` (N = 8) and the whole design at N = 64 were
not run on this version.

`make pnr` lays out the twelve units one at a time from one configuration
(`syn/config.mk`, with the few settings of a single unit in
`syn/units/<unit>.mk`) and one SDC (`syn/constraint.sdc`), then proves each
routed netlist equal to its RTL. det, dif, pal, mon and ctl are laid out at
N = 8 (csr has no N). eq, cpe, fe, tr, foe and cdc are laid out at N = 4,
because at N = 8 each passes 40,000 cells by far. Timing is read at the
slow (WC) and the fast (BC) corner on the routed design, and every input
and output port has a minimum and a maximum delay. The run ends with
`syn/pnr_summary.py`, which fails on a missing report or a line it cannot
read, an unrouted net, a router DRC violation, negative slack at either
corner or an equivalence verdict other than proved. The rows of ctl, tr,
fe, cdc and eq are layouts of this version's RTL and constraints. det, dif,
pal, mon, csr, foe and cpe were not laid out again, because this version
changes neither their RTL nor their constraints. Every row has every net
routed, no router DRC violation, slack of zero or more at both corners and
its routed netlist proved equal to its RTL, so `make pnr` passes.

| unit | N | placed cells | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | equivalence | make target |
|---|---|---|---|---|---|---|---|---|
| det | 8 | 35,357 | +512.6 | +30.1 | +669.8 | +8.6 | proved | `make pnr-det` |
| dif | 8 | 1,938 | +594.6 | +6.6 | +723.6 | +9.0 | proved | `make pnr-dif` |
| pal | 8 | 25,863 | +459.4 | +26.8 | +651.7 | +13.3 | proved | `make pnr-pal` |
| mon | 8 | 24,481 | +266.9 | +45.0 | +651.1 | +22.9 | proved | `make pnr-mon` |
| ctl | 8 | 11,304 | +230.6 | +17.0 | +609.3 | +8.8 | proved | `make pnr-ctl` |
| csr | | 3,509 | +91.7 | +8.2 | +149.8 | +1.9 | proved | `make pnr-csr` |
| foe | 4 | 60,337 | +190.3 | +44.2 | +664.8 | +12.4 | proved | `make pnr-foe` |
| tr | 4 | 107,319 | +461.8 | +48.2 | +647.5 | +14.4 | proved | `make pnr-tr` |
| fe | 4 | 109,682 | +415.7 | +48.8 | +641.8 | +13.0 | proved | `make pnr-fe` |
| cdc | 4 | 143,302 | +358.4 | +34.9 | +622.8 | +7.9 | proved | `make pnr-cdc` |
| eq | 4 | 620,852 | +33.8 | +33.9 | +487.1 | +4.4 | proved | `make pnr-eq` |
| cpe | 4 | 276,886 | +316.7 | +24.1 | +552.9 | +4.2 | proved | `make pnr-cpe` |

Placed cells count the taps but not the fill. eq's worst setup path lies
between its own registers, and its ports keep +216.2 ps. csr's worst is the
table write that passes cdc's entry from cdc_coef_i to cdc_req_o
within one share. The layout at N = 4 has shorter paths than N = 64
(narrower prefix trees and sums), so it does not settle the N = 64
estimate above. cpe repairs hold with a margin of 20 ps
(`syn/units/cpe.mk`), because without it a flop that feeds a look-ahead
RAM macro directly missed hold at the fast corner by 4.8 ps (the macro
needs 50 ps of hold there).

`make gls` synthesizes the whole design at N = 8 in one run and runs the
top-level PM-QPSK traffic test on the netlist with the PDK's cell models,
cut short but past link-up, with every output beat checked against the
model. `make gls-xstart` starts the same netlist with every flop unknown
and checks the control outputs from reset on. The netlist stays in
`build/`.

| figure | result | target | make target |
|---|---|---|---|
| gate-level netlist of the whole design at N = 8 (2,028,697 cells), PM-QPSK traffic with every use-case impairment | link up after 5,516 cycles, BER 4.5e-4 over 80,000 bits, 9,053 valid output beats in 9,277 cycles with all 50 checks against the bit-exact model passed | bit exact | `make gls` |
| the same netlist started with every flop unknown, reset, then an ID read in the first cycle after reset | every control output (TVALID, TUSER, PREADY, PSLVERR, the interrupt, the synthesizer and LO words) known from the first clock after reset for 400 clocks, ID read right, 4 of 4 checks | known | `make gls-xstart` |


## Known issues

The chain has every feature of the specification. The list below holds
the thin timing margins and the assumptions of the port budgets, the limits of the
design, the runs that fail and the checks that were not run. None of them hands wrong or lost data to the
FEC without a flag, or stalls the link, while the input stays inside the
operating range of the specification: a symbol-rate offset of at most
50 ppm that moves like the use case's Doppler ramp (about 1e-4 ppm per
symbol), a carrier offset within 2.5 GHz that does not step and drifts by
at most 5e-7 Rs per symbol (about 3.3e14 Hz/s at 25.6 GBd, far beyond any
Doppler drift), and an Es/N0 at or above that of the BER target. Each entry
says why.

### Limits of the dispersion equalizer

- cdc's reach is the largest dispersion at which the worst output lane
  keeps 30 dB of signal over the part of the dispersed field that the block
  edge wraps into it, at a carrier offset of +/-0.098 Rs. The table returns
  its delay to the centre outside the band, which gives 0.58, 0.72, 0.83,
  0.90 and 0.95 of the spread-only figure at N = 4 to 64 (316, 786, 1,811,
  3,928 and 8,293 ps/nm at 25.6 GBd, roll-off 0.2,
  `make -f dv/model/model.mk cdc-reach`). The model's link checks at that
  reach (`link_reach` in `make test`, model) keep 30.1 to 31.4 dB. The
  fractions hold for a roll-off of 0.2, and were not computed for others.
- tr's predictor takes out the phase of the synthesizer words inside cdc
  by the word that each beat is mostly sampled at. The ADC samples of a
  beat straddle three words with weights 1/8, 3/4 and 1/8, and the side
  weights are left to the loop. While the word moves, the read point of a
  beat's first sample is then off the rate of a path without cdc by up to
  half the word's last step per beat (7.3e-5 symbol per beat at N = 8 and
  3.5e-5 at N = 64 in the model's `predictor_frozen_word`, a known failure
  against its own bound of 5% of the uncompensated figure). This is a small
  phase error that the loop takes up like noise, not a lost symbol.

### Port budgets and full-size timing

- The port budgets of `syn/constraint.sdc` add up across every boundary
  on a chip whose clock tree reaches every unit's clock pin at the same
  time, with every unit's own tree within 400 ps at the slow corner. No
  run times the assembled design, so neither assumption is checked, nor
  the wires and repeaters between units (each output drives the fixed load
  of the constraints, and the 50 ps of setup uncertainty is the only room
  left for them), nor the chip clock's path from the chip's pin to each
  unit. Hold between units counts on every port changing at least 100 ps
  after the edge at the clock pin, which holds only while the difference
  between two units' trees at the fast corner stays below that. The top's
  own logic between the units is timed for setup only, in synthesis at the
  slow corner.
- Every unit meets 400 MHz in synthesis at N = 64, but fe (+0.2 ps), tr
  (+0.5 ps in the estimate, 0 ps in the timing of the whole unit), cpe
  (+0.6 ps) and dif (+1.1 ps) do so by less than the estimate moves from
  run to run on the same paths (up to about 30 ps), so these margins are
  not settled (`make synth-full-<unit>`).
- The full-size runs of cdc and cpe and the whole design at N = 8
  (`make gls`) need about 11 to 13 GB, more than the 8 GB budget of a unit
  run. This limits the flow, not the design.
- csr samples PSEL, PENABLE and PREADY into flops without a reset, so that
  an access waiting at the release of reset is still seen in the first
  clock after it, as the interface specification requires. The flops are
  written on every clock, also during reset, and `make gls-xstart` shows
  every control output known from the first clock after reset.

### Limits of the design

- eq keeps 72 copies of the adaptation's 44-bit rounding half, one beside
  each group of its readers. The shift is at most 30, so bits 30 to 43 of
  every copy are always zero, and the keep attribute holds 1,008 flops at
  a constant (about 0.3% of eq's cells). Keeping only the low 30 bits would
  drop them.
- At N = 64 tr's loop follows a rate ramp of at most about 0.005 ppm per
  symbol and no rate beyond 3,906 ppm. Beyond either, the sampling phase
  slides through whole symbols, and tr's slide detector reports each slide
  as a slip and raises the track-lost flag, which takes the link down. The
  count is exact at 18 dB at N = 4, 8, 16 and 64 for the ramps and the
  forcing of the track tests, but at N = 64 a few slides are missed at
  4,500 ppm at 12 dB and below and on the ramp at 9.3 dB, because they come
  one every few dozen beats (`make -f dv/model/model.mk track-study`).
  The onset of a ramp far steeper than the loop follows can still lose a
  symbol without a report at every N, when the first slide is over within the
  span of the detector's average. `track_ramp` at N = 8 (3.2 ppm per symbol
  to 1,500 ppm, 64 times the steepest ramp the loop holds in its window)
  settles one symbol from its start. With cdc in the chain three drops are
  marked and the settled distance moves by 1.015 symbols, so one slide
  goes unreported, and one frame is found without its mark before the
  link comes back. Before cdc joined the chain the lost symbol left the
  block 139 beats before the first reported slide, so about one and a half
  frames reached the FEC flagged as locked with one symbol missing. A FEC
  decoder sees such frames fail, and the link comes back by itself. The input is
  about 32,000 times steeper than the use case's ramp.
  Every case here lies far outside the operating range, and the use case
  has no slip and no track loss in 10^6 symbols at N = 4, 8, 16 and 64.
- tr's feed-forward preset sums its square-law vector from the second
  sample pair of each beat, as its specification says, so it leaves out the
  pair across the beat boundary that the slide detector includes. The bias
  this adds grows as N falls. It affects only the preset at acquisition,
  while every output beat is flagged not locked, after which the loop pulls
  in. Its size was not measured.
- At N = 8 the steady RMS timing error is 0.0298 to 0.0315 symbol at 11 dB
  and 0.0360 to 0.0385 at 9.3 dB on four seeds
  (`make -f dv/dv.mk accept-timing-n8`, which fails on it). The target is
  0.02, which the use case sets at N = 64 and which is met there. A lower
  tracking bandwidth meets 0.02 at N = 8 but no longer follows the
  testbench's forced-slip ramp. This is a performance figure of the layout
  size, and the BER crossings at N = 8 stay within 0.05 dB of the double
  chain.
- eq's convergence flag is noise-bound in the 16-point formats near 16 dB,
  so ACQ_EQUALIZE also ends on a fresh foe lock. foe restarts its lock count
  at every block with an ACQ_TIMING beat, so a fresh lock always comes. All
  of this happens before link-up, with every beat flagged not locked.
- After a carrier step to 2 GHz PM-QPSK runs at BER 2.9e-2 to 1.3e-1 for about
  three frame lengths before foe follows, with the link up and the beats
  flagged locked (`make test`, cases, offset_switch). No symbol is lost and
  the frame after the switch that the test arms has no error. The
  specification covers a drifting carrier, not a step, so a system that can
  see carrier jumps (a laser mode hop or an LO retune) must expect such a
  burst of bit errors, which the FEC then reports.
- A pi/2 rotation of one polarization cannot be seen by the blind
  fourth-power estimator in PM-QPSK, PM-16-QAM and PM-2-PPM-QPSK, so it is
  not counted there. The differential code keeps its cost to a symbol or
  two, which are ordinary bit errors, and no symbol or frame moves.
- The joint lock window is fixed at 32 symbols. On a delayed 128-SP-QAM link
  a wrong first polarization assignment is flipped on cpe's random-pair test
  after a hold-off of the total latency plus 512 clocks, which was checked
  only at N = 8. The flip happens before link-up, and the search timeout
  still applies if the cue is missed.
- pal moves the y read point by at most four positions either way, so slip
  marks closer than tr ever makes them would erase the pairs concerned, and
  the erasure is marked. Two slips closer than D cannot be made at the top
  level, so the rule is checked in pal's unit testbench (slips 8 symbols
  apart on D = 32 and D = 8 links) and against the specification's worked
  examples in the model's self-test.
- Below the Es/N0 of the BER target, acquisition can take long. In probes
  of the chain model in PM-2-PPM-QPSK at N = 4, one seed at 7.1 dB (below
  the 7.72 dB crossing) came up only after 310,982 clocks with six slips,
  with and without the pal correction of this release. This was not looked
  into further.
- The capture word has no spare bit, so erased lanes are not marked in the
  captured data. The capture is a readout over APB, and the output stream
  marks every erasure.
- ctl drops a slip history entry after 2^46 symbols, so that a very old
  slip is never counted after a report's start. No simulation reaches that
  age, so the rule rests on its assertion (every held entry younger than
  2^47 symbols) and was not run. A report window spans at most 160,000
  symbols, so the rule never removes an entry that a report needs.
- Above about 3,000 ppm a framer report's window holds more than eight
  slips, and ctl's slip history then keeps the newest eight, as specified,
  so frame marks can move until the next pair of agreeing reports. Each
  disagreeing report is counted as a report mismatch. Beyond the follow
  range the link falls to ACQ_TIMING and no marks are placed.

### Runs that fail, and test limits

- No test shows cdc's table-product saturation flag decide a beat alone.
  The product cannot saturate at N = 8 or below, and in the N = 64
  saturation run every beat whose product saturates also clips at the
  output, so a flag delayed by one clock would pass both.
- `pullin` at N = 64, seed 6 (known failure), no longer exercises the stop
  at the window edge. The testbench's random stream has changed since the
  seed was chosen, so its second acquisition now draws -19.239 ppm instead
  of the -46.875 ppm that once slipped, and its Farrow phase stays inside
  the window. The run's own precondition fails, and it has no slip and is
  bit exact. Seed 14 (`make test`, cases) reaches the edge in its first
  acquisition at -49.732 ppm, stops there and does not slip. A later change
  of the testbench's draws can move that seed off the edge too, which its
  precondition check then reports.
- ctl's acquisition escape acts after 16 search timeouts (24,000 clocks at
  a timeout of 1,500), and a good PM-16-QAM acquisition near 45 degrees took
  up to about 19,300 clocks, so a slower one escapes once and comes up from
  the next initial set instead.
- `track_ramp` at N = 8 (known failure) loses one symbol without a report,
  as described under the limits of tr above.
- `pdl_step` (known failure) steps a 30 dB loss into y on a live link. fe's
  AGC then raises the y gains to their ceiling, y carries amplified noise
  and the timing vectors weaken to 3.5 to 11 times their spread against the
  slide rule's 4, so tr's slide detector can report a slide that did not
  happen. In this run that comes 5,276 clocks after the step, before eq's
  singularity guard acts, and the link falls to ACQ_TIMING instead of
  leaving through ACQ_CARRIER. The slide is marked, the beats are flagged
  not locked and the link comes back, so nothing reaches the FEC unflagged.
  The weakness predates cdc: a closed-loop study of fe, cdc and tr lost the
  track after such a step on 9 to 14 of 64 seeds with cdc and the predictor
  and without them alike, and the version before cdc lost it after the
  guard on 2 of 6 seeds of this run. A polarization that has lost its
  signal is outside the operating range.
- `cdc_contention` passes in `make test` but is left out of the coverage
  runs. In the Verilator build its bus driver leaves PENABLE high without
  PSEL from about clock 5,130 on, while the test loads a table after
  link-up, so csr's APB assertion fires and the model and the design part
  ways. A chain of writes driven from one process did not change it. The
  cause was not found, and the cdc lines that only this run reaches are
  counted as missed.
- tr's drops cannot be placed from the ports, so `report_rows` sets the
  symbol rate for about one drop per frame and waits for a drop that falls
  where a row needs it (within 400 drops, 2 to 25 reports on seed 1). A
  different seed or a change of tr's loop may need more drops.
- Three cover points cannot be reached: ARM_REFUSED, ARM_LATE and
  LOAD_DONE can never meet a clear from the bus, because ctl raises them in
  the clock after the CTRL write reaches it.
- The timing lock time is resolved only to the first readout after which
  every readout stays in bounds (symbol 9,024 at N = 64 with cdc in place,
  readouts about 1,300 symbols apart).

### Checks outside CI

- `make mutants-all` (the 31 killing tests and the five equivalence proofs)
  takes over half an hour, so CI runs only the 31 rows that have a catching
  test (`make mutants`, 3 minutes 18 seconds on this version). The five
  proofs were run on this version one after another, with other jobs sharing
  the machine, and took 27 minutes 23 seconds: M04 in 8 minutes 34 seconds,
  M08 in 86 seconds, M11 in 93 seconds, M16 in 5 minutes 46 seconds and M39
  in 10 minutes 3 seconds. M17 and M23 are waived: each is equivalent by
  the argument written in `dv/mutants/mutants.tsv`, but their proofs did
  not finish within 40 minutes.
- The acceptance runs (`accept-ber`, `accept-phase`, `accept-timing`,
  `accept-timing-n8`, `accept-switch`) and `test-long` run outside CI, on
  one seed per format or link. `accept-ber`, `accept-phase`,
  `accept-timing`, `accept-switch` and `test-long` ran on this version and
  passed with the figures above. `accept-timing-n8` ran on this version and
  fails on its RMS check with the figures above, as before.
  The RTL run of `accept-ber` draws its own channel, so it shows bit
  exactness at the crossing, and the crossing itself comes from the
  fixed-point sweep.
