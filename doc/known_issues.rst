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
   * - layout
     - ``make pnr`` does not exist yet. No layout, no hold analysis and no fast
       corner have been run.
   * - gate-level streaming test
     - No unit's netlist has run inside the top-level testbench. That testbench
       runs in Verilator, which does not take the user-defined primitives of the
       ASAP7 cell models. ``make gate-reset`` runs in Icarus with its own short
       testbench and checks only that the control outputs are known after reset.

Weaknesses
----------

* The CI run takes about 75 minutes on 8 cores, over the half-hour aim (lint, test
  and elab about 20 minutes, coverage about 20, formal 1, mutants about 30),
  because coverage and every top-level mutant row need their own Verilator build
  of the whole design (5 to 8 minutes each). Verilator inlines every test task into one coroutine, so the
  testbench's C++ is compiled at -O0.
* The combiner alone is about 4.2 million cells before placement (3.9 million of
  them in its 256 tap products), so a layout of the whole block will have to run
  at reduced sizes or unit by unit.
* The solver's column buffers are one module of about 755,000 cells, whose muxes
  took ABC's area script past 8 GB. That part alone is mapped by the flow's speed
  script.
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
* Verilator 5.052 evaluates ``$past`` and ``|=>`` wrongly inside generate loops,
  so the bound checkers keep their properties out of generate blocks.
* Coverage is line and branch coverage from Verilator, which places no point on a
  continuous assignment without ``?:`` and collects no toggle or expression
  coverage.
* The formal proofs of the weight bank, the configuration store and the
  covariance hand-over prove control properties, not data contents.
