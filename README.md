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
  normalization, an exact check of every 16-bit result against its constraints,
  quiescent fallback.
- APB4 register file with PSTRB, PPROT, PSLVERR and a level interrupt, and a C
  register header (`sw/ayb_regs.h`).

What works and what does not is listed in `doc/known_issues.rst`.

## Measured results

Every figure below was measured by the make target named in its row, on the
simulation models, or by synthesis and layout where the row says so.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, lane ports to beam ports | at most 24 clocks, constant | 18 clocks on every output beat of every top-level test | `make test` (`test-top`) |
| combiner output | bit-exact to the reference model | bit-exact in every top-level test | `make test` (`test-top`) |
| adaptation time, window end to weights live | at most 14,400 clocks | 13,743 clocks with SWAP_OFFSET = 0 in every solve with both beams (SOLVE_CYCLES 13,743, and 13,677 with beam 0 alone, as specified) | `make test` (`test-top`) |
| output SINR against double-precision LCMV | within 0.5 dB | within 0.02 dB in all 351 solved beams of this revision's CI run | `make test` (`test-top`) |
| constraint residual | at most 2^(E - 8) | within it for every beam that goes live with its solution; the engine checks it exactly and a beam that misses falls back with cause 5 (`adapt_dependent`, `adapt_low_power`) | `make test` (`test-top`, `test-solver`) |
| solved weights | bit-exact to the solver model | bit-exact in every solve | `make test` (`test-top`, `test-solver`) |
| covariance sums | exact | bit-exact against exact integer sums | `make test` (`test-cov`) |
| RTL line and branch coverage | 90% each | see `doc/coverage.rst` | `make coverage` |
| formal properties | proved | 5 groups proved by k-induction or PDR | `make formal` |
| solver lane schedule | proved | each of the 8 lanes proved by PDR against a shared reference, with the solver control as simulated assumptions, in 1,958 s (outside CI) | `make formal-sched` |
| solver checker assertions | each can fire | 28 of 28 deliberate checker faults fire their named assertion in the first failing cycle (row A15 together with `a_command_when_quiet`; the bank port rows A23 to A28 in a run of their own), in runs made before this revision's constraint check, not repeated since | `make mutants-checkers` |
| mutants | killed or proved equivalent | 37 of 39 drawn rows killed and 2 proved equivalent, and the 1 reported fault killed, in this revision's CI run, see `doc/mutants.rst` | `make mutants-ci` |
| soak, every seed-dependent top-level test on seeds 1 to 10 | passes | 712 of 712 runs pass on this revision's RTL, seeds 3 to 10 of all 89 tests (`adapt_abort_commit` in a run of its own), beside CI's seeds 1 and 2, see `doc/verification.rst` | `make test-soak SOAK_FIRST=3 SOAK_SEEDS=8` (run as seeds 3 to 5 and 6 to 10) |
| timing at 360 MHz, slow corner, before placement | no negative slack | +631 ps for the whole block (weight bank, from `paddr`); every unit positive, see `doc/implementation.rst` | `make synth` |
| block size before placement | none | 7.05 million cells, 292,008 flops, 33 macros | `make synth` |
| paths from an input port to an output port without a register | none | none (0 output ports reached) | `make synth` |
| one top-level test with a unit's netlist in place of its RTL | passes | passes from netlists of this revision's RTL for the covariance estimator, the solver's write unit with its constraint check, the solver control and the solver's shell (`adapt_sinr1`, 17,518 checks each, builds at most 0.5 GB); the write unit's and the control's netlists also pass `adapt_dependent` seed 2 and `adapt_low_power` seed 1 (cause 5), and the write unit's `adapt_hold_sweep` and `adapt_clear_both`. The estimator ran beside the solver RTL before its constraint check. The other units and solver parts pass from netlists of their present RTL, made before this revision: the top's own logic and the register file (`random_config`, `regs_strobe`), weight bank (`swap_manual`), pre-steering, ingest and the combiner with all 256 tap products (`random_config`), and every other solver part one at a time (`adapt_sinr1`), every build at most 3.8 GB. Not run for the whole solver in one netlist, see the known issues | `make gate-test`, `make gate-test-solver-parts` |
| control outputs after reset from unknown state, gate level | known in every cycle | known in all 75 checked cycles from netlists of this revision's RTL of the covariance estimator (build 5.5 GB), the solver's write unit, the control and the solver's shell. Known in all 75 checked cycles of the earlier runs from netlists of the present RTL of the top, register file, weight bank, pre-steering, combiner with RTL tap products and every other solver part one at a time, every build at most 4.6 GB. Ingest passed in an earlier run from netlists of its present RTL. No result for the whole solver, see the known issues | `make gate-reset`, `make gate-reset-solver-parts` |

