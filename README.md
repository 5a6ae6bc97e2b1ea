# Pozzallo-DEMOD

Pozzallo-DEMOD is a continuous-mode M-PSK and 16-APSK demodulator for the
return link of a regenerative LEO payload. One time-shared pipeline serves up
to 32 carriers (8 in the small build) that arrive interleaved on one AXI4-Stream
input. Each carrier is matched filtered, brought to two interpolants per symbol
by a timing loop with a modified Gardner detector, derotated by a carrier loop
and demapped to 6-bit max-log LLRs, which leave on a 64-bit AXI4-Stream output
with one beat per symbol. Configuration and status are on APB4. The RTL is
Verilog-2005 for ASAP7 at 425 MHz, with SystemVerilog checkers bound from
`dv/checkers/`. The behaviour at the ports is specified in
`doc/interface.rst`, the unit structure in `doc/microarchitecture.rst` and
the arithmetic in `doc/datapath.rst`.

```
             +-------------+   +--------+   +------------+   +---------+   +---------+   +-----------+   +---------+
s_axis ----->| pzl_ingress |-->| pzl_mf |-->| pzl_interp |-->| pzl_ted |-->| pzl_cpr |-->| pzl_demap |-->| pzl_ctx |---> m_axis
             +-------------+   +--------+   +------------+   +---------+   +---------+   +-----------+   |         |
                    ^                          ^     |             |                                     |  APB,   |<--> APB
                    +--------- mark -----------+     +<-- corr ----+                                     |  FIFOs  |---> irq
                                                                                                         +---------+
                        configuration from pzl_ctx to every unit
```

## Features

* Two builds, `NUM_CARRIERS` = 32 and 8. Any other count below 8 or not a
  power of two is rejected at elaboration.
* Per-carrier state arrays use flop rows up to 4,096 bits and ASAP7
  `fakeregfile` tiles above, with both tile clocks gated by the read and
  write enables.

## Build and test

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
Python 3.11 with NumPy and SciPy, and GNU make. The full check is

```
make lint elab test
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, and a check that 4 and 12 carriers are rejected |
| `make elab` | Yosys `read_slang` elaboration of both builds with hierarchy, loop, driver and latch checks |
| `make test` | every test in `dv/tests/list.txt`, at most `JOBS` at a time |

Each test in `dv/tests/list.txt` can also be run on its own by its make
target, for example `make unit-ram`. `make test` ends with the line
`N passed, M failed`. A test is added by a make target in
`dv/unit/<name>/unit.mk` or `dv/tb/tests.mk` and a line `<name> <command>`
in `dv/tests/list.txt`. Builds that several tests share are added to
`TEST_PREREQS`, so they are built once before the tests start. Outputs go to
`build/`, and lint waivers are kept in `rtl/lint_waivers.vlt`, each with its
reason. CI runs `.ci/run`, which installs the Python packages and then runs
the full check.

## Measured results

| Quantity | Small build | Large build | Make target |
| --- | --- | --- | --- |

Nothing has been measured yet.

## Known issues

Tests that are expected to fail are listed with their reasons in
`dv/known_issues.txt`.
