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
       netlist (7.4 million cells, 290,279 flops, 33 macros). The tap product of
       the combiner enters that run as a timing model, because its 256 flat copies
       do not fit the timer's memory beside the rest. Paths from the reset
       synchronizer are not timed before placement, because its net is unbuffered
       until layout. Every unit has positive setup slack at the slow corner before
       placement (worst +262 ps, weight bank from ``penable``), and no input port
       reaches an output port without a register. This stays open until the
       layout confirms the figures, because they carry no wires, no clock tree and
       no reset tree.
   * - layout of ingest
     - Partly laid out. One element of ingest is about 46,000 cells (two
       calibration multipliers of about 14,000 and an alignment line of about
       18,000), over the 40,000-cell limit even at ``NUM_ELEM=1``. The
       calibration multiplier passes (``make pnr PNR_TOP=ayb_ingest_cal``).
       ``make pnr PNR_TOP=ayb_ingest_align`` (18,172 cells) stopped in clock
       tree synthesis. 3,558 endpoints failed hold by up to 217 ps, the worst
       at the removal check of ``rst_n`` on the line's flops, and hold repair
       reached the flow's buffer limit after 4,113 buffers with a worst hold
       slack of +1.5 ps, short of the 25 ps margin. There was no setup
       violation. One run was made.
   * - layout of the combiner
     - Reduced to one lane with one weight. Each product term of a lane holds
       four 16x16 multipliers, so even four lanes at ``NUM_DOF=1`` are expected
       past the limit (not measured). One lane,
       ``make pnr PNR_TOP=ayb_cmb_lane PNR_PARAMS="NUM_DOF=1"``, passes. It is
       flattened in synthesis, and because every tree level then adds a zero
       leaf, the layout holds the tree's pipeline registers but not its adders
       (15,367 cells, against 79,114 with the levels kept as modules). The
       tree's adders and the combiner's own output registers and valid line
       have not been laid out.
   * - layout of the weight bank
     - Not routed. ``make pnr PNR_TOP=ayb_wbank PNR_PARAMS="NUM_DOF=8"`` (13,324
       cells, the whole bank being 62,554) stopped in clock tree synthesis. After
       the tree was built, 3,116 endpoints failed hold by up to 301 ps. Those
       named in the repair log are flops loaded straight from input ports (for
       example ``wb_bvalid_s2`` from ``ing_beat_valid_s1``, and the TTD words
       from the solver's write data) and the removal check of ``rst_n``. The
       ports' 20 ps minimum delay is taken from the ideal clock, while the flops
       see the tree's insertion delay. Hold repair added 3,581 buffers, reached the flow's
       buffer limit and left a worst hold slack of -198 ps at
       ``g_beam[0].u_sched/wb_bvalid_s2``. There was no setup violation. One run
       was made. A second one with the same configuration and SDC would stop in
       the same place, so passing needs a decision on the port hold budget of a
       unit.
   * - layout of the covariance estimator
     - Reduced further than planned. At ``NUM_MAC=1`` the estimator synthesizes
       to 48,764 cells (32,668 of them its capture and rotating snapshot
       registers), over the 40,000-cell limit, so only its MAC is laid out
       (``make pnr PNR_TOP=ayb_cov_mac``, which passes). The 13 RAM macros, the
       snapshot registers and the window control have not been laid out.
   * - layout of the solver
     - Not routed. The solver has no size parameter, so its lane and its
       control are laid out separately.

       * ``make pnr PNR_TOP=ayb_solver_ctrl`` (1,354 cells) stopped in clock
         tree synthesis. 429 endpoints failed hold by up to 185 ps, led by
         flops loaded straight from input ports (``ctl_run_q`` from
         ``reg_run``, ``ctl_shared_nf`` from ``main_nf`` and
         ``buf_shared_nf``), for the reason given for the weight bank. Hold
         repair reached the flow's buffer limit after 397 buffers with a worst
         hold slack of -108 ps at ``ctl_shared_nf``. There was no setup
         violation. One run was made.
       * The lane (``ayb_solver_lane``, with its register-file macros)
         synthesizes to 56,183 cells, over the 40,000-cell limit, because its
         right-hand-side store has no macro of its shape and is built from
         flops (22,724 cells). The next reduction is its complex
         multiply-subtract (``ayb_fp_cmsub``, about 31,000 cells from the sum
         of its multipliers and adders), which has not been laid out.
   * - gate-level tests of ingest and the solver
     - ``make gate-test-ayb_ingest`` and ``make gate-test-ayb_solver`` have not
       passed, because their builds do not fit the shared 24 GB machine. The
       covariance estimator (564,916 cells) was the largest unit that ran, and
       its Verilator build peaked at 9.5 GB. For ingest (737,373 cells) the Yosys
       flattening step took 7.7 GB, and Verilator ran out of memory at the
       10 GB cap (``GATE_MEMORY_GB``) after 82 seconds. The solver, whose
       column buffers alone are 754,897 cells, has not been built. The other five units pass their
       gate-level tests.

Weaknesses
----------

* The combiner alone is about 4.2 million cells before placement (3.9 million of
  them in its 256 tap products), so the block is laid out unit by unit, and most
  units only at a reduced size.
* The solver's column buffers are one module of about 755,000 cells, whose muxes
  took ABC's area script past 8 GB. That part alone is mapped by the flow's speed
  script.
* The register file gates its APB access with the synchronized reset, so the
  reset net is also a data input there. Paths from the reset synchronizer are not
  timed before placement, and no layout of the whole register path with its
  reset tree has been timed yet.
* The passing layout of the reduced combiner lane resumed at clock tree synthesis
  from the placement of its first attempt, after the hold repair margin was
  changed. A clean rerun from synthesis has not been done.
* Setting ADAPTIVE with unequal committed TTD values cannot be reached, because a
  commit with unequal values is always refused. The check stays in the register
  file and its branch is excluded from coverage with this reason.
* CI runs each top-level test on two seeds (``random_config`` on four) and
  ``round_floor``, whose patterns are fixed, on one. Wider seed coverage comes
  only from ``make test-soak``, which is run by hand outside CI.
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
