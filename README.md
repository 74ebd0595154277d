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
| adaptation time, window end to weights live | at most 14,400 clocks | 13,231 clocks in every solve with both beams (SOLVE_CYCLES 13,231, and 13,165 with beam 0 alone, as specified) | `make test` (`test-top`) |
| output SINR against double-precision LCMV | within 0.5 dB | within 0.02 dB in all 295 solved beams of the last run | `make test` (`test-top`) |
| constraint residual | at most 2^(E - 8) | within it for every beam of every solve | `make test` (`test-top`) |
| solved weights | bit-exact to the solver model | bit-exact in every solve | `make test` (`test-top`, `test-solver`) |
| covariance sums | exact | bit-exact against exact integer sums | `make test` (`test-cov`) |
| RTL line and branch coverage | 90% each | see `doc/coverage.rst` | `make coverage` |
| formal properties | proved | 5 groups proved by k-induction or PDR | `make formal` |
| solver lane schedule | proved | each of the 8 lanes proved by PDR against a shared reference, with the solver control as simulated assumptions, in 1,958 s (outside CI) | `make formal-sched` |
| solver checker assertions | each can fire | 21 of 22 deliberate checker faults fire their named assertion, row A15 is stopped first by another assertion (see the known issues) | `make mutants-checkers` |
| mutants | killed or proved equivalent | see `doc/mutants.rst` | `make mutants-ci` |
| timing at 360 MHz, slow corner, before placement | no negative slack | +631 ps for the whole block (weight bank, from `paddr`); every unit positive, see Synthesis | `make synth` |
| block size before placement | none | 7.0 million cells, 289,457 flops, 33 macros | `make synth` |
| paths from an input port to an output port without a register | none | none (0 output ports reached) | `make synth` |
| one top-level test with a unit's netlist in place of its RTL | passes | passes from netlists of the present RTL for the top's own logic and the register file (`random_config`, 6,597 checks, and `regs_strobe`, 23,802), weight bank (`swap_manual`, 10,894), pre-steering, ingest and the combiner with all 256 tap products (`random_config`, 6,597 each), and for the covariance estimator and every solver part one at a time, the eight sequencers (one netlist per `LANE`) and the solver's own logic (its shell) included (`adapt_sinr1`, 9,578 checks each), every build at most 3.8 GB; not run for the whole solver in one netlist, see the known issues | `make gate-test`, `make gate-test-solver-parts` |
| control outputs after reset from unknown state, gate level | known in every cycle | known in all 75 checked cycles of every run from netlists of the present RTL: top, register file, weight bank, pre-steering, combiner with RTL tap products, and every solver part one at a time, the eight sequencers and the solver's shell included, every build at most 4.6 GB; ingest and the covariance estimator passed in an earlier run from netlists of their present RTL; no result for the whole solver, see the known issues | `make gate-reset`, `make gate-reset-solver-parts` |

### Place and route

`make pnr PNR_TOP=<module> PNR_PARAMS="<parameter>=<value> ..."` runs the
OpenROAD flow on ASAP7 from synthesis to the routed design, in its own folder
under `build/pnr/`. Every module is laid out from one configuration
(`syn/config.mk`) and one SDC (`syn/constraint.sdc`): a 2,778 ps clock with 50 ps
uncertainty, and on every port but the clock a maximum input or output delay of
917 ps and a minimum of 20 ps. In the block every port of a unit faces a flop of
a neighbouring unit on the same balanced clock tree, so the port delays are
referenced to the clock at the first flop of the module (`-reference_pin`).
After clock tree synthesis a port's delay starts at the tree's insertion delay,
not at the ideal edge. The clock tree stage repairs hold to a 25 ps margin in
`syn/pnr_hold.tcl`, with a budget of hold buffers up to the cell count instead of
the flow's fifth of it. RAM macros are placed by the flow's macro placer inside a
square fence at the centre of the core (`syn/pnr_macro_fence.tcl`) of twice their
area with halos, so that the clock tree to their clock pins does not span the die.

After routing, the flow extracts parasitics and times the design at the slow
(WC) and fast (BC) corners, and `syn/pnr_report.py` prints the figures below. It
fails on a negative slack, an unrouted net, a DRC violation, a port without
delays, port delays that lost the reference pin in the final SDC, or a report it
cannot read. A second table gives, at each corner, the insertion delay that the
reference pin sees (from the fastest and the slowest path) and the worst setup
and hold slack of a path from an input port to a flop and from a flop to an
output port. `make pnr-report` prints both tables for every layout in the build
folder.

