Mutation test
=============

We measure how well the tests find real bugs by planting one-line faults in the
RTL and checking that a test fails on each. The faults are listed in
``dv/mutants/mutants.tsv``. Every row is a deliberate test bug. It is applied only
to a copy of the RTL under ``build/mutants`` and never reaches the product.

The table
---------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - column
     - content
   * - ``id``
     - row name, M01 upwards
   * - ``unit``
     - the unit of the file (the float operators count as unit ``fp``)
   * - ``class``
     - ``control`` or ``datapath``
   * - ``file``, ``line``
     - where the fault goes when the table was drawn
   * - ``operator``
     - the kind of fault, from the list below
   * - ``old``, ``new``
     - the line without its indent, before and after the fault
   * - ``test``
     - the make target and variables of the smallest test that should fail
   * - ``note``
     - empty, or the reason a surviving row is equivalent or waived

Drawing rows
------------

``scripts/mutants.py draw`` lists every line of the unit RTL (each
``rtl/*/ayb_*.v`` outside ``rtl/top`` and ``rtl/common``) that starts a logic
statement: a continuous or procedural assignment, a wire with an initial
expression, an ``if`` condition or a case item. Reset branches, generate
conditions and assignments of a bare constant are left out, because a fault there
is mostly not observable. A line is control when it is a condition or a case item,
when it counts (``x <= x + c``), when it drives a one-bit signal or when the name
it drives contains a control word (valid, enable, ready, busy, state, count,
select, tag, swap and similar). Every other line is datapath.

Each class is shuffled with ``shuf --random-source``, reading a fixed byte stream
that the script derives from a constant seed, so the same RTL always gives the
same draw. The first 15 lines of each class are taken. The fault of a row is
picked, again with ``shuf``, among the operators that apply to its line:

* invert a condition;
* swap ``&&`` and ``||`` or ``&`` and ``|``;
* swap ``+`` and ``-``;
* change a relation (``<`` and ``<=``, ``>`` and ``>=``, ``==`` and ``!=``);
* swap the branches of a ``?:``;
* flip the low bit of a binary or hex constant;
* drop an inversion (``!`` or ``~``);
* drop the last term of an ``&&``, ``||``, ``&``, ``|`` or ``+`` chain;
* add one to a decimal constant (subtract one when it is already at the top of its
  width).

``draw --unit U --control C --datapath D`` draws C control and D datapath rows
from the lines of unit U alone. The byte stream of such a draw is derived from
the seed and the unit name, so each unit has its own stream and its draw does
not depend on the lines of the other units.

Operators act only on the right-hand side or the condition, and never inside a
bit select or a replication count, so that a mutant keeps its widths and builds.

The table is committed before any run of a new draw. The first draw was written
before its first run and committed together with the first results. A row leaves it only when its mutant does
not build or its line is gone. A later draw adds rows and never changes the ones
already there. It skips lines already in the table, and because the RTL will have
moved on by then, it will not repeat the first draw line for line.

Running rows
------------

The runner first copies the work tree to ``build/mutants/snapshot``, so that the
baseline and every row see the same RTL and tests even while others keep working.
For each row it copies the snapshot's ``rtl/`` to ``build/mutants/<id>/rtl``,
links the rest of the snapshot beside it and applies the fault. It looks for the old text
on the recorded line first and otherwise anywhere in the file. When the text is
not found exactly once, the row is reported as ``line-gone``. When a line has only moved
and its text stands more than once in the file, the recorded line number is
moved with it, so the row keeps its fault. The named test then
runs with make in that tree, so it builds from the mutated copy without any
change to the test makefiles. Each row builds in its own folder with two compile
jobs, and one row runs on each core (``nproc``). Every build compiles through one
ccache folder in the build folder, so a row recompiles only the C++ files that
its fault changes. A fault that changes a model header changes every file. One more
tree per make target, with the RTL unchanged, runs every named test of that
target as a baseline. A proof named by an ``equivalent`` row runs at the start,
beside the rows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - result
     - meaning
   * - ``killed``
     - the test failed on an assertion, a checker, a model mismatch, a testbench
       error or the testbench's own cycle watchdog
   * - ``survived``
     - the test passed
   * - ``equivalent``
     - the test passed and the eqy proof named in the note passed
   * - ``build-error``
     - no simulator was built; the row is not a kill and leaves the table
   * - ``time-out``
     - the wall-clock limit (40 minutes per row) or a script's own run limit was
       reached; not a kill, and the row fails. A hang is caught by the
       testbench's own cycle watchdog, which counts as a kill
   * - ``not-judged``
     - the test also fails on the unchanged RTL, so the failure proves nothing
   * - ``line-gone``
     - the old text is no longer in the file

``make mutants`` runs every row. ``make mutants-ci`` runs the rows of the units
in ``MUTANTS_CI_UNITS`` (at the top of ``dv/mutants/mutants.mk``), which lists
the units whose own tests pass in this landing. Both targets write
``build/mutants/results.tsv`` and fail when any selected row is neither killed
nor explained. A row is explained when it is ``equivalent``, or when it survives
with a note that starts with ``waived:``. At most two rows may be waived.

``--table`` runs another table of the same format, in its own folder under
``build/mutants``. A row whose note reads ``fires <assertion>`` counts as killed
only when that assertion is reported as failed, and as ``other-kill`` when the
test fails some other way.

With ``--error-limit N`` the simulations of a row stop at the Nth assertion
failure instead of the first. The runner passes ``+verilator+error+limit+N``
through ``SOLVER_RUN_ARGS`` of ``make test-solver`` or ``TB_RUN_ARGS`` of ``make
test-top``, and a row of any other test is ``not-run``. A named row then counts
as killed when its assertion is among those that failed in the first cycle in
which any assertion failed, and as ``undecided`` when its simulation ends within
that cycle. ``make mutants-checkers`` runs the checker faults of
``dv/mutants/checker_faults.tsv`` this way, with a limit of 500 (see
*Verification plan*, section Column buffer schedule checks). Those rows are not
part of the mutant table.

Equivalent rows
---------------

Two rows survive because the float format reads every word with a zero exponent
as a signed zero. Each of them leaves ``32'd1`` in place of ``32'd0`` in the
imaginary half of a word whose real half is the only live part. That half only
reaches operands of the float adder and multiplier. The proof
``dv/mutants/zero_operand.eqy`` ties one operand of each adder and multiplier
input to a zero exponent with fraction 0 (gold) and fraction 1 (gate) and shows
that every output is the same. The same proof with the tied exponent set to 1
fails, as it must.

Reported faults
---------------

A fault found outside the draw, after it had passed every test of CI, gets a
row in ``dv/mutants/reported_faults.tsv``. That table has the same format and
its rows are deliberate test bugs as well. Each names the test added for it.
``make mutants-ci`` and ``make mutants`` run it after the drawn rows, in
``build/mutants/reported_faults``, and fail when one of its rows is neither
killed nor explained. Its rows do not count toward the drawn ones.

.. list-table::
   :header-rows: 1
   :widths: 7 30 63

   * - row
     - fault
     - test and result
   * - R01
     - solver control, RUN arming: ``if (!ctl_run_q)`` becomes
       ``if (!(!ctl_run_q))``, so the engine is armed again in the second
       cycle after an abort taken with RUN kept set
     - ``adapt_abort_commit``. The engine must stay idle after such an abort, so
       a commit accepted 3 or more cycles after it must take effect 257 cycles
       after its request. With the fault COMMIT_BUSY stays set and the next
       commit is refused (seeds 1 and 2, 706 of 5,485 checks failed in each,
       with ``make test-top TB_TESTS="adapt_abort_commit:1 adapt_abort_commit:2"``
       on a copy with the fault)

Results
-------

We ran every row with the runner behind ``make mutants`` on the RTL of this
landing, unit-testbench rows first, and ran the equivalence proof once with eqy
(it passed in about 5 minutes). The baseline passed every named test. The five
top-level rows were run again, with their own baseline, after the adaptive tests
joined the top-level testbench and the register tests added ``regs_strobe``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - result
     - rows
   * - killed
     - 27
   * - equivalent
     - 3 (M01, M21, M24)
   * - survived, not judged, build error, time-out, line gone
     - 0

M11 names ``adapt_time``, which was not yet in the top-level testbench in the
first run, so it failed on the unchanged RTL too. In the second run it was killed.
M23 drops the strobe mask from the data term of the bank's scale write, so a host
write to SHADOW_SCALE with a partial PSTRB also sets the bits of the other byte.
It survived ``regs_basic``. The register test ``regs_strobe`` writes every strobe
pattern to SHADOW_SCALE and kills it, so the row now names that test.

A later run of ``make mutants-ci``, with four rows at a time and the compiler
cache, again killed 27 rows and proved the same 3 equivalent. A top-level row
took 104 to 490 seconds and a unit row 7 to 146 seconds, on 8 cores that other
jobs shared.

Since these runs the register file's APB response has moved into flops, and the
line of M22 (the combinational PRDATA assignment) is gone, so M22 has left the
table. The rows M04 and M05 moved with the configuration store's registered read
data, and M14 and M23 with the weight bank's size parameter, and their line
numbers follow. ``scripts/mutants.py draw --per-class 1`` then added one row of
each class from the same random source, M31 and M32. Both are killed by their
own tests in a run of ``python3 scripts/mutants.py run M31 M32`` (below). The table holds
31 rows. The last ``make mutants-ci``, run by ``.ci/run`` in a clean clone, killed
28 of the 31 rows and proved the same 3 equivalent, with no row left unexplained.

The solver's column buffers have since been rebuilt so that every entry has one
lane as writer. The line of M01 (the diagonal operand with its zero imaginary
half) is gone with them, so M01 has left the table, which now holds 30 rows, 15
of each class. The 16 solver rows were run again on that revision with
``python3 scripts/mutants.py run`` in three parts side by side, one row at a time
and one compile job each. The baselines passed, 14 rows were killed, and M21 and
M24 were proved equivalent again by ``zero_operand.eqy``. M20, which moves the
Gram entries of a lane, is now stopped by the column buffers' bound checker,
because a lane may read only its own Gram entries.

The last ``make mutants-ci``, run by ``.ci/run`` in a clean clone after the
solver control's change of its idle report and the new column buffer
assertions, killed 28 of the 30 rows and proved M21 and M24 equivalent, with no
row left unexplained. The new assertions stop M03 (``a_command_when_quiet``)
and M07 (``a_a_nxt_read_not_pivot``) in the solver unit testbench.

The run of ``.ci/run`` before the write unit's change, in a clean clone, gave
the same result: 28 of 30 rows killed, M21 and M24 proved equivalent, none left
unexplained.

The solver's write unit has since registered its port to the weight bank, and
the hold no longer gates the state machine's writes. The line of M02 (that gate
in the scale write) is gone with it, so M02 has left the table, which now holds
29 rows, 14 of them control. M28 moved with the write unit's declarations. Its
row keeps the line number of the draw, and the script finds its text at line
124. A run of ``python3 scripts/mutants.py run M02 M28`` on
that revision reported M02 as line-gone and killed M28 with ``make test-solver``
in 88 s, with the baseline passing.

The combiner, pre-steering and the register file had no row until
``draw --unit`` added ten, M33 to M42, with these counts:

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 42

   * - unit
     - control
     - datapath
     - rows
   * - combiner
     - 2
     - 2
     - M33 to M36
   * - presteer
     - 2
     - 1
     - M37 to M39, every candidate line of the unit
   * - regs
     - 1
     - 2
     - M40 to M42

The table now holds 39 rows, 19 of them control. The new rows were committed first
and then run with ``python3 scripts/mutants.py run --jobs 2 --build-jobs 2 M33
M34 M35 M36 M37 M38 M39 M40 M41 M42``. The baseline passed ``round_floor``,
``random_config`` and ``regs_basic`` on seed 1, and all ten rows were killed by
their named tests. M33 and M34 name ``round_floor`` in place of the draw's
default ``random_config``, because they change the rounding ties and the lower
range edge that it drives. A row took 97 to 589 seconds on a machine shared with
layout runs. M33, which takes the sticky bit from the whole accumulator, rounds
up the ties of ``round_floor`` whose floor is even. M34 saturates every negative
output, so the beam overflow bits of INT_STATUS are set where the model expects
none. M41 swaps the local and the forwarded read data and fires
``a_fetch_data``, the formal mirror checker's assertion on forwarded read data.
The combiner and pre-steering rows now run in ``make mutants-ci`` as well.

The constraint check added lines to the solver control and the write unit, so
the statements of M03, M09 and M28 moved. Their rows now record the lines where
the same statements stand (323, 157 and 167), with the old and new text
unchanged. M03 needs its line, because its text now stands twice in the control.

This revision's ``.ci/run``, in a clean clone, ran all 39 rows in
``make mutants-ci`` in 320 s: 37 were killed by their named tests, M21 and M24
were proved equivalent again by ``zero_operand.eqy``, and none was left
unexplained.

The result column below quotes the first failure of the run in which each row
was first killed. M03, M07 and M20 now stop first on the assertions named above.

.. list-table::
   :header-rows: 1
   :widths: 7 9 10 18 28 28

   * - row
     - unit
     - class
     - operator
     - test
     - result
   * - M02
     - solver
     - control
     - drop inversion
     - ``make test-solver``
     - killed in the earlier runs; left the table when its line was removed
   * - M03
     - solver
     - control
     - off by one
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) beam 1 bit-exact weights: exponent 1 vs 1, 64 weights differ
   * - M04
     - solver
     - control
     - swap branches
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) status: status 00200004, model 00000000
   * - M05
     - solver
     - control
     - invert condition
     - ``make test-solver``
     - killed: ERROR: host write to 1030 refused
   * - M06
     - solver
     - control
     - relation
     - ``make test-solver``
     - killed: ERROR: host write to 1400 refused
   * - M07
     - solver
     - control
     - off by one
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) status: status 00113809, model 00000000
   * - M08
     - fp
     - control
     - invert condition
     - ``make test-fp``
     - killed: from_fixed: 663 passed, 5348 failed (tie 749, overflow 1565, underflow 653, zero in 2)
   * - M09
     - solver
     - control
     - invert condition
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) status: status 00220006, model 00000000
   * - M10
     - cov
     - control
     - drop term
     - ``make test-cov``
     - killed: [479] %Error: ayb_cov_chk.sv:30: Assertion failed in ayb_cov_tb.u_dut.u_cov_chk.a_snap_beat_valid: ...
   * - M11
     - wbank
     - control
     - drop inversion
     - ``make test-top TB_TESTS=adapt_time:1``
     - killed: a_auto_pending_once of the bound checker fired
   * - M12
     - solver
     - control
     - relation
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) beam 1 bit-exact weights: exponent 1 vs 1, 64 weights differ
   * - M13
     - solver
     - control
     - flip constant bit
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) beam 1 bit-exact weights: exponent 1 vs 1, 64 weights differ
   * - M14
     - wbank
     - control
     - drop term
     - ``make test-top TB_TESTS=swap_manual:1``
     - killed: MISMATCH write 0x1100 = 0xf8cf1c06 strb f prot 1 in cycle 72: expected pslverr 0, seen 1
   * - M15
     - solver
     - control
     - relation
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) beam 1 bit-exact weights: exponent 0 vs 1, 64 weights differ
   * - M16
     - ingest
     - datapath
     - flip constant bit
     - ``make test-top TB_TESTS=random_config:1``
     - killed: MISMATCH beam 0 beat from cycle 910 (positions 954, 955, index 954, tags [1, 1]) seen in cycle 928: ...
   * - M17
     - fp
     - datapath
     - flip constant bit
     - ``make test-fp``
     - killed: to_fixed16: 767 passed, 5244 failed (tie 1902, saturate 1579, zero in 148, nonfinite in 154)
   * - M18
     - fp
     - datapath
     - flip constant bit
     - ``make test-fp``
     - killed: add: 240 passed, 5771 failed (tie 474, overflow 39, underflow 106, zero in 223, nonfinite in 240, cancel 221)
   * - M19
     - solver
     - datapath
     - swap branches
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) beam 0 bit-exact weights: exponent -1 vs 1, 0 weights differ
   * - M20
     - solver
     - datapath
     - add sub
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) status: status 00200004, model 00000000
   * - M21
     - solver
     - datapath
     - off by one
     - ``make test-solver``
     - equivalent: test passed, zero_operand.eqy proved
   * - M22
     - regs
     - datapath
     - swap branches
     - ``make test-top TB_TESTS=regs_basic:1``
     - killed in the earlier runs; left the table when its line was removed
   * - M23
     - wbank
     - datapath
     - drop term
     - ``make test-top TB_TESTS=regs_strobe:1``
     - killed: FAIL regs_strobe seed 1, 21 checks failed
   * - M24
     - solver
     - datapath
     - off by one
     - ``make test-solver``
     - equivalent: test passed, zero_operand.eqy proved
   * - M25
     - fp
     - datapath
     - relation
     - ``make test-fp``
     - killed: add: 246 passed, 5765 failed (tie 474, overflow 39, underflow 106, zero in 223, nonfinite in 240, cancel 221)
   * - M26
     - cov
     - datapath
     - add sub
     - ``make test-cov``
     - killed: FAIL read-out 0 row 56: entries [1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, ...
   * - M27
     - fp
     - datapath
     - flip constant bit
     - ``make test-fp``
     - killed: add: 5906 passed, 105 failed (tie 474, overflow 39, underflow 106, zero in 223, nonfinite in 240, cancel 221)
   * - M28
     - solver
     - datapath
     - swap branches
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) beam 0 bit-exact weights: exponent -4 vs 1, 0 weights differ
   * - M29
     - cov
     - datapath
     - add sub
     - ``make test-cov``
     - killed: FAIL read-out 0 row 56: entries [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, ...
   * - M30
     - fp
     - datapath
     - flip constant bit
     - ``make test-fp``
     - killed: add: 5893 passed, 118 failed (tie 474, overflow 39, underflow 106, zero in 223, nonfinite in 240, cancel 221)
   * - M31
     - fp
     - control
     - drop inversion
     - ``make test-fp``
     - killed: add: 5810 passed, 201 failed
   * - M32
     - solver
     - datapath
     - swap branches
     - ``make test-solver``
     - killed: FAIL: case 0 (two interferers, K 1 and 4) status: status 00200004, model 00000000
   * - M33
     - combiner
     - control
     - drop term
     - ``make test-top TB_TESTS=round_floor:1``
     - killed: MISMATCH beam 0 beat from cycle 42 (positions 2, 3, index 2, tags [1, 1]) seen in cycle 60: expected tdata 80000000fe007ffe ..., seen tdata 80000000fe007fff ...
   * - M34
     - combiner
     - control
     - and or
     - ``make test-top TB_TESTS=round_floor:1``
     - killed: MISMATCH read 0x0010 in cycle 191: expected pslverr 0 data 0x00000030 ..., seen pslverr 0 data 0x0000003c
   * - M35
     - combiner
     - datapath
     - add sub
     - ``make test-top TB_TESTS=random_config:1``
     - killed: MISMATCH beam 0 beat from cycle 518 (positions 18, 19, index 18, tags [1, 1]) seen in cycle 536: expected tdata 00f5144e120ffce9 ..., seen tdata 000400510048fff4 ...
   * - M36
     - combiner
     - datapath
     - add sub
     - ``make test-top TB_TESTS=random_config:1``
     - killed: MISMATCH beam 0 beat from cycle 518 ...: expected tdata 00f5144e120ffce9 ..., seen tdata 1b74144ef7edfce9 ...
   * - M37
     - presteer
     - control
     - flip constant bit
     - ``make test-top TB_TESTS=random_config:1``
     - killed: MISMATCH beam 0 beat from cycle 518 ...: expected tdata 00f5144e120ffce9 ..., seen tdata 09feeb30d21022a2 ...
   * - M38
     - presteer
     - control
     - invert condition
     - ``make test-top TB_TESTS=random_config:1``
     - killed: MISMATCH beam 0 beat from cycle 518 ...: expected tdata 00f5144e120ffce9 ..., seen tdata 007a00e304990405 ...
   * - M39
     - presteer
     - datapath
     - swap branches
     - ``make test-top TB_TESTS=random_config:1``
     - killed: MISMATCH beam 0 beat from cycle 518 ...: expected tdata 00f5144e120ffce9 ..., seen tdata f16c01b30a40f790 ...
   * - M40
     - regs
     - control
     - drop term
     - ``make test-top TB_TESTS=regs_basic:1``
     - killed: MISMATCH read 0x2000 in cycle 292: expected pslverr 0 data 0x00000000 ..., seen pslverr 1 data 0x00000000
   * - M41
     - regs
     - datapath
     - swap branches
     - ``make test-top TB_TESTS=regs_basic:1``
     - killed: [551433] %Error: ayb_formal_mirror_chk.sv:606: Assertion failed in ayb_tb.u_dut.u_regs.u_formal_mirror.a_fetch_data
   * - M42
     - regs
     - datapath
     - and or
     - ``make test-top TB_TESTS=regs_basic:1``
     - killed: MISMATCH read 0x0100 in cycle 58: expected pslverr 0 data 0x00004000 ..., seen pslverr 1 data 0x00000000
