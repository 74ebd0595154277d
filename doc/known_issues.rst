Known issues
============

This is the one list of failing checks, missed or unmeasured targets, features not
yet built and weaknesses found so far. Each line gives the reason. A check that
fails on a listed issue prints ``KNOWN`` with the issue's name and does not fail
``make test``.

Failing checks
--------------

No check fails at present.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - issue
     - reason
   * - full-size synthesis
     - ``make synth`` synthesizes the whole block in parts and times the stitched
       netlist (7.35 million cells, 290,353 flops, 33 macros). The repeated
       parts (tap product, ingest calibration and alignment line, covariance
       MAC, solver lane) enter that run as timing models, because their flat
       copies do not fit the timer's 7 GB beside the rest. Every unit has
       positive setup slack at the slow corner before placement (worst
       +631 ps, weight bank from ``paddr``), and no input port reaches an
       output port without a register. This stays open until the layout
       confirms the figures, because they carry no wires, no clock tree and no
       reset tree.
   * - layout of the combiner
     - Laid out in parts. One lane at ``NUM_DOF=1``, the last adder tree level
       (``COUNT=4 IN_W=38``) and the output rounding pass. The lane layout is
       flattened, so it holds the tree's registers but not its adders. The
       first tree level at full size (``make pnr PNR_TOP=ayb_cmb_add_level
       PNR_PARAMS="COUNT=128 IN_W=33"``, 30,404 cells) stopped in clock tree
       synthesis. Every one of its 2,176 flops is loaded straight from an input
       port and failed hold by up to 553 ps after the tree was built. Hold
       repair added 42,175 buffers, reached the repair's buffer count limit
       (RSZ-0060) and left a worst hold slack of -298 ps. There was no setup
       violation. In the lane the level's inputs come from registers. One run
       was made, because a second with the same configuration and SDC would stop
       in the same place.
   * - layout of the covariance estimator
     - Partly laid out. Its MAC and its window control pass. At ``NUM_MAC=1``
       the estimator with its 13 RAM macros synthesizes to 48,764 cells
       (``make pnr PNR_TOP=ayb_cov PNR_PARAMS="NUM_MAC=1"``). Its clock tree is
       balanced to the macros' clock pins, which lie up to several hundred
       microns apart, and after the tree was built 8,884 endpoints failed hold
       by up to 682 ps, nearly all of them flops loaded from input ports. Hold
       repair had added 21,899 buffers and the worst hold slack was still
       -665 ps (total -1,897 ns) when the run was stopped by hand in clock tree
       synthesis, because at that rate it would not have converged and its
       detailed routing would not have fitted in memory beside the other runs.
       One run was made. There was no setup violation.
   * - layout of the solver
     - Partly laid out. The solver has no size parameter, so its parts are laid
       out separately. Its control (``ayb_solver_ctrl``) and sequencer
       (``ayb_solver_seq``) pass. Its repeated complex multiply-subtract
       (``make pnr PNR_TOP=ayb_fp_cmsub``, 32,965 cells, four float multipliers
       and four float adders) was placed, its clock tree built and its hold
       repaired, and after global routing it had +363 ps of setup slack and
       +25 ps of hold slack at WC. Its detailed routing was stopped by the
       out-of-memory killer twice (at 9.7 GB and 7.8 GB) while other runs shared
       the machine, so it has not been routed. The lane around it
       (``ayb_solver_lane``) is 56,183 cells and the other parts are over the
       40,000-cell limit and have no size parameter: the configuration store
       (56,916 with its 4 macros), the load (57,212), Gram (94,705), pivot
       (47,100), reciprocal square root (40,962) and back-substitution (40,726)
       units. The write unit (17,855) has not been laid out for lack of time.
   * - gate-level test of the solver
     - ``make gate-test-ayb_solver`` has not been run. Its column buffers are
       one module of 425,156 cells after their rework (754,897 before), which
       the top-level build flattens, and the covariance estimator's flat build
       (564,916 cells) peaked at 9.5 GB with the earlier flow, above the 7 GB
       cap (``GATE_MEMORY_GB``). Whether the reworked unit fits was not tried.
       The gate-level runs below used the earlier column buffers in RTL. The
       parts of the solver run one at a time (``make gate-test-solver-parts``).
       The lane (all eight lanes from one netlist library), the pivot unit and
       the write unit pass ``adapt_sinr1`` (9,534 checks each). The run of the
       Gram unit was stopped in its C++ compile to free the cores for
       synthesis. The load and back-substitution units, the configuration
       store, the column buffers and the control have not been run. The sequencer is left out of that list, because each lane's copy
       has its own ``LANE`` value.
   * - gate-level tests from earlier netlists
     - The combiner with all 256 tap products and ingest pass from netlists of
       the present RTL, each unit's parts verilated once into shared libraries
       (peaks: Yosys 1.1 GB, libraries 0.9 GB, testbench 0.5 GB). The
       combiner ran again with the present testbench and RTL. Ingest ran with
       the testbench and the rest of the block as they stood before the
       registered ADAPTIVE clear was merged. The register file, weight bank, pre-steering and
       covariance estimator last passed with the earlier flow, from netlists and
       a testbench of an earlier revision. The RTL of pre-steering, the weight
       bank and the covariance estimator is unchanged since, but that of the
       register file has changed.