The whole block is about 7.0 million cells (`make synth`), so it is laid out unit
by unit. A unit of at most 40,000 synthesized cells is laid out whole. A larger
one is laid out at a reduced size, set by its own parameter in the same RTL
(`NUM_ELEM`, `NUM_DOF`, `NUM_MAC`, whose defaults are the full size), or as its
repeated sub-modules and its control part where one slice is over the limit.

| unit | laid out | cells | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | routed | DRC | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| register file | whole | 5,473 | +474 | +66 | +704 | +19 | yes | 0 | `make pnr PNR_TOP=ayb_regs` |
| pre-steering | `NUM_ELEM=1` (a) | 17,737 | +293 | +81 | +1,130 | +10 | yes | 0 | `make pnr PNR_TOP=ayb_presteer PNR_PARAMS="NUM_ELEM=1"` |
| element ingest | calibration multiplier `ayb_ingest_cal` | 13,880 | +623 | +78 | +1,248 | +21 | yes | 0 | `make pnr PNR_TOP=ayb_ingest_cal` |
| element ingest | alignment line `ayb_ingest_align` (b) | 18,172 | +599 | +107 | +1,272 | +22 | yes | 0 | `make pnr PNR_TOP=ayb_ingest_align` |
| combiner | one lane `ayb_cmb_lane`, `NUM_DOF=1` (c) | 16,828 | +1,147 | +81 | +1,502 | +19 | yes | 0 | `make pnr PNR_TOP=ayb_cmb_lane PNR_PARAMS="NUM_DOF=1"` |
| combiner | last adder tree level `ayb_cmb_add_level`, `COUNT=4 IN_W=38` | 1,308 | +1,354 | +74 | +1,600 | +21 | yes | 0 | `make pnr PNR_TOP=ayb_cmb_add_level PNR_PARAMS="COUNT=4 IN_W=38"` |
| combiner | first adder tree level, `COUNT=128 IN_W=33` (d) | 30,404 | missed after two attempts, best +1,015 ps setup and no hold violation after global routing | | | | no | | `make pnr PNR_TOP=ayb_cmb_add_level PNR_PARAMS="COUNT=128 IN_W=33"` |
| combiner | output rounding `ayb_cmb_round` | 798 | +1,179 | +81 | +1,530 | +20 | yes | 0 | `make pnr PNR_TOP=ayb_cmb_round` |
| weight bank | `NUM_DOF=8` | 13,286 | +305 | +69 | +626 | +17 | yes | 0 | `make pnr PNR_TOP=ayb_wbank PNR_PARAMS="NUM_DOF=8"` |
| covariance estimator | one MAC `ayb_cov_mac` as a block | 15,638 | +626 | +98 | +1,252 | +19 | yes | 0 | `make pnr PNR_TOP=ayb_cov_mac PNR_BLOCK=1` |
| covariance estimator | window control `ayb_cov_win` as a block | 411 | +423 | +79 | +688 | +22 | yes | 0 | `make pnr PNR_TOP=ayb_cov_win PNR_BLOCK=1` |
| covariance estimator | `NUM_MAC=1` with its 13 RAM macros, MAC and window control as blocks (f) | 32,498 | missed on its one attempt, stopped in global routing by congestion between two RAM macros; no setup violation after the clock tree | | | | no | | `make pnr PNR_TOP=ayb_cov PNR_PARAMS="NUM_MAC=1" PNR_MACROS="ayb_cov_mac ayb_cov_win"` |
| weight solver | control `ayb_solver_ctrl` | 1,372 | +608 | +67 | +761 | +20 | yes | 0 | `make pnr PNR_TOP=ayb_solver_ctrl` |
| weight solver | sequencer `ayb_solver_seq` | 1,177 | +1,252 | +80 | +1,558 | +20 | yes | 0 | `make pnr PNR_TOP=ayb_solver_seq` |
| weight solver | float multiplier `ayb_fp_mul` as a block | 5,765 | +712 | +80 | +1,297 | +22 | yes | 0 | `make pnr PNR_TOP=ayb_fp_mul PNR_BLOCK=1` |
| weight solver | float adder `ayb_fp_add` as a block | 2,360 | +802 | +77 | +1,368 | +16 | yes | 0 | `make pnr PNR_TOP=ayb_fp_add PNR_BLOCK=1` |
| weight solver | complex multiply-subtract from multiplier and adder blocks (g) | 461 | +493 | +62 | +1,117 | +21 | yes | 0 | `make pnr PNR_TOP=ayb_fp_cmsub PNR_MACROS="ayb_fp_mul ayb_fp_add"` |
| weight solver | write unit `ayb_solver_write` (h) | 17,855 | missed on its one attempt, detailed routing killed for memory at 15.2 GB; best -88 ps setup and +25 ps hold after global routing | | | | no | | `make pnr PNR_TOP=ayb_solver_write` |
| weight solver | pivot unit from float blocks | 2,795 | first attempt failed in clock tree synthesis (hold buffer limit, -25.7 ps); second attempt in detailed routing when the results were taken, +1,099 ps setup and +25 ps hold after global routing | | | | no | | `make pnr PNR_TOP=ayb_solver_pivot PNR_MACROS="ayb_fp_mul ayb_fp_add"` |
| weight solver | back substitution from float blocks | 17,658 | first attempt failed in pin placement at 40% utilization; second, at 13%, not run | | | | no | | `make pnr PNR_TOP=ayb_solver_back PNR_MACROS="ayb_fp_mul ayb_fp_add"` |
| weight solver | reciprocal square root, lane (`TAG_W=13`) from float blocks | 2,057, 25,046 | not run | | | | no | | `make pnr PNR_TOP=<part> PNR_MACROS="ayb_fp_mul ayb_fp_add"` |
| weight solver | configuration store `ayb_cfg_store` (e) | 57,159 | not laid out, +517 ps setup at WC before placement | | | | no | | `make synth SYNTH_TOP=ayb_cfg_store` |
| weight solver | Gram unit `ayb_solver_gram` (e) | 51,097 | not laid out, +679 ps setup at WC before placement | | | | no | | `make synth SYNTH_TOP=ayb_solver_gram` |
| weight solver | load from multiplier, adder and fixed-to-float converter blocks | 11,967 | not run | | | | no | | `make pnr PNR_TOP=ayb_solver_load PNR_MACROS="ayb_fp_mul ayb_fp_add ayb_fp_from_fixed"` |
| weight solver | column buffers `ayb_solver_colbuf` (e) | 425,156 | not laid out, +1,133 ps setup at WC before placement | | | | no | | `make synth SYNTH_TOP=ayb_solver_colbuf` |

