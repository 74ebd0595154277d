Known issues
============

This is the one list of failing checks, missed or unmeasured targets, features not
yet built and weaknesses found so far. Each line gives the reason. A check that
fails on a listed issue prints ``KNOWN`` with the issue's name and does not fail
``make test``.

Failing checks
--------------

No check fails in this revision.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - issue
     - reason
   * - full-size synthesis
     - ``make synth`` synthesizes the whole block in parts and times the stitched
       netlist (7.05 million cells, 292,008 flops, 33 macros). The repeated
       parts (tap product, ingest calibration and alignment line, covariance
       MAC, solver lane) enter that run as timing models, because their flat
       copies do not fit the timer's 7 GB beside the rest. Every unit has
       positive setup slack at the slow corner before placement (worst
       +631 ps, weight bank from ``paddr``), and no input port reaches an
       output port without a register. This stays open until the layout
       confirms the figures, because they carry no wires, no clock tree and no
       reset tree.
   * - layout of the combiner
     - Laid out in parts. One lane at ``NUM_DOF=1``, the first adder tree level
       at a quarter of its size (``COUNT=32 IN_W=33``, 7,604 cells), the last
       level (``COUNT=4 IN_W=38``) and the output rounding pass. The lane layout
       is flattened, so it holds the tree's registers but not its adders. The
       first tree level at full size (``make pnr PNR_TOP=ayb_cmb_add_level
       PNR_PARAMS="COUNT=128 IN_W=33"``, 30,404 cells) misses after two
       attempts. Every one of its 2,176 flops is loaded straight from an input
       port, and its 6,401 ports need a die at 8% utilization. In the first
       attempt, with port delays from the ideal edge, hold repair stopped at
       the buffer count limit (RSZ-0060) with 42,175 buffers and -298 ps. In
       the second, with port delays from the reference pin, repair met hold
       after the clock tree with 17,280 buffers (worst -119 ps before it), and
       global routing finished with no overflow, no hold violation and
       +1,015 ps of setup slack at WC on global-route parasitics. That is its
       best figure. Its detailed routing was killed by the out-of-memory
       killer at 7.2 GB with two small layouts routing beside it, and again at
       13.2 GB when it was resumed from global routing with one small layout
       beside it, 6 minutes into its first iteration at 10%. The level needs
       more memory for detailed routing than the machine's 24 GB leave beside
       other work.
   * - layout of the solver
     - Partly laid out. The solver has no size parameter, so its parts are laid
       out separately. Its control, sequencer and pivot unit pass in this
       revision, the pivot from multiplier and adder blocks (2,795 cells of its
       own, with the reciprocal square root's seed and steps flat). The float
       multiplier, adder and fixed-to-float converter pass as blocks with their
       abstracts written (``make pnr PNR_TOP=<block> PNR_BLOCK=1``), and the
       complex multiply-subtract passes from four multiplier and four adder
       blocks. A parent places the float blocks with a 5 um halo, because with
       2 um the macro placer left channels of rows about 1.4 um wide that
       detailed placement could not legalize. Back substitution from its
       multiplier blocks (17,658 cells, 10,468 ports) failed its first attempt
       in pin placement at 40% utilization. Its second, at 13% (a 271 um die),
       placed every pin and was still in detailed routing when an earlier
       revision's results were taken, so it ended without a result and is not
       counted as an attempt. Global routing left no overflow, +664 ps of setup slack at WC and
       hold at the 25 ps margin.
       The write unit with its constraint check (38,943 cells) passes whole.
       The lane at ``TAG_W=13`` passes from its 8 float blocks and 2 RAM
       macros (25,046 cells of its own).
       The load from its multiplier, adder and converter blocks (11,967 cells of
       its own) and the reciprocal square root from blocks (2,057 cells of its
       own) have not been laid out, because three layouts were running and the
       lane's detailed routing took 16.3 GB, which left no memory for another
       parent. A check of the load
       from its blocks went through detailed placement at the 40% default (a
       214 um die, 7,810 pins on 8,840 slots), and one of the reciprocal square
       root from its six multiplier and two adder blocks through pin placement. The pivot's detailed routing
       took 1 hour 40 minutes with two threads at 9.4 GB, and the
       multiply-subtract's 6.9 GB, so only one such parent fitted beside the
       estimator's run. The
       configuration store (57,159 cells, +517 ps), the Gram unit (51,097 cells
       of its own, +679 ps) and the column buffers (425,156 cells, +1,133 ps)
       stay above 40,000 cells of their own and stand with their slack at the
       slow corner before placement (``make synth SYNTH_TOP=<part>``). A
       parent's timing sees its blocks only through the abstracts' Liberty
       models.
   * - gate-level test of the whole solver
     - ``make gate-test-ayb_solver`` has not been run. Its netlist joins the
       column buffers (425,156 cells), the eight lanes and the solver's own
       part (326,711 cells), and flattening the column buffers alone took
       3.8 GB, above the 5 GB that a gate-level build may use beside a layout
       once the rest is added. Every solver part passes ``adapt_sinr1`` alone,
       from a netlist of its present RTL with the rest of the solver in RTL
       (``make gate-test-solver-parts``), the eight sequencers (one netlist per
       ``LANE``) and the solver's own logic (its shell) included. The write
       unit and the control pass with 17,518 checks each in this revision, and
       the other parts passed with 9,578 checks each before it. The column
       buffers' build took 3.8 GB and 26 minutes.
   * - gate-level reset check of the whole solver
     - ``make gate-reset-ayb_solver`` has no result. A run with a 16 GB cap and
       no layout beside it was stopped by hand while Icarus Verilog was still
       compiling at 8.4 GB, so that it would end in time, and a
       stopped run is no pass. Every solver part passes alone (``make
       gate-reset-solver-parts``), the sequencers and the shell included, the
       column buffers at 4.6 GB and the lanes at 4.3 GB. The write unit and the
       control were run again in this revision, the other parts before it.
   * - gate-level reset check of ingest
     - Not run again from this revision's netlists, because in Icarus Verilog
       it needs about 8 GB (10 to 14 KB a cell). It passed earlier from
       netlists of its present RTL. The covariance estimator's reset check ran
       from this revision's netlists in a 5.5 GB build and passes.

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
* The layouts of the register file and the solver control were run again on the
  RTL with the registered ADAPTIVE clear and the APB port opening from a flop,
  and pass. No other laid-out part instantiates the RTL that changed.
* The engine's write counter in the solver control counts a write on the bank
  port in every cycle in which it is there, held or not. If a beam left while
  its write was held, SOLVE_CYCLES would end at that held cycle instead of the
  beam's last write taken, and the solve-in-flight flag would fall at the first
  held cycle of the last scale write. The hold cannot rise during an engine
  write from the block's ports, so this is found by reading the RTL and is
  reached by no run.
* Port delays are referenced to one flop of the module, the first that the SDC
  finds. A flop loaded from a port gets hold buffers for its clock skew against
  that flop as well as for the uncertainty and the margin, and a unit laid out
  alone does not show the insertion delay that the block's own tree will have.
* A parent of the float blocks needs many hold buffers: 1,838 for the
  multiply-subtract's 461 cells and 7,212 for the pivot's 2,795. Flops placed
  among the macros see clock skew, and the clock reaches the macros, with their
  own internal tree, earlier than it reaches the parent's flops.
* The constraint check holds the specified tolerance 2^(E - 8), which scales
  with the result's own exponent. Two constraint columns that differ by a few
  LSB per entry, with no loading and a large E, can pass the check with cause 0
  while the weights are far from the double-precision solution (a worked case
  of the design review gives misses of 0.48 and 0.19 against a tolerance of 0.5
  and weights 67% off). No top-level test drives such a set. The requirements'
  scenarios use look and derivative constraints that are far from dependent.
* The constraint check made the write phase 512 clocks later, so the adaptation
  time with SWAP_OFFSET 0 is 13,743 of 14,400 clocks. A SWAP_OFFSET below twice
  a beam's last shadow write in clocks (27,354 samples for beam 0, 27,486 for
  beam 1 with both beams taking part) swaps that beam late, at its last write.
