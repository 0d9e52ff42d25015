# tdr: coherent receiver DSP

tdr is a five-format coherent receiver for 100G-class optical inter-satellite
terminals, written in synthesizable SystemVerilog. It takes four ADC lanes at
two samples per symbol, recovers timing, polarization, frequency and phase,
decides the symbols and hands N decided symbols per clock to the FEC framer
over AXI4-Stream, on one 400 MHz clock. The format is chosen at run time and
switched on an exact frame boundary.

```
 ADC lanes                                                            AXI4-Stream
 XI XQ YI YQ -> fe -> tr -> [ctl tag] -> eq -> pal -> foe -> cpe -> det -> dif -> FEC
                      |                    ^                 |
          synth word <+                    +--- cpe phase ---+
                                               foe -> LO offset word
 ctl: generations, commit token, frame tracker, polarization assignment, acquisition
 mon: EVM, readouts, counters, tap readback          csr: APB4 registers, interrupt
```

The width is set by the top-level parameter `SYM_PER_CLK` (N), any power of
two from 4 to 64. The full-size design is N = 64 (`make synth`), layout runs
unit by unit at N = 8, or at N = 4 for the five largest units (`make pnr`), and
most simulation runs at N = 8.

## Features

- Input: four lanes (XI, XQ, YI, YQ) of 2N 8-bit samples per clock, always
  valid. Output: N symbols per beat with up to 8 decided bits, a 4-bit
  reliability and frame, commit, erasure and slip tags, no back-pressure.
- fe: DC removal, per-lane fractional skew, Gram-Schmidt IQ
  orthogonalization, AGC held through a loss of signal, gains of all four
  lanes reported.
- tr: Gardner detector over the whole block, PI loop closed on its own cubic
  Farrow output, integral and recentring paths to the 24-bit synthesizer word,
  feed-forward preset at acquisition, counted slips with N symbols per clock
  kept, and a readout of the sampling instant with its symbol index.
- eq: 2x2 butterfly with 9 T/2-spaced taps, block delayed LMS on a decimated
  lane subset, with CMA, radius-directed and decision-directed rules, PS-CMA
  on the aligned PS-QPSK pair with the relative phase psi from cpe, and for
  PM-2-PPM-QPSK a slot-pair energy rule on the followed pair phase followed by
  power decisions. Singularity guard and atomic tap snapshot.
- pal: polarization delay removal (D = 0 or 8 to 32) with fixed latency,
  pairs kept aligned through any sequence of slips, PS-QPSK lead test, PPM
  pair phase carried in the sideband.
- foe: fourth-power frequency estimate with exact per-lane integer phase
  ramps and the LO offset word. cpe: parallel feed-forward Viterbi-and-Viterbi
  with windows across lanes and beats, the second stage of the QPSK
  partitioning for PM-16-QAM and 128-SP-QAM, a parity-based joint x/y lock
  for 128-SP-QAM and PS-QPSK, parallel unwrap, counted cycle slips, carrier
  phase returned to the equalizer.
- det: Z4 rounding, D4 two-candidate even-parity decoding for 128-SP-QAM, the
  polarization-switched rule after a 45-degree 4D rotation for PS-QPSK, PPM
  slot decisions on the sideband pair phase, reliability from the candidate
  margin. dif: differential decoding and bit demapping of all five formats.
- ctl: shadow configuration committed at the first symbol of an armed frame
  through a token that travels with the data, slip-corrected frame tracker,
  polarization assignment, acquisition sequencer with a frame-search flag.
- csr: APB4 register map with a C header (`sw/tdr_regs.h`) and a level
  interrupt. mon: EVM sums, readouts, event counters, tap readback and a
  4,096-symbol capture of the equalizer or cpe output from an exact symbol
  index.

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
| `dv/tb/`, `dv/unit/` | top-level testbench and the tr, eq, cpe and pal unit testbenches |
| `dv/formal/` | D4 and PS-QPSK decision proofs and their assertions |
| `dv/mutants/` | mutation table and runner |
| `dv/coverage/` | coverage report and its exclusion list |
| `doc/` | specification |
| `syn/` | constraints and layout settings |
| `sw/` | register header |
| `tools/` | everything specific to the synthesis, layout, simulation and equivalence tools, with their versions (`tools/README.rst`) |

