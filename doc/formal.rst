Formal verification
===================

We prove with SymbiYosys the properties that simulation reaches least easily:
ownership of the weight banks and of the configuration store, swaps that are
neither lost nor doubled, one effect per host access, the hand-over of a
covariance window to the solver, and the lane schedule on which the solver's
column buffers rely. Each property group has its own ``.sby`` file in
``formal/`` and a harness ``formal/<unit>_props.sv``. The harness is bound into
the real unit RTL at full size, and a small formal top leaves the unit's data
outputs open so that the wide banks, RAM contents and the MAC datapath drop out of
the model.

The Yosys front end takes immediate assertions and single-expression clocked
assertions only, so the harnesses are written that way. The same properties are
written again as concurrent SVA in ``dv/checkers/ayb_formal_mirror_chk.sv``,
bound to the same units, and run in every top-level test. Assumptions of a harness
about its neighbours are assertions in the mirror, so the top-level tests check
that the real neighbours keep them. The APB host rules that the register-file
group assumes are asserted by the top-level port checker.

The lane schedule group has no module in the mirror file. Its counterparts are
the column buffer checks in ``dv/checkers/ayb_solver_chk.sv`` (*Verification
plan*, section Column buffer schedule checks), which hold the pivot-column reads
and the pivot hold one to one. Its per-lane rules on T (own rows in T = Z g, own
distances in the back substitution, no update landing with a back-substitution
write, the beam of a T read) have no concurrent assertion of their own, and
simulation checks only their consequences across all lanes
(``a_t_one_writer_per_row`` and ``a_t_read_one_beam``).

Running
-------

