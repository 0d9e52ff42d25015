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
two from 4 to 64. The full-size design is N = 64 (`make synth`), layout runs at
N = 8 unit by unit (`make pnr`), and most simulation runs at N = 8.

## Features

- Input: four lanes (XI, XQ, YI, YQ) of 2N 8-bit samples per clock, always
  valid. Output: N symbols per beat with up to 8 decided bits, a 4-bit
  reliability and frame, commit, erasure and slip tags, no back-pressure.
- fe: DC removal, per-lane fractional skew, Gram-Schmidt IQ
  orthogonalization, AGC, loss of signal.
- tr: Gardner detector over the whole block, PI loop closed on its own cubic
  Farrow output, integral and recentring paths to the 24-bit synthesizer word,
  feed-forward preset at acquisition, counted slips with N symbols per clock
  kept.
- eq: 2x2 butterfly with 9 T/2-spaced taps, block delayed LMS on a decimated
  lane subset, CMA, radius-directed and decision-directed rules, singularity
  guard, atomic tap snapshot.
- pal: polarization delay removal (D = 0 or 8 to 32) with fixed latency,
  alignment kept across slips, PS-QPSK lead test, PPM pair phase.
- foe: fourth-power frequency estimate with exact per-lane integer phase
  ramps and the LO offset word. cpe: parallel feed-forward Viterbi-and-Viterbi
  with windows across lanes and beats, parallel unwrap, counted cycle slips,
  carrier phase returned to the equalizer.
- det: Z4 rounding, D4 two-candidate even-parity decoding, PS-QPSK
  polarization and PPM slot decisions, reliability from the candidate margin.
  dif: differential decoding and bit demapping of all five formats.
- ctl: shadow configuration committed at the first symbol of an armed frame
  through a token that travels with the data, slip-corrected frame tracker,
  polarization assignment, acquisition sequencer with a frame-search flag.
- csr: APB4 register map with a C header (`sw/tdr_regs.h`) and a level
  interrupt. mon: EVM sums, readouts, event counters and tap readback.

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
| `dv/tb/`, `dv/unit/` | top-level testbench and the tr and eq unit testbenches |
| `dv/formal/` | D4 decoder proof and its assertions |
| `dv/mutants/` | mutation table and runner |
| `doc/` | specification |
| `syn/` | constraints and layout settings |
| `sw/` | register header |
| `tools/` | everything specific to the synthesis, layout, simulation and equivalence tools, with their versions (`tools/README.rst`) |

## Use

`make lint test elab formal` is the check that CI runs (`.ci/run` installs
what it needs first). It lints the design at N = 4, 8 and 64 and the
testbench, runs the self-checking tests (`dv/dv.mk`, about three minutes),
reads the design for latches, loops and undriven or multiply driven nets, and
runs the D4 proof. The other targets are `make coverage`,
`make mutants`, `make synth`, `make synth-units`, `make pnr` and the long
acceptance runs in `dv/dv.mk` (`accept-ber`, `accept-timing`,
`accept-switch`).

## Results

Every figure below names the make target that measured it. Simulation
figures are from the fixed seeds of that target. The acceptance runs of the
use cases `accept-ber` and `accept-switch` (`dv/dv.mk`) were not run yet, and
`accept-timing` was run once, so the requirements' BER and format-switch
acceptance figures and the timing-lock time are not claimed here.