## Use

`make lint test elab formal` is the check that CI runs (`.ci/run` installs
what it needs first). It lints the design at N = 4, 8 and 64 and the
testbench, runs the self-checking tests, the mutants that have a catching
test and the line and branch coverage (`dv/dv.mk`), reads the design for
latches, loops and undriven or multiply driven nets, and runs the D4 and
PS-QPSK decision proofs. The other targets are `make mutants` (every row,
equivalence proofs included), `make synth`, `make synth-units`, `make pnr`,
the gate-level runs `make gls` and `make gls-xstart`, the long acceptance runs in `dv/dv.mk` (`accept-ber`, `accept-phase`,
`accept-timing`, `accept-switch`, `test-long`) and the PM-16-QAM loss study
of the model (`make -f dv/model/model.mk loss-study`).

## Results

Every figure below names the make target that measured it. Simulation
figures are from the fixed seeds of that target. The `make test` figures are
from the landed version. The acceptance runs outside CI (`accept-ber`,
`accept-timing`, `accept-switch`, `test-long`) ran once each on the merged
units shortly before the last merge (ctl's framer-report and foe-lock rules
and the last cpe and eq commits) and were not repeated on the landed version,
except the two `inflight` runs and the N = 64 switch run with slips (seed 5).
`accept-phase` ran on the previous version.