``make formal`` runs every ``formal/*.sby`` in ``$(BUILD)/formal/<name>``,
``FORMAL_JOBS`` side by side (half of ``nproc``, since an smtbmc proof runs its
base case and induction at once), and prints one line per file with its result
and run time. A failed proof, an undecided induction, a tool error or a run past
``FORMAL_TIMEOUT`` (600 s) fails the target.

The lane schedule group (``formal/ayb_solver_sched.sby``) takes minutes, not
seconds, so ``make formal`` leaves it out and ``make formal-sched`` runs it
outside CI. It has one proof task per lane (the sequencer's ``LANE`` parameter)
and one cover task, run two at a time (``FORMAL_SCHED_JOBS``) in
``$(BUILD)/formal/ayb_solver_sched_<task>``. The target fails like ``make
formal``, and past ``FORMAL_SLOW_TIMEOUT`` (3,600 s).

Every proof starts with reset asserted, and reset is a free input after the
first cycle, so it can be asserted in any cycle, also in the middle of a swap, a
commit, a window or a read-out. Yosys models the asynchronous reset of the RTL
flops so that they take their reset values in the cycle in which ``rst_n`` is
low. No property is checked in that cycle. The harness keeps its own model of the
unit in flops that are reset with the unit, so the properties hold from the first
cycle out of reset, and a property written with ``$past`` is checked only when the
earlier cycle was out of reset too. With reset free, the weight-bank and
configuration-store groups still close at the induction depths given below, and
the covariance group under PDR, so no group needs reset to be held high. The
mirror checker disables each property while reset is asserted and resets its own
model with the unit in the same way.

Properties
----------

Every group is a full proof: k-induction with the depth given, or PDR, which
needs no depth. Helper assertions that only make the induction close are listed
with their group and are proved like the others.

.. list-table::
   :header-rows: 1
   :widths: 16 54 14 16

   * - group
     - properties
     - kind
     - result
   * - ``ayb_wbank``
     - A bank is never written while a tag in stages 2 to 8 selects it. The live
       bank is never written. A shadow write comes from the host only while the
       beam is manual and from the engine only while the beam is adaptive with an
       automatic swap pending and no abort. A host write to an adaptive beam's
       shadow is refused. A manual beam swaps at exactly the first sample whose
       index is at or past the armed index (lane 1 when that is the index
       itself), once per arm, with LATE when the index was not hit. An adaptive
       beam swaps once per window end, at SWAP_OFFSET samples after the window's
       last snapshot, or at lane 0 of the first valid beat on the ports in the
       cycle of the result's last write or later if that sample has passed
       (late). The live bit flips only with a swap, and both tags follow it.
       The sample counter stays even.
     - k-induction, depth 10
     - pass, 17 s
   * - ``ayb_cfg_store``
     - While a commit waits, every write to that beam's pending configuration or
       commit register is refused and the pending copy does not change. Every
       accepted commit takes effect exactly once, COMMIT_BUSY is high exactly
       until then, and the committed copy changes only then. When it takes
       effect the committed copy equals the pending one (flop fields in full, one
       free quiescent word standing for all 64). The engine never reads a beam
       while that beam's commit copy starts or runs.
     - k-induction, depth 3
     - pass, 59 s
   * - ``ayb_cfg_clear``
     - The engine never reads the committed constraint RAM during the clear in
       the 256 cycles after reset.
     - k-induction, depth 6
     - pass, 2 s
   * - ``ayb_regs``
     - PREADY is low while the block is in reset and until the raw reset has been
       high at two rising edges. No host port is selected in the first cycle out
       of reset, and the second has no PREADY and no new setting. A register read
       whose first access cycle is the first cycle out of reset completes in the
       third cycle with its data. PREADY is high only in an access cycle that
       follows an unanswered access cycle, so never in the first, and for one
       cycle at a time. PRDATA and PSLVERR are zero outside it. A local access,
       a unit's write and a unit's refusal complete in the cycle after they are
       taken, and a unit's read one cycle later with the data the unit
       registered. A request on a unit's host port carries the APB request
       unchanged and holds it still until the unit answers, its write data only
       in a write. It is made only while the access is unanswered and is gone in
       the next cycle, so each access has one write effect. The two host ports
       are never selected together, and no
       setting changes except at the end of the cycle in which an accepted local
       write is taken.
     - k-induction, depth 8
     - pass, 11 s
   * - ``ayb_cov``
     - While a finished window is handed over (``cov_win_ready`` high) the
       accumulator RAM sees no write-back and no pass read, and no window
       starts. Every row request while handed over reads that row in the next
       cycle and gives exactly one ``cov_rd_valid`` two cycles after the request,
       unless reset is asserted in between. No other ``cov_rd_valid`` is given.
     - PDR
     - pass, 6 s
   * - ``ayb_solver_sched``, one task per lane (``make formal-sched``)
     - No issued operation reads entry 0 of either pivot column. The pivot index
       does not change while an operation of the lane is issued or in the lane
       pipeline. In T = Z g a lane updates only its own rows of T (index mod 8),
       and in the back substitution of row i only rows p whose distance
       (i - p) mod 64 it keeps. No update of T lands in a cycle in which the back
       substitution writes T. A read of T is of the beam that a reference model
       shared by all lanes gives. The distance plan gives every distance to one
       lane at most. So no row of T has two lane writers in a cycle, and all
       lanes read T of one beam.
     - PDR, each lane
     - pass, 1,958 s for the whole target

The times above are those of one run of ``make formal`` on a shared machine, 95 s
in all. Run times vary with load, and the README gives those of the CI runs.

``make formal-sched`` ran its nine tasks two at a time on the same machine while
it carried a load of about 20 on 8 cores, so its 1,958 s say little about the
proof itself. Its cover task (lane 7, bounded cover to depth 60) reaches every
guarded case of the properties: a read of the next column in the scaling, a
read of the current column in a matrix update, a T read in T = Z g and one of
beam 1 in the back substitution, a back-substitution update of T landing, and a
T write of a later back-substitution step, the last within 52 cycles of reset.
With the fault of checker row A13 (see *Verification plan*) in a copy of the
sequencer, a bounded check of lane 0 fails the column entry 0 property at step
16.

The mirror checker is bound in every top-level build, so every run of ``make
test`` runs it in every top-level test.

Assumptions
-----------

* Weight bank: the window-end pulse follows a valid beat in s1, so it is low in
  the first cycle out of reset, and SWAP_OFFSET stays within the specification's
  limit. The solver, the host port and every other input are free.
* Configuration store: the engine reads the committed set only after a
  configuration point it asked for has been granted (``cfg_apply_done``) and
  before its next request, never while it signals idle, and an idle engine
  drops its request. The host port is free.
* Register file: the host follows APB4 (setup then access, address, control
  and strobes held until PREADY, PENABLE low after completion). It holds
  PWDATA too in a write, and PWDATA of a read is free. The units' answers are
  free, so any number of wait states is covered. The raw reset is low in the
  first cycle and free after it, so reset can be asserted in any cycle,
  including inside an access.
* Covariance estimator: ``pst_valid_s6`` is ``ing_beat_valid_s1`` five cycles
  later, and low in the first five cycles out of reset because the pipeline in
  front of the estimator is reset too. Commands, release and row requests are
  free.
* Lane schedule: the solver control is replaced by rules on its outputs. It
  gives at most one lane command per cycle (sweep start, T = Z g start or back
  substitution start), only after the lane's sequencer and the back
  substitution have been idle with no command for 12 cycles, changes the pivot
  index only with a sweep start and keeps it at or below 64. The pivot scaling
  go, the flush and reset are free. The lane returns each result 12 cycles after
  issue, and a flush empties it. ``ayb_solver_sched_chk`` asserts the control
  rules in simulation over all eight lanes, and ``a_result_after_pipe`` and
  ``a_result_tag_after_pipe`` the lane timing.

Helper assertions
-----------------

* Weight bank: the scheduler's arm index, arm holding register, result flag and
  remaining distance agree with the harness model, and the latched offset is
  within the limit.
* Configuration store: a running copy or a pending take belongs to a busy beam,
  a request of the engine is waiting in the store, and while the engine holds
  a grant no copy runs and no take is pending.
* Covariance estimator: PDR finds its own invariant, so none are needed. The
  harness still states that a handed-over window has an empty pass pipeline.
* Lane schedule: during a sweep the sequencer's latched pivot, range bounds and
  range masks are those that the pivot index gives, a matrix phase stays inside
  a non-empty range, the pivot phases run only in the lane that owns the pivot,
  and the own-row phases stay above it. In T = Z g and the back substitution the
  sequencer matches the shared reference (step, beam and row) and no scaling is
  pending.

Findings
--------

The ``ayb_cfg_clear`` group found that the engine could read the committed
constraint RAM while the RAMs were being cleared after reset. A host that set
ENGINE_CTRL.RUN within about 250 cycles of reset release got a window start, the
configuration point was granted at once because no commit was pending, and the
constraint prefetch read column 0 while the clear owned the RAM port. The read
was dropped by the RAM, so the prefetch got the stale RAM output instead of the
zeros of the reset configuration. The counterexample was three cycles long:
``cfg_apply_req`` in the first cycle out of reset, ``cfg_apply_done`` in the next,
and ``cfg_rd_en`` with ``cfg_rd_sel`` low while ``init_active`` was high. The
store now holds ``cfg_apply_done`` low while the clear runs, and the group
passes, also with reset asserted again in the middle of a clear.

Not covered
-----------

* The lane schedule group proves each lane against a reference that all lanes
  share, and the rules between lanes follow from that and from the distance
  plan. No model holds two lanes. A model of all eight lanes was also tried,
  and PDR had not closed the reads of the current column, the T beam and the
  back substitution timing in 10 minutes, so it is not kept.
* The lane schedule group leaves out the solver control, whose rules are only
  simulated, the column buffers themselves, whose inputs are the sequencer
  outputs and the lane results in the model, and the write unit, whose T writes
  come after the back substitution and are checked against the lanes only in
  simulation (``a_t_one_writer_per_row``).
* Of the lane schedule properties, only the read of column entry 0 has been
  broken by a planted fault. A bounded check of lane 7 with the back
  substitution's step cut by one clock, in a copy of the RTL, found no failure
  in steps 0 to 51 and was stopped at its 25-minute limit. Whether a deeper run
  reaches the collision was not tried.

* Data correctness (bank contents, covariance sums, the committed constraint
  RAM word by word) is left to the reference-model tests.
* The cycle at which a commit takes effect (257 cycles after a request on an
  idle engine, or by cycle 512 out of reset for one accepted during the clear
  after reset) and the bound on solver progress are not proved.
* The timing of status bits is checked in simulation only.
