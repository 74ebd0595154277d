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
simulation models, or by synthesis and layout where the row says so.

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

### Place and route

`make pnr PNR_TOP=<module> PNR_PARAMS="<parameter>=<value>"` runs the OpenROAD
flow on ASAP7 from synthesis to the routed design, in its own folder under
`build/pnr/`. Every module is laid out from one configuration (`syn/config.mk`)
and one SDC (`syn/constraint.sdc`): a 2,778 ps clock with 50 ps uncertainty, and
on every port but the clock a maximum input or output delay of 917 ps and a
minimum of 20 ps. After routing, the flow extracts parasitics and times the
design at the slow (WC) and fast (BC) corners, and `syn/pnr_report.py` prints
the figures below. It fails on a negative slack, an unrouted net, a DRC
violation, a port without delays, or a report it cannot read. `make pnr-report`
prints one line for each layout in the build folder.

The whole block is about 4.5 million cells, so it is laid out unit by unit. A
unit of at most 40,000 synthesized cells is laid out whole. A larger one is laid
out at a reduced size, set by its own parameter in the same RTL (`NUM_ELEM`,
`NUM_DOF`, `NUM_MAC`, whose defaults are the full size), or as its repeated
sub-module where one copy of the unit's slice is over the limit.

| unit | laid out | cells | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | routed | DRC | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| register file | whole | 5,340 | +37 | +58 | +484 | +21 | yes | 0 | `make pnr PNR_TOP=ayb_regs` |
| pre-steering | `NUM_ELEM=1` | 17,737 | +293 | +81 | +1,130 | +10 | yes | 0 | `make pnr PNR_TOP=ayb_presteer PNR_PARAMS="NUM_ELEM=1"` |
| element ingest | one calibration multiplier (`ayb_ingest_cal`) | 13,880 | +602 | +101 | +1,276 | +23 | yes | 0 | `make pnr PNR_TOP=ayb_ingest_cal` |
| element ingest | alignment line (`ayb_ingest_align`) | 18,172 | not routed (hold repair stopped in clock tree synthesis) | | | | no | | `make pnr PNR_TOP=ayb_ingest_align` |
| combiner | one lane (`ayb_cmb_lane`), `NUM_DOF=1` | 15,367 | +670 | +84 | +1,307 | +14 | yes | 0 | `make pnr PNR_TOP=ayb_cmb_lane PNR_PARAMS="NUM_DOF=1"` |
| weight bank | `NUM_DOF=8` | 13,324 | not routed (hold repair stopped in clock tree synthesis) | | | | no | | `make pnr PNR_TOP=ayb_wbank PNR_PARAMS="NUM_DOF=8"` |
| covariance estimator | one MAC (`ayb_cov_mac`) | 15,638 | +546 | +97 | +1,252 | +20 | yes | 0 | `make pnr PNR_TOP=ayb_cov_mac` |
| weight solver | control (`ayb_solver_ctrl`) | 1,354 | not routed (hold repair stopped in clock tree synthesis) | | | | no | | `make pnr PNR_TOP=ayb_solver_ctrl` |

Cells are those of the flow's synthesis. The layouts ran with `NUM_CORES=4`
(the register file from clock tree synthesis on), because the router at eight
threads was stopped by the machine's out-of-memory killer. Pre-steering peaked at
7.0 GB in detailed routing. The covariance estimator at `NUM_MAC=1` is 48,764
cells, over the limit, so its MAC is laid out alone. The combiner lane is
flattened in synthesis and its hold is repaired to a 15 ps margin instead of 25,
both set in `syn/config.mk`. Three parts stop in clock tree synthesis, where the
hold repair of flops loaded straight from input ports reaches the flow's buffer
limit.

Open items and misses are listed in `doc/known_issues.rst`.

## Build and test

The project needs Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
SymbiYosys, eqy, GCC and Python 3.11 with NumPy and SciPy. NumPy and SciPy are
installed with pip by `.ci/run`. The full check, as CI runs it:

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
- `make pnr`: place and route of one module through the OpenROAD flow, with
  timing at both corners (`PNR_TOP`, `PNR_PARAMS`), outside CI.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `.f` file lists, include files |
| `dv/` | testbench, bound checkers, reference model, unit testbenches |
| `doc/` | interface specification, design notes, verification plan, design review |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | C register header and its check |
