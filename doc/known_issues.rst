Known issues
============

This is the one list of failing checks, missed or unmeasured targets, features not
yet built and weaknesses found so far. Each line gives the reason. A check that
fails on a listed issue prints ``KNOWN`` with the issue's name and does not fail
``make test``.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - issue
     - reason
   * - last-pair-budget
     - The covariance estimator writes back the last snapshot pair 140 to 141
       clocks after the window-end beat, against the plan's budget of 128
       (``make test``, ``test-cov``). The last snapshot reaches the estimator six
       cycles after the beat, and the one-port RAM needs 64 reads and 64 writes
       with each write-back at least three clocks after its read, so about 136
       clocks is the floor of this architecture. The adaptation target still holds
       (13,232 of 14,400 clocks, ``test-top``).
   * - full-size synthesis
     - ``make synth`` has synthesized and timed ingest, pre-steering, the
       covariance estimator, the weight bank and the register file alone, each
       with positive slack at 360 MHz at the slow corner before placement (worst
       +327 ps in the weight bank). The combiner (about 1.6 million cells) and the
       solver have not been synthesized, and the whole design (estimated at 4.5
       million cells) has not been synthesized or timed on this machine.
   * - layout
     - ``make pnr`` does not exist yet. No layout, no hold analysis and no fast
       corner have been run, and the gate-level check from unknown state in Icarus
       has not been run.
   * - APB read path
     - A read of a weight-bank register goes from ``paddr`` through the register
       file's decode, the weight bank's mux and back to ``prdata`` in one cycle.
       Its slack at the top level has not been measured; the unit runs suggest
       about +150 ps before wires.

Weaknesses
----------

* The CI targets took 2,020 s (34 minutes) in all when timed one by one on 8
  cores shared with other jobs, over the half-hour aim, with 1,165 s of it in
  ``make mutants-ci`` (README, Build and test). Their CPU time was 3,111 s, and the
  estimate for 2 cores is 44 minutes. The full ``.ci/run`` has not been timed in
  one piece on an idle machine.
* The combiner alone is about 1.6 million cells before placement, so a layout of
  the whole block will have to run at reduced sizes or unit by unit.
* Only beam 0 is made adaptive in the register and reset tests. Both beams adapt
  in the adaptive tests.

* SOLVE_CYCLES differs by one clock between solves with the same participating
  beams (13,230 and 13,231 with both beams, 13,164 and 13,165 with beam 0 alone).
  The specification calls it a constant for a given set of beams, and the checker
  compares solves only within one run, so no test fails on it. The cause has not
  been found.
* Setting ADAPTIVE with unequal committed TTD values cannot be reached, because a
  commit with unequal values is always refused. The check stays in the register
  file and its branch is excluded from coverage with this reason.
* Most top-level tests run on one seed.
* The covariance unit test does not cover an abort during the read-out or during
  the last pass, nor a reset in mid-traffic at unit level.
* Verilator 5.052 evaluates ``$past`` and ``|=>`` wrongly inside generate loops,
  so the bound checkers keep their properties out of generate blocks.
* Coverage is line and branch coverage from Verilator, which places no point on a
  continuous assignment without ``?:`` and collects no toggle or expression
  coverage.
* The formal proofs of the weight bank, the configuration store and the
  covariance hand-over assume reset only at the start, and prove control
  properties, not data contents.