| figure | result | target | make target |
|---|---|---|---|
| double-precision model against closed-form AWGN BER at 3.8e-3, PM-QPSK | 9.33 against 9.23 dB | within 0.2 dB | `make test` (model, awgn ber) |
| the same, PM-16-QAM | 15.84 against 15.75 dB | within 0.2 dB | `make test` (model, awgn ber) |
| BER crossing of 3.8e-3 with every use-case impairment, fixed-point against double chain, N = 8, PM-QPSK | 10.13 against 10.13 dB, RTL at 10.1 dB bit exact (BER 3.9e-3) | within 0.3 dB | `make -f dv/dv.mk accept-ber` |
| the same, PM-16-QAM | 17.28 against 17.23 dB, RTL at 17.3 dB bit exact (3.7e-3) | within 0.3 dB | `make -f dv/dv.mk accept-ber` |
| the same, PS-QPSK (D = 16) | 8.05 against 8.05 dB, RTL at 8.1 dB bit exact (3.8e-3) | within 0.3 dB | `make -f dv/dv.mk accept-ber` |
| the same, 128-SP-QAM | 15.41 against 15.39 dB, RTL at 15.4 dB bit exact (3.9e-3) | within 0.3 dB | `make -f dv/dv.mk accept-ber` |
| the same, PM-2-PPM-QPSK | 7.71 against 7.76 dB, RTL at 7.7 dB bit exact (3.9e-3) | within 0.3 dB | `make -f dv/dv.mk accept-ber` |
| PM-QPSK at N = 8 with every use-case impairment, 12 dB | BER 3.7e-4, every output beat equal to the bit-exact model | bit exact | `make test` (top, traffic) |
| the same at N = 64 | BER 3.5e-4, bit exact | bit exact | `make test` (smoke) |
| PM-16-QAM at N = 8, use-case impairments, 18 dB | BER 2.6e-3, bit exact | bit exact, below 3.8e-3 | `make test` (qam16) |
| PM-2-PPM-QPSK at N = 8, use-case impairments, 12 dB, D = 9, 0 and 16 | no bit error in 150,000 bits each, bit exact | bit exact | `make test` (formats) |
| PS-QPSK at N = 8, use-case impairments, 12 dB, D = 16 and D = 9 | no bit error in 150,000 bits each, bit exact | bit exact | `make test` (formats) |
| 128-SP-QAM at N = 8, use-case impairments, 18 dB, D = 0 and D = 16 | BER 8.9e-5 and 1.5e-4, bit exact | bit exact | `make test` (formats) |
| N = 64 traffic, PM-16-QAM (18 dB), PS-QPSK (12 dB), 128-SP-QAM (18 dB), PPM (12 dB) | BER 2.0e-3, 8.0e-5, 1.1e-3 and 6.7e-6, bit exact | bit exact | `make -f dv/dv.mk test-long` |
| PM-16-QAM decision-directed tracking at 2 GHz on a D = 32 link, 18 dB | BER 2.0e-3, bit exact | below 3.8e-3 | `make -f dv/dv.mk test-long` |
| phase error of the PM-16-QAM two-stage estimator, RTL against the double model, windows of 20 and 200 symbols, 6 to 20 dB | every one of 16 points within 1% | within 10% | `make -f dv/dv.mk accept-phase` |
| the same, fine stage against coarse stage at 16 dB | 0.0554 against 0.0659 rad (W = 20), 0.0342 against 0.0364 rad (W = 200) | fine better | `make -f dv/dv.mk accept-phase` |
| pi/2 rotation of one polarization: PM-QPSK, PM-16-QAM, PS-QPSK, 128-SP-QAM, PPM | 1, 1, 2, 2 and 1 symbol errors, counted as a y slip in PS-QPSK and 128-SP-QAM | at most 4, counted where visible | `make test` (top, qam16, cases) |
| four forced timing slips: PM-QPSK D = 16, PS-QPSK D = 8 and 32, 128-SP-QAM D = 0 and 8 | 3, 3, 1, 4 and 6 symbol errors, every frame mark kept | a few per slip | `make test` (top, cases) |
| four forced slips in PPM on a D = 9 link | 7 symbol errors, pair phase right without a correction, no error after | bounded, counted | `make test` (cases, ppm_slips) |
| PS-QPSK start at the CMA singularity | one rebuild of y, link up, no bit error after | link up | `make test` (cases, singularity) |
| acquisition near a polarization swap, every format on D = 0 and D = 16 | link up in every case, bit exact | link up | `make test` (swap) |
| switch into PS-QPSK after a carrier step to 2 GHz | no bit error in the frame after the switch | within target | `make test` (cases, offset_switch) |
| carrier offset drifting through the Rs/8 edge, N = 8 | tracked to -0.139 Rs, BER 5e-6 | no alias | `make test` (top, offset_edge) |
| configuration commit at N = 8 on every start lane | first symbol of the armed frame, latency 143.997 to 144.004 clocks over 69 frames | exact, latency unchanged | `make test` (control, commit) |
| switches among all five formats at N = 8 on a D = 9 link, into and out of PPM on odd lanes | each on the first symbol of its frame, latency 144.000 clocks, no bit error in the frame after | exact | `make test` (qam16, cases) |
| format switches at N = 64, all 20 ordered pairs, D = 8 and 32, four lane offsets together reaching every lane | 20 of 20 exact in each of seeds 1 to 4, latency 114.000 clocks, no bit error in the frame after | all 20 exact | `make -f dv/dv.mk accept-switch` |
| the same at N = 8 on a D = 9 link | 20 of 20, latency 144.000 clocks | all 20 exact | `make -f dv/dv.mk accept-switch` |
| switches armed across slips (drop and insert, before, in and after the boundary beat, inside D) | every commit exact | exact | `make test` (control, slip_switch) |
| the 20 ordered pairs at N = 64 on a D = 8 link, each armed with a forced slip between arm and commit | 20 of 20 exact across 40 slip marks, latency 114.000 clocks within 0.006, no bit error in the frame after | all 20 exact | `make -f dv/dv.mk accept-switch` (seed 5) |
| wrong framer reports (single, paired, lasting) and re-anchoring on a slipping link | one mismatch and no move for a single wrong report, two for a lasting shift, frames and beats equal to the model | as specified | `make test` (control, readouts) |
| EVM windows, across a soft restart and under hold | equal to the model's sums | equal | `make test` (readouts, evm) |
| capture of the cpe output at random indices off lane 0 | 4,095 and 255 captured symbols decided equal to the output stream | equal | `make test` (control, capture) |
| outage of 1,000 clocks, and restart or loss of signal with the token in flight | link back, BER target met after reacquisition | below 3.8e-3 | `make test` (control, top), `make -f dv/dv.mk accept-switch` (inflight) |
| timing at N = 64, random sampling phase, rate ramping across +/-50 ppm, 9.3 dB, 3 seeds | within 0.15 symbol from the first readout (symbol 7,040) on, RMS error 0.013, 0.015 and 0.013 symbol, no slip in 10^6 symbols | 16,384 symbols, 0.02 symbol, no slip | `make -f dv/dv.mk accept-timing` |
| tr, eq, cpe and pal unit testbenches at N = 4, 8 and 64, pal with slip pairs 8 symbols apart on D = 32 and D = 8 links | bit exact with the model | bit exact | `make test` (unit) |
| D4 decision: even parity and nearest point | proved at 3-bit components over all 256 points, parity and tie rule at 6 bits, bounded depth 3 (covers the two-stage pipeline) | proved | `make formal` |
| PS-QPSK decision against the rotated polarization rule | proved for every input at 5-bit components | proved | `make formal` |
| line and branch coverage of the CI runs at N = 8 | 92.8% of lines (1,358 of 1,464) and 94.6% of branches (764 of 808), no exclusion, 3 of 3 cover points | 90% | `make test` (coverage) |
| mutation table, 31 deliberate one-line test bugs (30 on live lines) | 25 killed by their named tests, 4 proved equivalent, 2 waived | all caught | `make -f dv/dv.mk test-mutants`, and the proofs by `python3 dv/mutants/run_mutants.py run M04 M08 M11 M16` (part of `make mutants`) |
| worst estimated setup slack at 400 MHz, N = 64, over every module of the unit | eq -7.6 ps and cpe -10.2 ps (both missed), pal +0.3 ps, det +3.0 ps, mon +11.8 ps (previous version) | 0 | `make synth-full-eq` (and `-cpe`, `-pal`, `-det`, `-mon`) |
| the same for fe, tr, foe, csr, dif and ctl, previous versions | every unit met, tr with 8 ps to spare, ctl with 201 ps | 0 | `make synth-full-tr` and the others |
| cells at N = 64 | eq 3.74 million, cpe 3.00 million, det 251k, pal 65k, mon 60k | | `make synth-full-<unit>` |
| unit synthesis at N = 8 of units changed in this version | tr +21.7 ps, ctl +14 ps (7,384 cells) | 0 | `make synth-unit-tr`, `make synth-unit-ctl` |
| layout of every unit (table below) | every net routed, no router DRC violation, no negative setup or hold slack at either corner, every port with a minimum and a maximum delay, each routed netlist proved equal to its RTL | no violation | `make pnr` |
| gate-level netlist of the whole design at N = 8, PM-QPSK traffic with every use-case impairment | link up after 3,694 cycles as in RTL simulation, BER 4.75e-4 over 80,000 bits, each of 7,231 output beats equal to the bit-exact model | bit exact | `make gls` |
| the same netlist started with every flop unknown, reset, then an ID read in the first cycle after reset | every control output (TVALID, TUSER, PREADY, PSLVERR, the interrupt, the synthesizer and LO words) known from the first clock after reset for 400 clocks, ID read right | known | `make gls-xstart` |