### Synthesis and layout

`make synth` maps and times the whole block in parts (7.05 million cells, see the
table above). `make pnr` lays out one module at a time through the OpenROAD flow
on ASAP7 from one configuration and one SDC, at the slow (WC) and fast (BC)
corners. Units above 40,000 cells are laid out at a reduced size through their
own parameters or as their sub-modules, and parts whose own logic stays above
that limit are not laid out and stand with their synthesis timing. The method
and every layout with its figures are in `doc/implementation.rst`, and the
misses in `doc/known_issues.rst`. The table below says which parts are laid out
how. A pass is routed, with no DRC violation and no negative setup or hold slack
at WC and BC (`make pnr`).

| unit | laid out as | result |
| --- | --- | --- |
| register file | whole | pass |
| pre-steering | `NUM_ELEM=1` | pass |
| element ingest | calibration multiplier and alignment line, each whole | pass |
| combiner | lane at `NUM_DOF=1`, first adder tree level at `COUNT=32`, last adder tree level, output rounding | pass |
| combiner | first adder tree level at full size | missed after two attempts (detailed routing out of memory) |
| weight bank | `NUM_DOF=8` | pass |
| covariance estimator | MAC and window control as blocks | pass |
| covariance estimator | `NUM_MAC=1` with its RAM macros and both blocks | pass |
| weight solver | control, sequencer, and the float multiplier, adder and fixed-to-float converter as blocks | pass |
| weight solver | complex multiply-subtract, pivot unit and lane at `TAG_W=13` from float blocks | pass |
| weight solver | write unit with its constraint check, whole | pass |
| weight solver | back substitution from float blocks | second run stopped in detailed routing before a result (not an attempt), past global routing with no overflow and positive setup and hold |
| weight solver | load and reciprocal square root from float blocks | not laid out yet |
| weight solver | configuration store, Gram unit, column buffers | not laid out: their own logic stays above 40,000 cells; +517, +679 and +1,133 ps of setup slack at WC before placement (`make synth`) |


## Build and test

The CI targets need Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
SymbiYosys, eqy, GCC, make, ccache and Python 3.11 with NumPy and SciPy. The
targets outside CI also need the OpenROAD flow scripts with the ASAP7 platform
(`FLOW_HOME`) and Icarus Verilog 13. `.ci/run` installs GCC, make and ccache with
apt-get where they are missing, and NumPy and SciPy with pip. The full check, as CI
runs it:

```
make lint test elab coverage formal mutants-ci
```

- `make lint`: Verilator `-Wall` and slang on the whole design.
- `make test`: unit testbenches (covariance estimator, float operators, solver,
  register header), the adaptive model self-test and the top-level testbench with
  its reference model.
- `make elab`: Yosys elaboration, failing on any latch, combinational loop,
  undriven or multiply driven net, or any output port that an input port reaches
  without a flop in between.
- `make coverage`: line and branch coverage of the RTL over every test, with the
  test plan's cover points.
- `make formal`: SymbiYosys proofs of the weight bank, configuration store,
  register file and covariance hand-over.
