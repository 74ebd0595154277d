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
branch of the RAM wrappers is compiled only in a testbench build with
``TB_MACROS=1``, which ``make coverage`` does not read, so it is not measured,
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
* ``make coverage`` reuses a target's runs only when its record exists, neither
  the top-level makefile nor any file under ``rtl``, ``sw`` or ``dv`` (outside
  ``dv/coverage`` and ``dv/mutants``) is newer, and for the top level the
  record's test list is ``TB_TESTS``. Otherwise it runs the target first, so ``make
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
   * - ``ayb_solver_ctrl`` default of ``ctl_state``
     - unreachable
     - the state register is reset and assigned named states only
   * - ``ayb_solver_write`` default of ``wr_state``
     - unreachable
     - the state register is reset and assigned named states only

Results
-------

We ran ``make coverage`` in this revision's run of ``.ci/run``, over all 149
top-level runs and the three unit testbenches. It passed, with all 32 cover
points hit, and the table below is from that run.

.. list-table::
   :header-rows: 1
   :widths: 20 20 12 20 12

   * - unit
     - lines hit
     - lines (%)
     - branches hit
     - branches (%)
   * - combiner
     - 50 of 50
     - 100.0
     - 22 of 22
     - 100.0
   * - common
     - 21 of 21
     - 100.0
     - 10 of 10
     - 100.0
   * - cov
     - 214 of 214
     - 100.0
     - 84 of 84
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
     - 109 of 109
     - 100.0
     - 67 of 67
     - 100.0
   * - solver
     - 1,902 of 1,902
     - 100.0
     - 917 of 920
     - 99.7
   * - wbank
     - 138 of 138
     - 100.0
     - 82 of 82
     - 100.0
   * - total
     - 2,509 of 2,509
     - 100.0
     - 1,215 of 1,218
     - 99.8

``ayb_top`` holds only instances and carries no point. Run after ``make test``,
the target builds and runs nothing and merges the data of those runs, which took
3 seconds.

Uncovered code
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - code
     - what reaches it
     - test that would cover it
   * - ``ayb_solver_ctrl``, a window end while a solve is in flight (1 branch)
     - a window that ends before the previous solve has finished
     - none found. A window lasts at least 16,384 clocks after the previous
       read-out and the solve takes at most 13,743 clocks, so this may be unreachable.
       It stays counted until that is shown.
   * - ``ayb_solver_seq``, the scaler waiting in ``SC_ROWS`` and ``SC_COL``
       (2 branches)
     - a scaling turn that is not granted because the matrix update takes the
       lanes
     - none found. The schedule is data independent and every solve follows
       it, so this too may be unreachable. It stays counted until that is
       shown.