`make pnr` lays out all eleven units one at a time from one configuration
(`syn/config.mk`) and one SDC (`syn/constraint.sdc`), then checks each
routed netlist against its RTL. det, dif, pal, mon, ctl and csr are laid out
at N = 8. eq, cpe, fe, tr and foe are laid out at N = 4, because at N = 8 each
passes 40,000 cells by far (719k, 308k, 173k, 135k and 100k cells in `make
synth-unit-<unit>`). Timing is read at the slow (WC) and the fast (BC) corner
on the extracted routes, and every input and output port has a minimum and a
maximum delay (the reset gets its delays once placement has buffered it).
The run ends with `syn/pnr_summary.py`, which reads every unit's reports and
fails on a missing report or line it cannot read, an unrouted net, a router
DRC violation, negative slack at either corner, a port without both delays or
an equivalence verdict other than proved.

| unit | N | placed cells | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | RTL laid out |
|---|---|---|---|---|---|---|---|
| det | 8 | 35,288 | +516.4 | +35.7 | +1,447.7 | +10.2 | this version |
| dif | 8 | 1,861 | +1,663.1 | +10.1 | +1,818.0 | +14.3 | this version |
| pal | 8 | 25,966 | +675.2 | +31.6 | +1,474.6 | +11.0 | this version |
| mon | 8 | 23,872 | +474.2 | +48.7 | +1,454.1 | +27.1 | this version, before ctl's status record gained a bit that mon does not read |
| ctl | 8 | 10,853 | +314.8 | +28.6 | +1,229.4 | +22.6 | this version |
| csr | (none) | 2,839 | +1,084.9 | +48.8 | +1,277.8 | +22.6 | this version |
| foe | 4 | 59,992 | +342.1 | +39.2 | +1,380.9 | +10.5 | this version |
| cpe | 4 | 229,167 | +502.2 | +37.3 | +1,218.0 | +1.5 | previous version |
| fe | 4 | 108,010 | +314.7 | +46.6 | +1,216.4 | +14.0 | previous version |
| tr | 4 | 100,255 | +500.1 | +47.8 | +1,483.1 | +15.8 | this version |
| eq | 4 | not finished (521,857 cells from synthesis) | | | | | this version |

