# Ayacucho-ABF

Ayacucho-ABF is a two-beam space-time LCMV receive beamformer for one 4x4 tile of a
Ka-band flat-panel terminal. It takes two complex 16-bit samples per element per
clock from 16 element lanes at 360 MHz (720 MS/s per element), forms two beams of
64 complex weights each (16 elements x 4 time taps) and streams them out on two
AXI4-Stream outputs with a fixed latency. The weights come from a double-buffered
bank that swaps at an exact sample index and is loaded by the host over APB4 or by
the adaptive engine (covariance estimator and weight solver).

```
 16 element lanes                                               beam 0 AXI4-Stream
 ---------> ingest ----> pre-steer --+--> combiner beam 0 --------------------->
            cal, align   per-beam    |    64 taps x 2 samples                  beam 1 AXI4-Stream
            0..63        TTD 0..15   +--> combiner beam 1 --------------------->
                                     |          ^ weights, shift, TTD (live bank)
                                     |          |
                                     +--> covariance --> solver --> weight bank <--- APB4
                                          33 MAC/clk     float,       2 banks/beam
                                                         Cholesky
            APB4 <--> register file, interrupt
```

## Features

- Element ingest: per-element complex calibration (Q2.14) with convergent rounding
  and saturation, alignment delay of 0 to 63 samples.
- Pre-steering: per-beam, per-element true-time delay of 0 to 15 samples.
- Space-time combiner: 2 beams x 64 complex weights x 2 samples per clock, exact
  products, full-precision adder tree, per-beam shift with convergent rounding and
  saturation, overflow flags in TUSER and in the interrupt status.
- Weight bank: two banks per beam, swaps at an exact sample index (odd indices
  too), late-arm handling, shadow ownership between host and engine.
- Covariance estimator: 256-snapshot windows, 2,080 unique entries in exact 48-bit
  sums, 33 complex MACs per clock on one-port RAM.
- Weight solver: own 32-bit floating-point format, Cholesky with the constraint
  columns appended, per-beam Gram solve, back substitution and block-exponent
  normalization, quiescent fallback.
- APB4 register file with PSTRB, PPROT, PSLVERR and a level interrupt, and a C
  register header (`sw/ayb_regs.h`).

What works and what does not is listed in `doc/known_issues.rst`.

## Measured results

Every figure below was measured by the make target named in its row, on the
simulation models. Nothing has been measured on a layout.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, lane ports to beam ports | at most 24 clocks, constant | 18 clocks on every output beat of every top-level test | `make test` (`test-top`) |
| combiner output | bit-exact to the reference model | bit-exact in every top-level test | `make test` (`test-top`) |
| adaptation time, window end to weights live | at most 14,400 clocks | 13,232 clocks in every solve with both beams (SOLVE_CYCLES 13,231, and 13,165 with beam 0 alone, as specified) | `make test` (`test-top`) |
| output SINR against double-precision LCMV | within 0.5 dB | within 0.02 dB in every adaptive scenario | `make test` (`test-top`) |
| constraint residual | at most 2^(E - 8) | at most 3% of the tolerance | `make test` (`test-top`) |
| solved weights | bit-exact to the solver model | bit-exact in every solve | `make test` (`test-top`, `test-solver`) |
| covariance sums | exact | bit-exact against exact integer sums | `make test` (`test-cov`) |
| RTL line and branch coverage | 90% each | see `doc/coverage.rst` | `make coverage` |
| formal properties | proved | 5 groups proved by k-induction or PDR | `make formal` |
| mutants | killed or proved equivalent | see `doc/mutants.rst` | `make mutants-ci` |
| timing at 360 MHz, slow corner, before placement | no negative slack | ingest +901 ps, pre-steering +1,446 ps, covariance +1,221 ps, weight bank +542 ps, register file +648 ps; combiner, solver and the whole block not yet run | `make synth SYNTH_TOP=ayb_<unit>` |

Open items and misses are listed in `doc/known_issues.rst`.

## Build and test

The project needs Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
SymbiYosys, eqy, GCC, ccache and Python 3.11 with NumPy and SciPy. `.ci/run`
installs ccache with apt-get and NumPy and SciPy with pip. The full check, as CI
runs it:

```
make lint test elab coverage formal mutants-ci
```

- `make lint`: Verilator `-Wall` and slang on the whole design.
- `make test`: unit testbenches (covariance estimator, float operators, solver,
  register header), the adaptive model self-test and the top-level testbench with
  its reference model.
- `make elab`: Yosys elaboration, failing on any latch, combinational loop,
  undriven or multiply driven net.
- `make coverage`: line and branch coverage of the RTL over every test, with the
  test plan's cover points.
- `make formal`: SymbiYosys proofs of the weight bank, configuration store,
  register file and covariance hand-over.
- `make mutants-ci`: the mutant table's rows, each applied to a copy of the RTL
  and run against its test.
- `make synth`: synthesis and slow-corner timing on ASAP7 through the OpenROAD flow
  (`SYNTH_TOP=ayb_<unit>` for one unit), outside CI.

`.ci/run` runs these targets one at a time, so that each is timed and a failure
does not stop the others, and ends with the count of passed and failed targets.

Every testbench is built once, with line coverage and assertions on. `make test`
leaves each run's coverage data and a record of its result, and `make coverage`
merges that data with no build of its own. Run alone, or after a change to a
source file, `make coverage` runs the tests first. The mutant rows run side by
side, as many as `nproc` allows with two compile jobs each, and share one ccache
folder under `build/` with the test builds.

We timed each target once on an 8-core machine that other jobs shared (load
average 15 to 60), from an empty build folder and an empty compiler cache. The
full `.ci/run` has not been timed in one piece. The 2-core figures are estimates,
not measurements. A target's wall time W and CPU time C (user and system, from
`/usr/bin/time`) split it into a serial part and a part spread over 8 cores, and
the same parts on 2 cores give W + 3(C - W)/7, or W when C is smaller.

| target | wall time, 8 cores | CPU time | estimate, 2 cores |
| --- | --- | --- | --- |
| `make lint` | 93 s | 8 s | 93 s |
| `make test` | 456 s | 790 s | 599 s |
| `make elab` | 166 s | 18 s | 166 s |
| `make coverage` after `make test` | 3 s | 1 s | 3 s |
| `make formal` | 137 s | 36 s | 137 s |
| `make mutants-ci` | 1,165 s | 2,258 s | 1,633 s |
| total | 2,020 s (34 minutes) | 3,111 s | 2,631 s (44 minutes) |

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `.f` file lists, include files |
| `dv/` | testbench, bound checkers, reference model, unit testbenches |
| `doc/` | interface specification, design notes, verification plan, design review |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | C register header and its check |