* The covariance estimator's layout at ``NUM_MAC=1`` peaked at 22.7 GB in
  detailed routing, nearly all of the machine's memory, so it only runs with
  nothing else of size beside it.
* Detailed routing of a parent follows its die area more than its cell count. It
  took 6.9 GB for the multiply-subtract and 9.4 GB for the pivot (100 minutes with
  two threads).
* Checkers bound inside a part whose netlist replaces its RTL are dropped from
  that gate-level build, so, for example, the column buffers' schedule
  assertions are not checked at gate level. The checkers bound to ``ayb_top``
  stay, except in the run of the top's own netlist, where only the port checker
  stays and the reset mirror checker is dropped.
* The combiner's tap products stay RTL in ``make gate-reset``.
* The covariance estimator's gate-level test and reset check ran from netlists
  of this revision's estimator RTL, but beside the solver RTL before its
  constraint check and the testbench of that revision. The solver's write unit
  and control ran at gate level from this revision's RTL (see the README), and
  every other gate-level result was taken on earlier RTL of those parts, the
  solver's other parts with a testbench that made 9,578 checks in
  ``adapt_sinr1``.
* ``adapt_sinr1`` never holds the engine's writes and keeps both beams in the
  solve, so it does not reach the held write or the write dropped after a
  beam's clear, which this revision changed. ``adapt_hold_sweep`` (holds
  forced across the write phase) and ``adapt_clear_both`` (ADAPTIVE cleared
  around a beam's last write) pass with either part's netlist, but they were
  run by hand on the gate-level testbench and are not part of ``make
  gate-test-solver-parts``. Whether ``adapt_clear_both`` puts a write on the
  port in the cycle after the clear was not checked.
* Apart from the column buffers and the lanes, the solver's parts (the
  sequencers and the shell included) run at gate level from netlists of their own
  synthesis runs, not from the solver's own part that ``make synth`` times.