Placed cells count the taps but not the fill. Every unit with figures in the
table has every net routed, no router DRC violation and its routed netlist
proved equal to its RTL. The previous-version rows are of the
RTL before the last timing changes of cpe and fe, whose layouts on this
version had not finished when these figures were written.

`make gls` synthesizes the whole design at N = 8 in one run (1.5 million
cells) and runs the top-level PM-QPSK traffic test on the netlist with the
PDK's cell models, cut short to 7,401 clocks (20,000 measured symbols) but
past link-up and with every output beat checked against the model. `make
gls-xstart` starts the same netlist with every flop unknown and checks the
control outputs from reset on. The netlist stays in `build/`. Both ran on the
previous version, before the last timing changes of eq, cpe, fe, foe, tr and
ctl.

`make synth` synthesizes each unit of the N = 64
design alone and the top with the units as black boxes, because one run of the
whole design went past 16 GB. The first line of each unit's summary gives the
worst estimated slack over every kept module of that unit.

PM-16-QAM crosses 3.8e-3 1.5 dB behind ideal differential 16-QAM (15.75 dB).
The model's loss study (`make -f dv/model/model.mk loss-study`, fixed point,
one seed) replaces one unit at a time by an ideal one and finds where it goes:
0.35 dB is the raised-cosine line seen without a matched filter, about 0.5 dB
the span of nine T/2 taps in eq (the best fixed nine-tap filter gives 17.21 dB,
a long filter 16.73 dB), about 0.35 dB cpe's phase jitter (a window of 64
instead of the reset 32 buys back 0.14 dB), about 0.15 dB tr's timing jitter
at N = 8, and under 0.1 dB the ADC, fe, det and the fixed point together.
Phase noise, carrier offset and rate offset cost under 0.05 dB each. eq's taps
start from a nine-tap lowpass of the line pulse, because from a centre spike
they took the out-of-band noise rejection so slowly that a link without
polarization mixing lost another 0.8 dB.

## Known issues

Checks outside CI and runs not repeated, with the reason:

- `make mutants` (the 25 killing tests and the four equivalence proofs) takes
  about half an hour, so CI runs only the 25 rows that have a catching test
  (`test-mutants`). The four proofs (M04, M08, M11 and M16) were run again on
  this version and hold. M17 and M23 are waived: each is equivalent by
  the argument written in `dv/mutants/mutants.tsv`, but its proof did not
  finish within 40 minutes.
