# Pozzallo-DEMOD

Pozzallo-DEMOD is a continuous-mode M-PSK and 16-APSK demodulator for the
return link of a regenerative LEO payload. One time-shared pipeline serves
up to 32 carriers (8 in the small build) that arrive interleaved on one
AXI4-Stream input at 2.2 to 4 samples per symbol. Each carrier is matched
filtered, resampled to two interpolants per symbol by a timing loop with a
modified Gardner detector (mu = -1, 0 or 1 per carrier), derotated by a
carrier loop with frequency acquisition, and demapped to 6-bit max-log LLRs,
which leave on a 64-bit AXI4-Stream output with one beat per symbol.
Configuration and status are on APB4. The RTL is Verilog-2005 for ASAP7 at
425 MHz, with SystemVerilog checkers bound from `dv/checkers/`.

The behaviour at the ports and registers is specified in
`doc/interface.rst`, the unit structure and internal timing in
`doc/microarchitecture.rst`, and the exact arithmetic of every unit in
`doc/datapath.rst`. `doc/verification.rst` describes the reference model,
the testbench and the target measurements, `doc/design_review.rst` the
review cases and the tests that cover them, and `doc/synthesis.rst` the
synthesis flow. The register header for software is `sw/pzl_demod_regs.h`.

```
             +-------------+   +--------+   +------------+   +---------+   +---------+   +-----------+   +---------+
s_axis ----->| pzl_ingress |-->| pzl_mf |-->| pzl_interp |-->| pzl_ted |-->| pzl_cpr |-->| pzl_demap |-->| pzl_ctx |---> m_axis
             | slot, gaps, |   | 41-tap |   | timing NCO,|   | mGA TED,|   | phase   |   | max-log,  |   | FIFOs,  |
             | AGC         |   | RRC    |   | Farrow     |   | PI, lock|   | NCO, FLL|   | M2M4      |   | egress  |
             +-------------+   +--------+   +------------+   +---------+   +---------+   +-----------+   |         |
                    ^                          ^     |             |                                     |  APB,   |<--> APB
                    +--------- mark -----------+     +<-- corr ----+                                     |  shadows|---> irq
                                                                                                         +---------+
                        configuration from pzl_ctx to every unit
```

## Features

* Two builds, `NUM_CARRIERS` = 32 (`rtl/pzl_demod_n32.f`) and 8
  (`rtl/pzl_demod_n8.f`). Any other count below 8 or not a power of two is
  rejected at elaboration.
* Slot tracking with gap and slot-error counting, software resync, and a
  per-carrier logarithmic AGC.
* 41-tap symmetric RRC matched filter folded to 21 multipliers per rail,
  with eight APB-loaded coefficient sets reset to a generated default table
  (roll-off 0.05 to 0.35 at 4.0 and 2.2 samples per symbol).
* Per-carrier timing NCO with cubic Farrow interpolation in the middle
  interval, a queue of timing corrections applied at an exact sample count,
  and a modified Gardner detector with a CORDIC normalizer (mu = 0) and a
  clamped reciprocal normalizer (mu = -1).
* Carrier loop with a decision-directed frequency detector for acquisition,
  handover to a second-order PLL, and lock detection for BPSK, QPSK, 8-PSK
  and 16-APSK.
* Exact max-log LLRs for BPSK, QPSK, 8-PSK and 4+12 APSK with the DVB-S2
  bit mappings, scaled by a per-carrier M2M4 Es/N0 estimator. The 16-APSK
  radii and k_a are derived from the ring ratio by a sequential unit during
  the `RING` write.
* Shadow registers with commit at a symbol boundary, sequence numbers,
  16-deep output FIFOs with drop counting and flagging, round-robin egress
  at one beat per cycle, and a level interrupt.
* Arrays above 4,096 bits use ASAP7 `fakeregfile` tiles behind
  `pzl_ram_1r1w`, with both tile clocks gated by the port enables. The
  flop-view rows, the shadow registers and the stage banks of the detector
  and the matched filter are clock-gated through `pzl_clock_gate`.

## Build and test

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
Python 3.11 with NumPy and SciPy, g++ and GNU make. The full check, which CI
runs through `.ci/run`, is