* The shell's gate-level build drops ``ayb_solver_sched_chk``, because the nets
  between the solver's parts are split into single bits in the netlist.
* Setting ADAPTIVE with unequal committed TTD values cannot be reached, because a
  commit with unequal values is always refused. The check stays in the register
  file as a continuous assignment, which carries no coverage point.
* CI runs most top-level tests on two seeds (``random_config`` on four). It runs
  ``round_floor``, whose patterns are fixed, ``adapt_pivot_last``,
  ``adapt_range_fault``, the tests of exact engine and status cycles
  (``adapt_commit_bound``, ``adapt_commit_gap``, ``adapt_commit_point``,
  ``adapt_status_edges``, ``adapt_status_change``, ``int_edges``), the tests of
  a restart after an abort and of the beams reported (``adapt_abort_restart``,
  ``adapt_leave_fault``), ``adapt_interval_behind`` and the tests of meeting points (``meet_reset_hold`` and
  the ``adapt_meet_*`` and ``adapt_gap_*`` tests) on one. Wider seed coverage
  comes only from ``make test-soak``, which is run by hand outside CI. On this
  revision's RTL every test but ``round_floor`` has passed it on seeds 3 to 10
  (``adapt_abort_commit`` in a run of its own, ``make test-soak
  SOAK_TESTS=adapt_abort_commit SOAK_FIRST=3 SOAK_SEEDS=8``, 8 of 8 passed).
* The adaptive checker takes the engine as busy already in the cycle in which
  a write that sets RUN is taken, where *Beam configuration* makes it busy
  from the next cycle. A commit that waits for a solve whose end leaves the
  engine idle in exactly that cycle would be expected to wait, where the
  specification starts its copy at once. No test in CI takes RUN in that
  cycle, so CI does not check the RTL there.