Rows without a note were laid out in this revision from a clean folder, with
the present configuration and SDC. The notes mark rows that are not:

- (a) Laid out before the port delays took the reference pin, with the flow's own
  hold repair and buffer budget.
- (b) Laid out before the port delays took the reference pin.
- (c) Flattened in synthesis, so the tree levels fed only by zero leaves fold
  away and the layout holds the tree's pipeline registers but not its adders.
- (d) Hold repair met the 25 ps margin after the clock tree with 17,280
  buffers, and global routing finished without overflow. Detailed routing was
  killed by the out-of-memory killer at 7.2 GB and, resumed from global routing,
  again at 13.2 GB in its first iteration.
- (e) Its own logic, outside its float operators and RAMs, stays above the
  40,000-cell limit, so it is not laid out and stands with its synthesis timing
  (`make synth`, which maps the Gram unit with its ten float operators, 94,705
  cells in all). The configuration store and the column buffers have no
  sub-modules but their RAMs.
- (f) Hold repair after the clock tree stopped at its buffer budget with 37,099
  buffers. The clock tree left the leaf wires to the port-fed flops on the die
  edge unbuffered (519 ps of skew at WC), so 132 hold endpoints at BC remained
  (worst -148 ps on placement parasitics) with no setup violation. Global
  routing then stopped with an overflow of 20, all in the 4 um channel where two
  RAM macros face each other with their pin edges.
- (g) Laid out before a parent's grid joined the RAM macros' M4 supply pins. It
  has no RAM macros, so its grid is the same.
- (h) Laid out at 2% utilization, where the 308 um die held every pin. Its path
  from `buf_t1` to `sol_wb_wdata` has no register, so the port delays leave it
  894 ps and it needs 983 ps. The present setting (15%, pins on every track of
  M4, M5 and M7) has been checked through pin placement only.

