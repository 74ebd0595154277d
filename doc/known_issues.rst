Known issues
============

This is the one list of failing checks, missed or unmeasured targets, features not
yet built and weaknesses found so far. Each line gives the reason. A check that
fails on a listed issue prints ``KNOWN`` with the issue's name and does not fail
``make test``.

Failing checks
--------------

No failing check is listed at present.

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
   * - layout of pre-steering
     - Not routed. Two runs of ``make pnr PNR_TOP=ayb_presteer
       PNR_PARAMS="NUM_ELEM=1"`` (17,737 cells) were stopped by the machine's
       out-of-memory killer in detailed routing, at 4.2 and 6.7 GB with other
       jobs running. The best figures are those after global routing, with
       estimated parasitics and the worst of both corners: setup +455 ps, hold
       +1.4 ps, and 3,226 DRC violations left after the router's first pass.
       This run predates the 25 ps hold margin of the configuration.
   * - layout of ingest
     - Not run. One element of ingest is about 46,000 cells (two calibration
       multipliers of about 14,000 and an alignment line of about 18,000), over
       the 40,000-cell limit even at ``NUM_ELEM=1``, so it is to be laid out as
       ``ayb_ingest_cal`` and ``ayb_ingest_align``.
   * - layout of the combiner
     - Not run. Each product term of a lane holds four 16x16 multipliers, as a
       calibration multiplier of about 14,000 cells does, so even four lanes at
       ``NUM_DOF=1`` are expected past the limit (not measured). The planned
       reduced layout is one lane,
       ``make pnr PNR_TOP=ayb_cmb_lane PNR_PARAMS="NUM_DOF=1"``, which leaves the
       combiner's own output registers and valid line out.
   * - layout of the weight bank
     - Not run. The whole bank synthesizes to 62,554 cells in ``make pnr``, so
       it is to be laid out at ``NUM_DOF=8``.
   * - layout of the covariance estimator
     - Not run. The planned reduced layout is ``NUM_MAC=1`` with all 13 RAM
       macros, the capture and rotating snapshot registers and one MAC.
   * - layout of the solver
     - Not run. The solver has no size parameter, so its lane
       (``ayb_solver_lane``, with its register-file macros) and its control
       (``ayb_solver_ctrl``) are to be laid out separately.
   * - gate-level streaming test
     - No unit's netlist has run inside the top-level testbench. That testbench
       runs in Verilator, which does not take the user-defined primitives of the
       ASAP7 cell models. ``make gate-reset`` runs in Icarus with its own short
       testbench and checks only that the control outputs are known after reset.

Weaknesses
----------

* The combiner alone is about 4.2 million cells before placement (3.9 million of
  them in its 256 tap products), so the block is laid out unit by unit, and most
  units only at a reduced size.
* The solver's column buffers are one module of about 755,000 cells, whose muxes
  took ABC's area script past 8 GB. That part alone is mapped by the flow's speed
  script.
* Setting ADAPTIVE with unequal committed TTD values cannot be reached, because a
  commit with unequal values is always refused. The check stays in the register
  file and its branch is excluded from coverage with this reason.
* Most top-level tests run on one seed.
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