| figure | result | target | make target |
|---|---|---|---|
| double-precision model against closed-form AWGN BER at 3.8e-3, PM-QPSK | 0.10 dB | 0.2 dB | `make test` (model, awgn ber) |
| the same, PM-16-QAM | 0.09 dB | 0.2 dB | `make test` (model, awgn ber) |
| PM-QPSK at N = 8 with every impairment of the first use case, Es/N0 12 dB | BER 1.3e-3, every output beat equal to the bit-exact model | bit exact | `make test` (top, traffic) |
| the same at N = 64 | BER 3.2e-3, bit exact | bit exact | `make test` (smoke) |
| pi/2 rotation of one polarization, PM-QPSK | 1 symbol error | at most 4 | `make test` (top, rotation) |
| four forced timing slips on a D = 16 link | 6 symbol errors, every frame mark kept | a few per slip | `make test` (top, slips) |
| carrier offset drifting through the Rs/8 edge, N = 8 | tracked to -0.139 Rs, BER 8e-5 | no alias | `make test` (top, offset_edge) |
| timing at N = 64 from a random sampling phase, symbol rate ramping across +/-50 ppm, 3 seeds | no slip in 10^6 symbols, output bit exact | no slip | `make -f dv/dv.mk accept-timing` |
| tr and eq unit testbenches at N = 4, 8 and 64 | bit exact with the model | bit exact | `make test` (unit) |
| D4 decision: even parity and nearest point | proved at 3-bit components over all 256 points, parity and tie rule at 6 bits, bounded depth 3 (covers the two-stage pipeline) | proved | `make formal` |
| full-size synthesis, N = 64, slow corner | 8.72 million cells, 1.63 mm2 | | `make synth` |
| worst estimated setup slack at 400 MHz, N = 64 | every unit met, tr with 8 ps and det with 168 ps to spare | 0 | `make synth` (per unit, `make synth-full-tr`, `make synth-full-det`) |
| unit synthesis at N = 8 | eq 654k, fe 174k, cpe 159k, tr 143k, foe 101k, det 28k, pal 19k, ctl 6.7k, mon 6.2k, csr 1.8k, dif 1.4k cells | | `make synth-units` |
| layout at N = 8, slow and fast corners: dif, csr, ctl, mon, pal, det | every net routed, no router DRC violation, setup slack +292 to +1667 ps, hold slack +6.9 to +28 ps, each routed netlist proved equal to its RTL | no violation | `make pnr` |

`make pnr` lays out the units one at a time at N = 8 from one configuration
(`syn/config.mk`) and one SDC (`syn/constraint.sdc`). It covers dif, csr, ctl,
mon, pal and det today. fe, tr, eq, foe and cpe were not laid out. `make synth`
synthesizes each unit of the N = 64 design alone and the top with the units as
black boxes, because one run of the whole design went past 16 GB.

## Known issues

The checks that CI does not run yet, with the reason:

- Line and branch coverage (`make coverage`) has not been measured in full.
  A partial run gave 75% of lines, below the 90% target.
- The mutation table (`dv/mutants/mutants.tsv`) has no catching test named
  for its rows yet, so `make mutants` fails and is not in CI.

Design and verification issues:

- The use-case acceptance runs for the BER crossing within 0.3 dB of each
  format and for the 20 ordered format switches have not been run on the RTL.
  The timing acceptance run shows no slip, but its lock time is read at the
  first status poll, so it does not measure the 16,384-symbol target, and the
  RMS timing error (0.02 symbol) has no calibrated readout. The lock-time
  figures exist only from a model of tr.
- The formats other than PM-QPSK do not yet hold a link. After a switch to
  PM-16-QAM the link can leave link-up, and a PM-16-QAM link does not come
  back after a soft restart with the token in flight (known failures
  `inflight` and `rearm`). Switches to PS-QPSK and 128-SP-QAM were seen not
  to commit on a D = 9 link, and foe settles on a wrong alias for PM-16-QAM
  on that link.
- Not built: the second stage of the QPSK-partitioning estimator, the joint
  x/y lock and psi for PS-QPSK, the 128-SP-QAM parity lock, PS-CMA and the
  PPM equalizer rules (eq has no port for the polarization delay yet), and
  the 4,096-symbol capture (its address range returns PSLVERR).
- A pi/2 rotation of one polarization cannot be seen by the blind
  fourth-power estimator in PM-QPSK, PM-16-QAM and PM-2-PPM-QPSK, so it is
  not counted there. The differential code keeps its cost to a symbol or two.
- Timing at 400 MHz rests on the synthesis estimate of layout. Before layout
  buffering the single-multiply stages of fe, tr, eq and foe show -130 to
  -370 ps at N = 8, and these units have not been laid out. The estimate
  moves by tens of picoseconds from run to run, and tr has only 8 ps to
  spare at N = 64.
- At N = 64 the pull-in of the timing loop from a +/-50 ppm start can bring
  the Farrow phase close to the window edge, and a carrier offset drifting
  faster than the frequency estimator's block rate near Rs/8 can lock foe on
  the Rs/4 alias.
- pal follows only the nearest slip, so two slips closer than D symbols
  misalign the pairs between them.
- A framer report of a frame whose first symbol was dropped at a slip costs
  two report mismatches before the tracker is right again.
- fe reports only the XI and YI lane gains.

Runs that fail today stay in the suite and are listed, each with its reason,
in `dv/tests/known_failures.txt`. The test runner reports them as known
failures and fails if one of them starts to pass while still listed.