Cells of a part laid out from blocks count its own logic only. The pending rows
(not run) are the next layouts to run, and `doc/known_issues.rst` gives each
miss and its best figure.

The port paths of this revision's layouts are below. The insertion delay is the
clock's arrival at the reference pin, read back from the fastest and the slowest
path from an input port. Each slack is the worst of the paths from an input port
to a flop or from a flop to an output port, so the ports are timed against the
reference pin at both corners after routing.

| module | corner | insertion delay (ps) | setup, input (ps) | setup, output (ps) | hold, input (ps) | hold, output (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| `ayb_regs` | WC | 124 to 134 | +633 | +1,459 | +78 | +86 |
| `ayb_regs` | BC | 70 to 76 | +1,261 | +1,644 | +19 | +25 |
| `ayb_ingest_cal` | WC | 113 to 122 | +623 | +1,678 | +78 | +91 |
| `ayb_ingest_cal` | BC | 66 to 72 | +1,248 | +1,749 | +21 | +28 |
| `ayb_cmb_add_level` `COUNT=4 IN_W=38` | WC | 68 to 74 | +1,354 | +1,669 | +74 | +88 |
| `ayb_cmb_add_level` `COUNT=4 IN_W=38` | BC | 38 to 42 | +1,600 | +1,747 | +21 | +26 |
| `ayb_cmb_round` | WC | 79 to 86 | +1,179 | +1,677 | +81 | +93 |
| `ayb_cmb_round` | BC | 40 to 42 | +1,530 | +1,750 | +20 | +28 |
| `ayb_cov_win` block | WC | 82 to 89 | +1,197 | +1,223 | +79 | +88 |
| `ayb_cov_win` block | BC | 41 to 44 | +1,543 | +1,547 | +22 | +26 |
| `ayb_solver_ctrl` | WC | 138 to 149 | +1,154 | +1,424 | +72 | +86 |
| `ayb_solver_ctrl` | BC | 68 to 72 | +1,511 | +1,632 | +20 | +24 |
| `ayb_fp_mul` block | WC | 113 to 122 | +712 | +1,659 | +80 | +90 |
| `ayb_fp_mul` block | BC | 59 to 64 | +1,297 | +1,742 | +22 | +27 |
| `ayb_solver_seq` | WC | 113 to 127 | +1,252 | +1,609 | +80 | +87 |
| `ayb_solver_seq` | BC | 53 to 60 | +1,558 | +1,717 | +22 | +25 |
| `ayb_wbank` `NUM_DOF=8` | WC | 179 to 193 | +355 | +1,310 | +69 | +86 |
| `ayb_wbank` `NUM_DOF=8` | BC | 108 to 117 | +1,135 | +1,575 | +17 | +23 |
| `ayb_cmb_lane` `NUM_DOF=1` | WC | 139 to 153 | +1,147 | +1,662 | +84 | +87 |
| `ayb_cmb_lane` `NUM_DOF=1` | BC | 84 to 92 | +1,502 | +1,747 | +22 | +26 |
| `ayb_cov_mac` block | WC | 114 to 124 | +626 | +1,667 | +100 | +98 |
| `ayb_cov_mac` block | BC | 61 to 66 | +1,252 | +1,737 | +26 | +35 |
| `ayb_fp_add` block | WC | 109 to 125 | +802 | +1,662 | +77 | +88 |
| `ayb_fp_add` block | BC | 48 to 54 | +1,368 | +1,738 | +16 | +28 |
| `ayb_fp_cmsub` from blocks | WC | 211 to 228 | +493 | +1,594 | +62 | +155 |
| `ayb_fp_cmsub` from blocks | BC | 136 to 148 | +1,117 | +1,568 | +21 | +176 |

Cells are those of the flow's synthesis. Modules with many ports for their
cells get a lower core utilization in `syn/config.mk` than the 40% default, so
that the die edge holds every pin: 15% for the register file and the weight bank,
25% for the covariance estimator, 13% for back substitution (10,468 ports),
8% for an adder tree level, whose widest
instance has 6,401 ports, and 15% for the solver's write unit, whose 8,591 pins
take every track on M4, M5 and M7. The layouts ran with `NUM_CORES` of 2 to 4
on a 24 GB machine shared with other jobs. Detailed routing took 5.2 GB for the
combiner lane and 8.0 GB for the weight bank (about 2 hours each with two
threads), and more than 13 GB for the first adder tree level and 15.2 GB for
the write unit at 2% utilization, both killed there by the out-of-memory killer.

Before the port delays took the reference pin, a port's 20 ps minimum delay
started at the ideal clock edge while the flops it loads saw the tree's whole
insertion delay, and modules whose flops are mostly loaded from ports ran out of
hold buffers. The first adder tree level at full size shows the change. All of
its 2,176 flops are loaded from input ports. With the reference pin its worst
hold slack after the tree was built was -119 ps, and the repair raised it to the
25 ps margin with 17,280 buffers and left +1,256 ps of setup slack, where the
earlier attempt stopped at -298 ps after 42,175 buffers. The hold that remains
comes from the uncertainty, the margin and the skew between each flop and the
reference flop. Global routing then left +1,015 ps of setup slack and no hold
violation, but detailed routing did not fit in memory, so the level has no
routed figures. The misses are in `doc/known_issues.rst`.

A module over the cell limit can also be laid out from its sub-modules as hard
macros. `make pnr PNR_TOP=<sub-module> PNR_BLOCK=1` lays the sub-module out on the
platform's power grid for blocks and writes its abstract (LEF and a Liberty
model for each corner). `make pnr PNR_TOP=<module> PNR_MACROS="<sub-module> ..."`
then takes those sub-modules as black boxes in synthesis and places their
abstracts as macros, and its timing sees them through the abstracts' Liberty
models. A block routes on M5 and below, so that the parent's grid can cross it
on M6. A block holds no other block, so a parent names the lowest modules even
below an intermediate one (the solver lane takes `ayb_fp_mul` and `ayb_fp_add`,
not `ayb_fp_cmsub`). A parent places the float blocks with a 5 um halo, because
with 2 um the macro placer left row channels too narrow to legalize. A parent's power grid comes from `syn/pnr_pdn_blocks.tcl`,
which takes the platform's grid for blocks and also joins the RAM macros' M4
supply pins to the M5 stripes, because the platform joins macro pins on M5 only
and would leave the RAMs unpowered. The float multiplier and adder, the
covariance MAC and its window control pass as blocks, and the complex
multiply-subtract passes from its multiplier and adder blocks.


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
  timing at both corners (`PNR_TOP`, `PNR_PARAMS`), outside CI.