- `make mutants-ci`: the mutant table's rows, each applied to a copy of the RTL
  and run against its test.
- `make formal-sched`: the solver lane schedule proof, one SymbiYosys task per
  lane, outside CI.
- `make mutants-checkers`: deliberate checker faults, each of which must make its
  named assertion fire, outside CI.
- `make test-soak`: the top-level tests with random stimulus on 20 seeds each
  (`SOAK_SEEDS`, `SOAK_FIRST`), outside CI.
- `make synth`: synthesis and slow-corner timing on ASAP7 through the OpenROAD flow
  (`SYNTH_TOP=ayb_<unit>` for one unit), outside CI.
- `make gate-reset`: after `make synth`, each unit's netlist in turn inside the RTL
  of the rest, started from unknown state in Icarus Verilog, with every control
  output (both TVALIDs and TUSERs, PREADY, PSLVERR, IRQ) checked in every cycle
  from the release of reset, an APB access in the first cycle and streaming beats
  on both beams, outside CI. The combiner's tap products stay RTL.
  `make gate-reset-solver-parts` runs the solver's parts one at a time with the
  rest of the solver in RTL.
- `make gate-test`: after `make synth`, each unit's netlist in turn inside the
  top-level testbench with the rest in RTL, running one top-level test with the
  model's checks (`gate-test-<unit>` for one), outside CI. A repeated part (tap
  product, combiner lane, ingest calibration and alignment line, covariance MAC,
  solver lane) is verilated once into a library that all its instances share.
  Every standard cell enters the build as its Liberty function
  (`dv/gate/cell_functions.py`).
  `make gate-test-solver-parts` runs the solver's parts one at a time with the
  rest of the solver in RTL.
- `make pnr`: place and route of one module through the OpenROAD flow, with
  timing at both corners (`PNR_TOP`, `PNR_PARAMS`, `PNR_BLOCK`, `PNR_MACROS`),
  outside CI. `make pnr-synth` runs a layout's synthesis alone to check its size,
  and `make pnr-clean` removes its folder, which a change of RTL, configuration or
  SDC needs, because a run picks up where an earlier one stopped.

### CI

`.ci/run` runs these targets one at a time, so that each is timed and a failure
does not stop the others, and ends with the count of passed and failed targets.

Every testbench is built once, with line coverage and assertions on. `make test`
leaves each run's coverage data and a record of its result, and `make coverage`
merges that data with no build of its own. Run alone, or after a change to a
source file, `make coverage` runs the tests first. The mutant rows run side by
side, one on each core with two compile jobs each, and share one ccache
folder under `build/` with the test builds.

This revision's run of `.ci/run` ran on commit 73e9199, in a clean clone with an
empty HOME on the 8-core machine, beside one layout and two synthesis runs. It
took 679 s from the first target to the summary, not counting the package
installs before it, and passed every target. After that commit only documents
and the gate-level harness in `dv/gate/gate.mk`, which CI does not run, changed.

| target | wall time | CPU time |
| --- | --- | --- |
| `make lint` | 5 s | 5 s |
| `make test` (149 top-level runs) | 299 s | 1,883 s |
| `make elab` | 14 s | 18 s |
| `make coverage` after `make test` | 3 s | 3 s |
| `make formal` | 26 s | 38 s |
| `make mutants-ci` (39 drawn rows and 1 reported fault) | 452 s | 3,211 s |
| total | 799 s | 5,158 s |

## Repository layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `.f` file lists, include files |
| `dv/` | testbench, bound checkers, reference model, unit testbenches |
| `doc/` | interface specification, design notes, solver notes, synthesis and layout, verification plan, coverage, formal and mutation notes, design review, known issues |
| `formal/` | SymbiYosys harnesses and `.sby` files |
| `scripts/` | mutant draw and runner, generator of the reciprocal square root seed table |
| `.ci/` | CI script |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | C register header and its check |