```
make lint elab test
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, and a check that 4 and 12 carriers are rejected |
| `make elab` | Yosys `read_slang` elaboration of both builds with hierarchy, loop, driver and latch checks |
| `make test` | every test in `dv/tests/list.txt`: unit tests, top-level tests on both builds against the bit-exact model, and the target checks |
| `make synth` | OpenROAD flow synthesis of the large build and of each unit, timed at the slow corner (outside CI) |
| `make mutants` | the deliberate faults of `dv/mutants/mutants.tsv` against their tests (outside CI) |
| `make tgt-timing-jitter-full`, `make tgt-carrier-all` | the long target measurements (outside CI) |

Each test in `dv/tests/list.txt` can also be run on its own by its make
target, for example `make tb-resync` or `make unit-interp`. `make test` ends
with the line `N passed, M failed`. A test listed in `dv/known_issues.txt`
may fail without failing `make test`.

## Measured results

Figures are from the make target named in each row, on the large build
unless stated.

| Quantity | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Open-loop S-curve, 4-PSK, roll-off 0.1, 7 dB | matches the NumPy S-curve, zero crossing at 0 for mu = 0 | every point within tolerance, mu = 0 crossing at +0.0013 ± 0.0022 symbol | `tgt-timing-scurve` |
| Timing jitter variance against the float loop, mu = 1, 5 dB | within 1 dB per carrier | -0.69 to +0.58 dB over 32 carriers | `tgt-timing-jitter-long-p1_5db` |
| same, mu = 1, 10 dB | within 1 dB | -0.52 to +0.15 dB | `tgt-timing-jitter-long-p1_10db` |
| same, mu = 0, 5 dB and 10 dB | within 1 dB | -0.02 to +0.05 dB | `tgt-timing-jitter-long-0_5db`, `-0_10db` |
| same, mu = -1, 5 dB and 10 dB | within 1 dB | -0.01 to +0.01 dB | `tgt-timing-jitter-long-m1_5db`, `-m1_10db` |
| Lock time, 4-PSK, 7 dB, \|dfT\| up to 1e-2, 64 trials | 95% lock within 8,000 symbols, no false lock | 64 of 64 locked (median 2,047, 95th percentile 3,055 symbols), but 4 trials show 149 false-lock symbols in all | `tgt-carrier-lock` (small build) |
| 8-PSK implementation loss at SER 1e-2, roll-off 0.1 | at most 0.3 dB | 0.48 dB at 2.2 samples per symbol, cycle slips at 4.0 | `tgt-carrier-loss` (small build) |
| Noise for 20,000 symbols, then signal | locks within the lock-time target | 8 of 8, slowest 4,574 symbols | `tgt-carrier-onset` (small build) |
| Es/N0 and frequency readback | against the generator's truth | ESN0 within 0.68 dB from 6 to 18 dB, FREQ within 4e-5 turn per symbol | `tgt-estimator` (small build) |
| Clock at the slow corner, before placement | 2,353 ps | worst setup slack +517 ps at the top, every unit positive, measured before the stage clock gating was added | `make synth` |
| Cells, large build | about 150,000 (guide) | 561,538, measured before the stage clock gating was added | `make synth` |
| Mutants | every one killed, proved equivalent or waived (at most two) | 28 killed, 1 proved equivalent, 1 waived | `make mutants` |
| CI wall time (`make lint elab test` on 8 cores) | about half an hour once mutants run | 18.5 minutes, of which the mutants take 10.5 | `.ci/run` |

## Known issues

This is the one list of known issues, missed targets and features not yet
built. Tests that are expected to fail are also named in
`dv/known_issues.txt` for the test runner.

* Lock-time target missed (`tgt-carrier-lock`, `tgt-lock-short`): every
  trial locks within 8,000 symbols, but in 4 of 64 trials the true timing
  error wanders to 0.100 to 0.110 symbol rms for up to 58 symbols while both
  lock bits are set, which counts as false lock. Two design attempts were
  made.
* 8-PSK implementation loss missed (`tgt-carrier-loss`): 0.48 dB at 2.2
  samples per symbol against 0.3 dB, and cycle slips at 4.0 samples per
  symbol and 14.25 dB. Two design attempts were made.
* 8-PSK cycle slip (`tgt-slip`): carrier lock falls after a provoked phase
  step and returns, but not within 8,000 symbols on 3 of 8 carriers, and
  lock stays set for up to 200 symbols after the step.
* 16-APSK LLR signs (`tgt-llr`): 1.9e-3 wrong signs on b0 at 18 dB against
  the test's 1e-3, from the inner-ring weight in the phase detector. The
  carrier loop's 16-APSK ring threshold is fixed at 0.75 of the nominal
  amplitude and does not follow `RING`.
* The reset `TLOCK` (averaging 2^11 symbols) does not reach lock at roll-off
  0.10 and 7 dB. `doc/datapath/ted.rst` gives the value to program for small
  roll-offs.
* The M2M4 estimate reads up to 0.8 dB high on 16-APSK at 18 dB with the
  reset `EST`. The floating-point M2M4 shows the same bias.
* The large build synthesizes to 561,538 cells against a guide of about
  150,000, mostly per-carrier state held in flops with its read
  multiplexers and the configuration carried with every token. At 32
  carriers `pzl_interp`, `pzl_ted`, `pzl_cpr`, `pzl_demap` and `pzl_ctx`
  exceed the 40,000-cell layout limit, and at 8 carriers `pzl_mf_rail`
  (60,322 cells, because its 3,840-bit history falls to the flop view),
  `pzl_ted`, `pzl_cpr` and `pzl_demap` still do. `make pnr` and the
  gate-level reset check are not built yet.
* The power target is not measured: `make power` synthesizes and converts
  the netlist, but the Verilator build of the 400,000-cell netlist did not
  finish. The ingress, interpolator, carrier loop and demapper stage banks
  are not clock-gated yet.
* Mutant m06 (an enable stuck at 1 in the Farrow filter) is waived: eqy
  proved 165 of 166 partitions and left the multiplier partition undecided.
* `pzl_ted.v` (760 lines) and `pzl_demap_est.v` are past the house limit
  of about 600 lines per module file.
* SymbiYosys proofs (`make formal`) and the coverage target
  (`make coverage`) are not built yet.
* The interpolator's correction queue is 5,120 bits of flops in the large
  build, above the 4,096-bit point at which arrays move to register-file
  tiles.
* The testbench turns the bound assertions off for the first rising clock
  edge, because with random initial values a flop behind the reset
  synchronizer resets only at that edge.
* A test listed in `dv/known_issues.txt` that fails for a reason other than
  the one given is not told apart by the runner.