### CI

`.ci/run` runs these targets one at a time, so that each is timed and a failure
does not stop the others, and ends with the count of passed and failed targets.

Every testbench is built once, with line coverage and assertions on. `make test`
leaves each run's coverage data and a record of its result, and `make coverage`
merges that data with no build of its own. Run alone, or after a change to a
source file, `make coverage` runs the tests first. The mutant rows run side by
side, as many as `nproc` allows with two compile jobs each, and share one ccache
folder under `build/` with the test builds.

The last full run of `.ci/run`, in a clean clone with an empty HOME on an
8-core machine that a gate-level build shared, took 1,832 s (31 minutes) from
the first target to the summary, not counting the package installs before it.
The 2-core figures are estimates from that run, not measurements. A target's
wall time W and CPU time C (user and system, from the shell's `times`) split it
into a serial part and a part spread over 8 cores, and the same parts on 2 cores
give W + 3(C - W)/7. The shared machine inflates both figures, by an amount that
was not measured. The run before it, on a machine shared with a whole-block
synthesis, took 1,670 s and 6,852 s of CPU time. Since then six top-level tests,
new checker assertions and a stricter adaptive checker were added.

| target | wall time, 8 cores | CPU time | estimate, 2 cores |
| --- | --- | --- | --- |
| `make lint` | 14 s | 14 s | 14 s |
| `make test` | 633 s | 2,841 s | 1,579 s |
| `make elab` | 31 s | 45 s | 37 s |
| `make coverage` after `make test` | 5 s | 5 s | 5 s |
| `make formal` | 75 s | 83 s | 78 s |
| `make mutants-ci` | 1,074 s | 5,034 s | 2,771 s |
| total | 1,832 s (31 minutes) | 8,022 s | 4,484 s (75 minutes) |

This revision's run of `.ci/run`, in a clean clone with an empty HOME, pinned to
4 cores of the machine while three layouts ran beside it, passed `make lint`
(25 s), `make test` (1,792 s, 132 top-level runs), `make elab` (60 s), `make
coverage` (14 s) and `make formal` (123 s). Its `make mutants-ci`, at two rows
at a time, had not finished when this revision's results were taken and was
stopped there, so the table above is still that of the last full run. Nine top-level tests were added
since then, about 180 s of CPU time in `make test`.

## Synthesis

`make synth` runs the Yosys step of the OpenROAD flow (slang frontend, ABC area
script) on ASAP7 and times the result in OpenSTA at the slow corner before
placement. Only data pins are timed there, because resets are unbuffered until
placement. The slang frontend gives every instance its own module, so a run of the
whole block would map each repeated module once per instance, and a flat run of
the whole block does not fit this machine. The block is therefore synthesized in
parts, each in its own flow run with the parts below it as black boxes:

- each repeated module once: the combiner's tap product `ayb_cmb_prod` (256
  instances) and lane `ayb_cmb_lane` (4), the ingest calibration
  `ayb_ingest_cal` (32) and alignment line `ayb_ingest_align` (16), the
  covariance MAC `ayb_cov_mac` (33) and the solver lane `ayb_solver_lane` (8),