* No test commits a beam while the constraint store is cleared after reset.
  A fault that lets the commit copy start during that clear (the configuration
  store's copy start without its clear term) passes every top-level and solver
  unit test of CI. By *Beam configuration* such a copy starts in r + 256, with
  r the first cycle out of reset, so COMMIT_BUSY reads 1 up to r + 512.
* The first mutant draw was committed together with the results of its first
  run, not before any run.
* Three solver branches are not hit in ``make coverage`` (the control's window
  end during a solve, and the sequencer's ``SC_ROWS`` and ``SC_COL`` waits). The coverage notes give each with its
  reason; none is excluded or shown unreachable.
* The lane schedule proof's per-lane rules on T have no concurrent assertion of
  their own. Simulation checks only ``a_t_one_writer_per_row`` and
  ``a_t_read_one_beam``.
* ``sw/check_header.py`` does not compare header macros that have no localparam
  (the reset values of SWAP_OFFSET, BEAM_STATUS and CFG_K, ``AYB_INT_ALL`` and the
  field macros).
* A beam that clears ADAPTIVE after its last shadow write of a solve, but before
  the write phase ends, can have its quiescent fallback live after its swap while
  SOLVE_STATUS gives it cause 0 and BEAMb_FAULT stays clear, because the solver
  control takes the reported beams in the cycle in which the status is taken
  and the fallback was decided earlier. The interface specification states this
  (*Solve and result*). Software that clears ADAPTIVE in those cycles must read
  the live bank to know which weights it holds. ``adapt_leave_fault`` drives it
  with a Gram fault of beam 1 cleared one cycle before the status is taken, and
  the design gives cause 0 and no BEAM1_FAULT with the fallback live.
* Of the beams reported, the top level drives only a faulted beam 1 that leaves
  one cycle before the status is taken. A clear in the cycle of the status, a
  clear in c + 2, a shared fault with a beam leaving and a faulted beam 0 leaving
  are checked only by the model self-test or not at all.
* A restart after an abort is driven only with the abort in c + 1 and the
  restart in c + 4, with no lane gaps (``adapt_abort_restart``). Aborts later in
  the read-out are not driven.
* Where a clear of ADAPTIVE ends a solve, the cycle in which SINGLE is first
  taken is shown only to within three cycles, because the host's next access is
  taken three cycles after the clear at the earliest. ``adapt_meet_meta`` takes
  SINGLE in that third cycle. SOLVE_CYCLES and the shadow words pin the last
  write of such a solve exactly.
* The engine hold during a beam's writes is reached only by forcing it from the
  testbench (``adapt_hold_sweep``), with both beams taking part and on seed 1.
  A held write phase cut by an abort or a clear of ADAPTIVE is not modelled,
  and the adaptive checker fails such a run instead of checking it. The force
  acts on the net that the solver sees, not on the weight bank's own write
  gate, which changed the held word in the forced cycle. That the bank never
  writes a referenced bank is checked by ``a_no_write_referenced`` and proved
  with the weight bank's properties, but no top-level run raises the bank's own
  hold during an engine write.
* Verilator 5.052 evaluates ``$past`` and ``|=>`` wrongly inside generate loops,
  so the bound checkers keep their properties out of generate blocks.
* Coverage is line and branch coverage from Verilator, which places no point on a
  continuous assignment without ``?:`` and collects no toggle or expression
  coverage.
* The formal proofs of the weight bank, the configuration store and the
  covariance hand-over prove control properties, not data contents.
* Each engine meeting point of the interface specification is driven at its
  exact cycle and on either side of it, on seed 1 only.
* The lane schedule proof (``make formal-sched``) proves each solver lane against
  a reference shared by all lanes. It replaces the solver control with
  assumptions that are checked only in simulation (``ayb_solver_sched_chk``), and
  it leaves out the column buffers themselves and the write unit's T writes. The
  two rules across lanes (one writer per T row and cycle, one beam for every
  lane's T operand) follow from the per-lane properties and are not proved in
  one model. It took 1,958 s on the shared machine, so it runs outside CI. Of
  its properties, only the one on pivot-column reads at offset 0 has been
  broken by a planted fault.
* A non-finite result in one beam's own solve cannot be reached with plant data
  at the top level, so it is driven only by the solver unit testbench, which
  reads internal solver signals to time its phases. A pivot fault at index 63 is
  reached at the top level only with directed lane data (``adapt_pivot_last``),
  because the plant model's only exact rank loss, a dead element, faults at the
  element's first index.
* ``adapt_abort`` reads its shadows while the beams are adaptive, where the
  adaptive checker compares nothing, so only ``adapt_meet_abort_both`` checks
  the shadow words that an abort leaves.
* Hold slack at the fast corner after routing sits at +2 to +23 ps in the
  layouts (the write unit's +2 ps, the pivot's +9 ps on the input path from
  ``gram_value[13]``, pre-steering's +10 ps, the estimator's +13 ps at
  ``NUM_MAC=1``, the float adder block's +16 ps and the weight bank's +17 ps
  among them), under the 25 ps
  margin to which the clock tree stage repairs it, because extraction after
  routing moves it. No layout has negative hold.
* Once a write to ENGINE_CTRL has set RUN, SINGLE or ABORT, the streaming model
  leaves open WINDOW_END, SOLVE_DONE, SOLVE_FAULT, BEAMb_FAULT, WINDOW_LATE,
  BEAMb_COMMIT, AUTO, ENGINE_STATUS, WIN_END, SOLVE_STATUS, SOLVE_CYCLES, the
  COMMIT_BUSY of later commits, and the SWAP, LATE and DISCARD bits and banks of
  a beam that is adaptive while the engine runs. In ``int_engine``,
  ``abort_engine`` and the ``reset_solve`` tests the testbench checks these only
  within bounds (a status bit within 24 cycles, an idle commit within 260
  cycles). Only the adaptive tests hold them to exact cycles.
* ARM_CANCEL and DISCARD are read only from the first cycle in which they read
  set, never in the cycle before, because a read of the host follows its write
  no earlier than the third cycle after it.
* Once the engine has run, the streaming model leaves a CFG_C or CFG_QW read
  open by one commit copy (257 cycles), because it does not model copy starts
  then. The adaptive checker holds the exact wait states of *APB access*.
* No adaptive test sets RUN while a single window or its read-out is in flight,
  so the adaptive checker's rule for a start deferred behind the read-out is
  reached by no run. ``int_engine``, a streaming test, checks that start beat
  (c + 403) exactly in its testbench.
* ENGINE_STATUS is read at the edges of its fields only in
  ``adapt_interval_behind``, with beam 0 alone, and never at the start of SOLVE
  (c + 2, c + 3) or in the two cycles after an abort.
