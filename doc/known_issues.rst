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
     - ``make synth`` has synthesized and timed ingest, pre-steering, the
       covariance estimator, the weight bank and the register file alone, each
       with positive slack at 360 MHz at the slow corner before placement (worst
       +542 ps in the weight bank). The combiner (about 1.6 million cells) and the
       solver have not been synthesized, and the whole design (estimated at 4.5
       million cells) has not been synthesized or timed on this machine.
   * - layout
     - ``make pnr`` does not exist yet. No layout, no hold analysis and no fast
       corner have been run, and the gate-level check from unknown state in Icarus
       has not been run.

Weaknesses
----------

* The CI run takes about 75 minutes on 8 cores, over the half-hour aim (lint, test
  and elab about 20 minutes, coverage about 20, formal 1, mutants about 30),
  because coverage and every top-level mutant row need their own Verilator build
  of the whole design (5 to 8 minutes each).
* The combiner alone is about 1.6 million cells before placement, so a layout of
  the whole block will have to run at reduced sizes or unit by unit.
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