- the solver's column buffers `ayb_solver_colbuf`,
- every unit and the top around them, with those modules, or the units, as
  black boxes.

The netlist of a repeated module keeps its name, and `syn/config.mk` gives each
part the parameters with which its parent instantiates it (the solver lane's
13-bit tags). Layout runs (`make pnr`) do not use these black boxes.

`syn/stitch.sh` joins the netlists into one hierarchical netlist of `ayb_top`,
which OpenSTA times as a whole, so the paths between units are timed too. The
repeated parts (tap product, ingest calibration and alignment line, covariance
MAC and solver lane) are the exceptions. Their flat copies (about 5.6 million
cells together) do not fit the timer's 7 GB beside the rest of the block, so
each is timed alone and enters the block as a timing model that OpenSTA writes
from its netlist. Its register-to-register slack comes from its own run, and its
counts, macros included, are multiplied by its instances. `make synth` fails on
a missing netlist or report, a parse error, a black box, or a path from an input
port to an output port without a register. `SYNTH_TOP=ayb_<unit>` runs the same flow for one unit.

The reset synchronizer's output drives only reset pins, some 63,000 of them on
one unbuffered net, and those wait for the buffered reset tree of a layout. Its
other paths are timed like any other.

The column buffers are mostly the eight lanes' 64:1 operand muxes. `make synth
SYNTH_TOP=ayb_solver_colbuf` maps them to 425,156 cells (31,396 flops,
50,952 um2, +1,133 ps of setup slack), with ABC's area script at a peak of 4.4 GB
in 15 minutes. Before they were restructured they were 754,897 cells, mapped by
the speed script.

Figures of the whole block from `make synth` (slow corner, 2,778 ps, before
placement; slack of data pins):

| unit | cells | flops | macros | area (um2) | worst setup slack (ps) |
| --- | ---: | ---: | ---: | ---: | ---: |
| ingest | 736,285 | 42,454 | 0 | 85,560 | +1,681 |
| pre-steering | 283,511 | 19,463 | 0 | 35,154 | +2,233 |
| combiner | 4,183,893 | 84,518 | 0 | 461,251 | +1,737 |
| weight bank | 62,599 | 8,820 | 0 | 8,570 | +631 |
| covariance estimator | 548,961 | 22,440 | 13 | 82,594 | +1,051 |
| solver | 1,201,010 | 110,977 | 20 | 155,890 | +1,064 |
| register file | 5,473 | 783 | 0 | 750 | +1,076 |
| reset synchronizer | 5 | 2 | 0 | 1 | +2,589 |
| whole block | 7,021,737 | 289,457 | 33 | 829,771 | +631 |

The worst path runs from the APB address (`paddr`) through the register file's
decode into a weight-bank word of the host's shadow write. The timing run
peaks at about 6.5 GB in OpenSTA.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `.f` file lists, include files |
| `dv/` | testbench, bound checkers, reference model, unit testbenches |
| `doc/` | interface specification, design notes, verification plan, design review |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | C register header and its check |