Weaknesses
----------

* The combiner alone is about 4.2 million cells before placement (3.9 million of
  them in its 256 tap products), so the block is laid out unit by unit, and most
  units only at a reduced size.
* The solver's column buffers are one module of 425,156 cells (``make synth
  SYNTH_TOP=ayb_solver_colbuf``), most of them in the 64:1 operand muxes that
  each of the eight lanes needs for its matrix updates and back substitution.
  That misses the aim of a third of the earlier 754,897 cells, because the
  schedule needs four 64:1 operand choices per lane.
* The whole-block figures of ``make synth`` in the README were measured with the
  earlier column buffers (754,897 cells, mapped by ABC's speed script in 65
  minutes). ``make synth`` has not been run on the reworked column buffers, so
  the solver and whole-block rows count the earlier design. All other parts
  were mapped from their present RTL.
* The layout figures of the register file and the solver were measured while
  the register file still gated APB access with the synchronized reset and
  passed the ADAPTIVE clear to the solver without a register. The register
  file's layout has not been run since.
* In that ``make synth`` run, the parts whose own RTL did not change in the
  merge of the registered ADAPTIVE clear (every part but the solver, the
  register file and the top) kept the netlists mapped just before it. That
  merge changed only the reset synchronizer, the register file, the solver's
  top and its control, which none of those parts instantiates.
* Four passing layouts (pre-steering at ``NUM_ELEM=1``, the ingest calibration
  multiplier, the covariance MAC and the combiner lane) ran with the
  configuration as it stood before hold repair moved to ``syn/pnr_hold.tcl``.
  They have not been run again with the present configuration.
* ``make gate-reset`` ran from netlists of the present RTL for the top and every
  unit but the solver. The netlist of the solver's column buffers was finished
  too late for that run, and their RTL has changed since, so the solver was last
  checked from netlists of an earlier revision. The combiner's tap
  products stay RTL in this check.
* The passing layout of the reduced combiner lane resumed at clock tree synthesis
  from the placement of its first attempt, after the hold repair margin was
  changed, and it used the configuration as it stood then. A clean rerun with
  the present configuration was started and stopped for lack of memory.
* Setting ADAPTIVE with unequal committed TTD values cannot be reached, because a
  commit with unequal values is always refused. The check stays in the register
  file and its branch is excluded from coverage with this reason.
* CI runs most top-level tests on two seeds (``random_config`` on four). It runs
  ``round_floor``, whose patterns are fixed, and the tests of meeting points
  (``meet_reset_hold`` and the ``adapt_meet_*`` tests) on one. Wider seed
  coverage comes only from ``make test-soak``, which is run by hand outside CI.
* For a clear of ADAPTIVE before a beam's last shadow write, the adaptive
  checker takes the order of the bank writes (the 64 weights, then the scale
  with the TTD, one write per cycle) from *Weight solver*, section Schedule,
  because the interface specification says only that the shadow may be partly
  written.
* When a beam leaves adaptive mode during a solve, the adaptive checker times the
  end of that solve from a later SOLVE_CYCLES read, because the specification
  leaves the shortened schedule open. The read itself is only checked against the
  values of the two sets of beams.
* Verilator 5.052 evaluates ``$past`` and ``|=>`` wrongly inside generate loops,
  so the bound checkers keep their properties out of generate blocks.
* Coverage is line and branch coverage from Verilator, which places no point on a
  continuous assignment without ``?:`` and collects no toggle or expression
  coverage.
* The formal proofs of the weight bank, the configuration store and the
  covariance hand-over prove control properties, not data contents.
* Each engine meeting point of the interface specification is driven at its
  exact cycle and on either side of it, but on seed 1 only, and the points at the
  end of a solve (SINGLE, abort, commit) only with beam 0 solving alone.