- The acceptance runs were each run once, on one seed per format or link, and
  before the last merge (see Results). The RTL run of `accept-ber` draws its own channel, so it shows bit exactness
  at the crossing. The crossing itself comes from the fixed-point sweep.
- The tap snapshot's values are not compared with the model at the top level
  (its mutant, M04, is proved equivalent instead), and the capture's
  equalizer-output source is not compared with the model.

Design and verification issues:

- At N = 64 tr's loop follows a rate ramp of at most about 0.005 ppm per
  symbol and no rate beyond 3,906 ppm, because the proportional clip there
  equals the synthesizer range and the integrator must carry the whole rate.
  Beyond either, symbols are lost without a slip report while the lock flag
  stays set. The use-case ramp is about 1e-4 ppm per symbol. In a forcing at
  4,500 ppm (outside that range) RTL and model disagreed on the data lanes
  while the synthesizer word agreed, and the cause was not found.
- At N = 8 the steady RMS timing error is 0.030 symbol at 11 dB (0.037 at
  9.3 dB) against 0.02, which the use case sets at N = 64 and which is met
  there. A lower tracking bandwidth meets 0.02 at N = 8 but no longer follows
  the testbench's forced-slip ramp.
- The timing lock time is resolved only to the first readout (7,040 symbols).
- eq's convergence flag is noise-bound in the 16-point formats near 16 dB, so
  ACQ_EQUALIZE also ends on a fresh foe lock.
- A PS-QPSK start at the CMA singularity comes up only after about 49,000
  clocks, because the rebuild comes about 37,000 clocks after eq converges.
- After a carrier step to 2 GHz PM-QPSK runs at BER 6e-2 to 1.3e-1 for about
  three frame lengths before foe follows.
- A pi/2 rotation of one polarization cannot be seen by the blind
  fourth-power estimator in PM-QPSK, PM-16-QAM and PM-2-PPM-QPSK, so it is
  not counted there. The differential code keeps its cost to a symbol or two.
- The joint lock window is fixed at 32 symbols. On a delayed 128-SP-QAM link
  a wrong first polarization assignment is flipped on cpe's random-pair test
  after a hold-off of the total latency plus 512 clocks, which was checked
  only at N = 8.
- pal moves the y read point by at most four positions either way, so slip
  marks closer than tr ever makes them (five beats) would erase the pairs
  concerned. Two slips closer than D cannot be made at the top level, so the
  rule is checked in pal's unit testbench (slips 8 symbols apart on D = 32
  and D = 8 links) and against the specification's worked examples in the
  model's self-test.
- Timing at 400 MHz rests on the synthesis estimate of layout, which moves by
  tens of picoseconds from run to run. At N = 64 eq misses by 7.6 ps (from the
  configuration selected at a commit into the adaptation's block setting) and
  cpe by 10.2 ps (window pipe, prefix trees and the coarse table read), after
  two attempts each. fe's new gain preset meets by 5.2 ps alone at N = 8 and
  misses by 13.4 ps unbuffered. fe, tr and foe were not synthesized at N = 64
  on this version. Layout at N = 4 meets with margin in cpe, fe, tr and foe,
  but its paths are shorter than at N = 64 (narrower prefix trees and sums),
  so it does not settle the N = 64 estimate.
- eq's layout at N = 4 (521,857 cells) had not finished with its
  equivalence check when these figures were written, so eq has no layout
  figure. cpe and fe were laid out on the previous version only.
- At N = 64 a carrier offset drifting faster than the frequency estimator's
  block rate near Rs/8 can lock foe on the Rs/4 alias.
- An ambiguous framer report that re-anchors the trackers puts the start one
  symbol late, and the next two reports correct it at the cost of two
  mismatches. The framer model accepts a header shifted by a dropped symbol
  about one time in sixteen.
- The capture word has no spare bit, so erased lanes are not marked in the
  captured data.
