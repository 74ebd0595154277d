Code coverage
=============

We measure line and branch coverage of the RTL with Verilator's own coverage
(``--coverage-line``). Every test of the top-level testbench and the unit
testbenches of the covariance estimator, the floating-point operators and the
weight solver run on builds with coverage, their data files are merged with
``verilator_coverage``, and ``dv/coverage/report.py`` turns the merged file into
figures per unit. Only files under ``rtl/`` are counted. The testbenches, the
checkers and the model are not.

``make coverage`` passes when all of these hold:

* the total line coverage and the total branch coverage are 90% or more
* every cover point of the *Ayacucho-ABF verification plan* (section Cover points)
  is hit
* every run ends without error and leaves a coverage file, and the checker of the
  top-level runs passes
* every RTL file with a procedural block has points in the merged data
* every exclusion still matches its line and excludes at least one point

The figures per unit are printed but are not limits.

Measure
-------

Verilator places a point on every procedural block and on every arm of an
``if``, a ``case`` and a conditional operator. We count:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - figure
     - definition
   * - line
     - a source line that a point covers, hit when one of its points was
       reached at least once
   * - branch
     - one arm of an ``if``, ``else``, ``case`` item or conditional operator, hit
       when it was taken at least once

The points of all instances of a module, including the replicas of a generate
loop, are merged, so a line is hit when any instance reached it. A continuous
assignment without a conditional operator carries no point. The ASAP7 macro
branch of the RAM wrappers is not compiled for simulation, so it is not measured,
while the behavioural RAM models are. Toggle and expression coverage are not collected.

The report reads the merged data file directly. A line that it cannot parse, a
point type that it does not know or a source file that does not exist stops it
with an error.

Running
-------

Every simulation build carries ``--coverage-line`` (``COVERAGE_VFLAGS`` in the
top-level makefile), so ``make test`` already leaves the coverage data and
``make coverage`` builds nothing of its own. Assertions stay on and every model
check runs on every log, exactly as without coverage.

* ``make test-top`` removes the data of its last run, gives each run its own
  data file in ``$(BUILD)/tb/coverage`` through a ``+verilator+coverage+file+``
  argument, keeps the checker output in ``test-top.out`` and writes
  ``record.txt`` with the result and the test list.
* Each unit target (``test-cov``, ``test-fp``, ``test-solver``) writes
  ``coverage.dat`` in its own build folder and ``record.txt`` when it passes.
* ``make coverage`` reuses a target's runs only when its record exists, no file
  under ``rtl``, ``dv`` or ``sw`` is newer, and for the top level the record's
  test list is ``TB_TESTS``. Otherwise it runs the target first, so ``make
  coverage`` alone builds and runs every test.
* A failed target, a missing data file or a data file older than its simulator
  fails the report. The data files are merged into ``$(BUILD)/coverage/merged.dat``
  and the report prints the table below. ``uncovered.txt`` lists every line and
  branch arm that was not hit, with its source text.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line: the file and line
range, the category, a piece of text that the first line must still contain, and
the reason. A point is excluded when its line lies in the range. Two categories
are allowed:

* ``unreachable``, when no input sequence at the ports can execute the code, for
  example the default arm of a state register whose other codes are never
  assigned
* ``out-of-scope``, when the code is present but not part of what this measure
  covers

Code is never excluded only because no test reaches it. When the RTL moves, the
text check fails and the entry must be looked at again.

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - code
     - category
     - reason
   * - ``ayb_fp_rsqrt_seed`` default of the seed table
     - unreachable
     - the case lists all 128 values of the 7-bit index
   * - ``ayb_solver_colbuf`` defaults of the x and y operand selects
     - unreachable
     - the sequencer issues source codes 0 to 4 only and its select register is
       loaded every clock
   * - ``ayb_solver_ctrl`` default of ``ctl_state``
     - unreachable
     - the state register is reset and assigned named states only
   * - ``ayb_solver_write`` default of ``wr_state``
     - unreachable
     - the state register is reset and assigned named states only

Results
-------

We ran ``make coverage`` on the RTL of this landing, over the 48 top-level runs
and the three unit testbenches. It passed, with all 31 cover points hit.

.. list-table::
   :header-rows: 1
   :widths: 20 20 12 20 12

   * - unit
     - lines hit
     - lines (%)
     - branches hit
     - branches (%)
   * - combiner
     - 49 of 49
     - 100.0
     - 22 of 22
     - 100.0
   * - common
     - 16 of 16
     - 100.0
     - 10 of 10
     - 100.0
   * - cov
     - 205 of 205
     - 100.0
     - 82 of 82
     - 100.0
   * - ingest
     - 56 of 56
     - 100.0
     - 26 of 26
     - 100.0
   * - presteer
     - 19 of 19
     - 100.0
     - 7 of 7
     - 100.0
   * - regs
     - 91 of 91
     - 100.0
     - 61 of 61
     - 100.0
   * - solver
     - 1,675 of 1,677
     - 99.9
     - 838 of 843
     - 99.4
   * - wbank
     - 134 of 134
     - 100.0
     - 81 of 81
     - 100.0
   * - total
     - 2,245 of 2,247
     - 99.9
     - 1,127 of 1,132
     - 99.6

All 31 cover points of the verification plan were hit. ``ayb_top`` holds only
instances and carries no point.

The top-level runs alone reach 93.2% of the lines and 90.2% of the branches. What
only the unit testbenches reach is in the solver and the estimator: the abort and
flush paths (``abort_engine`` should reach them once it passes), the non-finite
and shift-range fault causes, deferred windows and most of the reciprocal square
root table. Run after ``make test``, the target built and ran nothing and took
3 seconds, and it gave the same figures as the table above.

Before the register and engine tests joined the list, the top-level runs and the
unit testbenches left the ENGINE_CTRL write in ``ayb_regs`` and the automatic
swap schedule in ``ayb_wbank_sched`` unreached, which put the weight bank at
89.6% of its lines. Both are now reached by the engine tests.

Uncovered code
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - code
     - what reaches it
     - test that would cover it
   * - ``ayb_solver_write``, ``ST_META`` with the beam no longer taking part
       (2 lines, 1 branch)
     - ADAPTIVE of a beam cleared in the cycle in which the solver writes that
       beam's last weight, so the beam drops out between ``ST_WRITE`` and
       ``ST_META``
     - solver unit testbench: clear ``reg_beam_adaptive`` of beam 1 in the cycle
       of its last weight write and expect no scale write and no done pulse for
       that beam
   * - ``ayb_solver_write``, ``ST_META`` waiting on ``wb_sol_hold`` (1 branch)
     - ``wb_sol_hold`` of the beam high in the cycle of its scale and TTD write.
       The hold scenario of the solver unit testbench holds beam 1 at random and
       missed that cycle
     - solver unit testbench: hold beam 1 for a few cycles starting with the
       cycle of its scale write, and expect the write after the hold
   * - ``ayb_solver_ctrl``, a window end while a solve is in flight (1 branch)
     - a window that ends before the previous solve has finished
     - none found. A window lasts at least 16,384 clocks after the previous
       read-out and the solve takes 13,219 clocks, so this may be unreachable.
       It stays counted until that is shown.
   * - ``ayb_solver_seq``, the scaler waiting in ``SC_ROWS`` and ``SC_COL``
       (2 branches)
     - a scaling turn that is not granted because the matrix update takes the
       lanes
     - none found. The schedule is data independent and every solve follows
       it, so this too may be unreachable. It stays counted until that is
       shown.
