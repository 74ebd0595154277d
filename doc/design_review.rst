Design review
=============

The architecture plan was reviewed against the requirements before the design
started, and a second set of cases from reading the plan arrived while the units
were being written. Each case below was worked through the plan step by step and
failed on it. Where a fix is made, it is in the specification (*Ayacucho-ABF
interface specification*) and in the RTL, and the row names the test or run that
covers it. The rows of the last section are still open.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - An adaptive beam with unequal TTD across elements is solved on the unsteered
       covariance but applied to steered taps, so its nulls land on data the
       combiner never sees (14 dB or more of SINR lost).
     - high
     - Adaptive beams take one TTD for all elements and are steered by their
       constraints. A commit with unequal TTD, or setting ADAPTIVE while the
       committed TTD values are unequal, is refused. SINR is evaluated on the
       steered vectors.
     - ``adaptive_rules``, ``adapt_ttd_refuse``, ``adapt_sinr1`` to ``adapt_sinr3``
   * - R2
     - With K below 4 the fixed 4x4 Gram matrix is singular, or stale columns from
       an earlier configuration or from reset reach the solve.
     - high
     - Unused columns of Y and entries of f are forced to zero and the unused part
       of G to the identity, with the schedule unchanged.
     - ``adapt_kseq``, ``test-solver`` (K = 1, 2, 3 after K = 4, first solve after
       reset)
   * - R3
     - The old bank is released at the multiplier while its exponent and shift
       are still read at the shift stage, so a host write right after a swap
       rescales samples still in flight.
     - medium
     - The shift is latched per lane at weight select and carried with the data.
       Shadow writes are held until the last sample tagged with the bank has left
       stage 8.
     - ``shift_release``, ``ayb_wbank_chk``
   * - R4
     - A fallback copies a quiescent set that the host is rewriting, so the shadow
       gets a mix of old and new weights.
     - medium
     - The quiescent set is part of the committed configuration.
     - ``adapt_fallback_qw``
   * - R5
     - The constraint store has no room for f with K = 4, and reading both beams'
       constraints at solve start lies on the adaptation path.
     - low
     - f, K, TTD, shift and quiescent exponent in flops, C and quiescent weights
       in their own stores, committed C loaded before the window ends.
     - ``adapt_time``, ``test-solver``
   * - R6
     - The Cholesky phase was under-budgeted.
     - low
     - Factorization budget raised to 9,300 clocks, column j + 1 scaled inside the
       sweep, matrix store in 16 banks so the lanes can double.
     - SOLVE_CYCLES in ``test-solver`` and ``adapt_time`` against 14,400

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - With WIN_INTERVAL at 270, a commit made during window N takes effect at
       window N + 1 while solve N still runs, so solve N mixes the old C with the
       new f, K, TTD, shift or quiescent set without any fault.
     - high
     - A commit takes effect only at a configuration point, the start of the
       constraint load for the next solve, after the previous solve and its bank
       writes have ended. All fields switch together.
     - ``adapt_commit_window``
   * - S2
     - Host writes made after a commit request and before it takes effect change
       the set being committed, or land in the set that the running window needs.
     - medium
     - From an accepted commit until it takes effect, pending writes of that beam
       are refused with PSLVERR and COMMIT_BUSY is set.
     - ``adaptive_rules``, ``adapt_commit_rules``
   * - S3
     - A counter preset during a solve moves the automatic swap index far away,
       or brings it up during the next bank write.
     - high
     - Automatic swaps count valid samples from the window end and do not use the
       host-writable counter.
     - ``adapt_preset``
   * - S4
     - A manual arm left pending when the beam is made adaptive fires while the
       engine writes the shadow, so a half-written bank goes live.
     - high
     - Setting ADAPTIVE cancels a pending arm (ARM_CANCEL) and arms are refused
       while the beam is adaptive.
     - ``adaptive_rules``, ``adapt_arm_cancel``
   * - S5
     - The pending copy's contents after a commit are undefined, so a partial
       update can restore old fields.
     - medium
     - After a commit takes effect the pending copy equals the committed one (the
       commit copies, it does not exchange).
     - ``adapt_partial_update``

Corrections after the first design
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - The final snapshot pair needs 64 reads and 64 write-backs on the one-port
       accumulator RAM, each write at least three clocks after its read, and the
       snapshot arrives six clocks after the window-end beat. The 128 clocks
       budgeted for it cannot be met (140 to 141 measured).
     - low
     - Budget raised to 144 clocks, 12,744 in all against 14,400. The figure is
       part of the specification and checked as a plain pass or fail.
     - ``test-cov``
   * - C2
     - PSEL, PADDR and PENABLE ran through the register decode and the weight
       bank's 256-word read mux to PRDATA, PREADY and PSLVERR in one cycle,
       leaving about 940 ps between a third-of-period input delay and a
       third-of-period output delay.
     - medium
     - PREADY, PRDATA and PSLVERR come from flops, and the read data of the weight
       bank and the configuration store is registered on its way. Every access
       takes at least one wait state.
     - input-to-output check in ``make synth``, wait-state checks of the model in
       ``test-top``
   * - D1
     - SOLVE_CYCLES read 13,230 or 13,231 for the same beams taking part (13,164
       or 13,165 with beam 0 alone), and a late automatic swap moved with it. The
       estimator's one-port RAM alternates read and write slots by clock parity,
       so the last pass waited zero or one clock for a read slot depending on the
       parity of the window-end beat, which follows the clock of the RUN write and
       the valid gaps.
     - low
     - A last pass that did not wait hands over one clock after its last
       write-back, so the sums reach the solver exactly 142 clocks after the
       window-end beat. The specification gives SOLVE_CYCLES for every set of
       beams taking part.
     - ``test-cov`` (``a_handover_fixed``), ``test-solver``, every SOLVE_CYCLES
       read in ``test-top``
   * - D2
     - A host write that clears a beam's ADAPTIVE while the engine writes its
       shadow went from PSEL, PADDR and PENABLE through the register decode, the
       solver control's participation, the write unit's enable and the weight
       bank's write gate to the enables of both banks in one cycle. It was the
       block's worst path before placement (+228 ps from ``penable``) and
       crosses three units after it.
     - medium
     - The solver takes participation from the registered ADAPTIVE bit, so
       engine writes stop after the cycle of the clear. The specification now
       says that the write in that cycle is made and stays in the shadow, that
       the host owns the shadow from the next cycle and that no automatic swap
       follows, also when the clear meets the beam's last shadow write.
     - ``adapt_clear_alone``, ``adapt_clear_both``, ``adapt_meet_last``,
       ``int_engine``, ``make synth``
   * - D3
     - With PSEL and PENABLE held through a reset release, the synchronized reset
       gated the APB access as data. The same net drives some 63,000 reset pins
       unbuffered before placement, so the path from the synchronizer into the
       decode and the register write enables was not timed before layout, and no
       layout held the synchronizer and the register file together.
     - low
     - The port opens from a flop of the register file that reset clears and
       that sets one cycle after release, so the reset net reaches reset pins
       only. An access whose first access cycle is the first cycle out of reset
       takes one more wait state, as the specification now gives.
     - ``reset_first``, ``reset_alone``, ``reset_traffic``, ``reset_solve``,
       the register file proofs in ``make formal``
   * - D4
     - Each lane's result port could write any of the 64 entries of the pivot
       column, the scaled column, the diagonal and both T vectors through a
       dynamic index, so synthesis put a nine-way decode and mux in front of
       every entry. The column buffers came to 754,897 cells, half of the solver,
       for about 28,000 bits, and ABC's area script needed over 8 GB for them.
     - low
     - The pivot column is stored by offset from the pivot, so each entry has one
       writing lane. The scaled column, the diagonal, the Gram sums and the scaled
       constraint rows sit in the owning lane's bank of eight. The pivot row of Z
       and the T rows of back substitution, which any lane can write, each have
       one named shared path. The part is 425,156 cells, short of the aim of a
       third because the schedule needs four 64:1 operand choices per lane.
     - ``test-solver`` with the column buffer checker, every adaptive test in
       ``test-top``, ``make synth SYNTH_TOP=ayb_solver_colbuf``

Review of the corrections
-------------------------

The corrections C1, C2 and D1 to D4 changed the plan after the first design, so
they were reviewed in the same way, by a reviewer who had no part in them. We read
the requirements, the plan with its first review, the rows above and, for each
correction, the sections that state the changed mechanism: *Clock and reset*,
*Weight banks and swaps*, *Adaptive engine*, *APB access* and the register cycle
tables of the interface specification, the pipeline, host ports and adaptation
budget of the design notes, and *Control*, *Schedule* and *Column buffers* of
*Weight solver*. The RTL and the testbench were not read, and nothing was run.
Three cases failed. Each was settled afterwards by reading the RTL and running a
probe outside the test suite, and the specification or the solver notes now
state the rule that the design follows.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - D1. RUN is high, a window starts in cycle s and its window-end beat is on
       the ports in cycle c, with continuous valid beats. A write of RUN = 0 is
       taken in c + 1. It aborts, the window ends (WIN_END, WINDOW_END), its
       solve is discarded, the read-out does not run and the engine is idle from
       c + 2. A write of RUN = 1 is then taken in c + 4. The rule in *Windows and
       snapshots* of the interface specification defers every start that would
       take a beat in s + 1 to c + 402, so the window starts at the beat in
       c + 403 with WINDOW_LATE. The sentence
       after it says this occurs only when RUN is set during a single window, and
       *Abort* says the read-out is stopped, so the window starts at the beat in
       c + 4 without WINDOW_LATE. The two readings move the next window end, its
       solve and its swap by 399 clocks, and a SINGLE written in c + 4 with RUN
       low meets the same question. The same holds for any abort taken in c + 1
       to c + 402 and a restart before c + 403.
     - low
     - The specification now states the rule of the design. An abort ends the
       read-out, so a RUN or SINGLE write taken after it starts a window at the
       first valid beat in the cycle of the write or later, with no WINDOW_LATE
       (*Windows and snapshots*, *Abort* and a row of *Requests that meet*)
     - ``adapt_abort_restart``, with RUN cleared in c + 1 and SINGLE in c + 4,
       and with ABORT after a SINGLE window and RUN in c + 4
   * - V2
     - D2. Both beams are adaptive at the window end in cycle c. ADAPTIVE of beam
       0 is cleared in c + 2, so beam 0 takes part and leaves in c + 3 with
       BEAM0_DISCARD. A dead element with zero loading then gives a shared
       fault. *Faults and fallback* sets the cause of every participating
       beam to 1 and writes each participating beam's quiescent set, but beam 0
       gets no write, so it no longer counts as participating there, and *Solve
       and result* gives cause 0 only to a beam that did not take part. The
       beam 0 cause in SOLVE_STATUS (0 or 1) has no single value. With a Gram
       pivot fault of beam 0 alone instead, BEAM0_FAULT and cause 2 are likewise
       given neither for nor against a beam that has left.
     - low
     - The specification now names two sets. The beams taking part set the
       schedule, the writes and SOLVE_CYCLES. The beams reported are those
       still taking part when the status is taken, and only they get a cause
       or BEAMb_FAULT, so beam 0 here reads cause 0 with either fault (*Solve
       and result*, *Faults and fallback*)
     - ``adapt_leave_fault``, with a Gram fault of beam 1 alone and its clear
       one cycle before the status is taken. A clear in c + 2 and a shared
       fault are not driven
   * - V3
     - D4. The column values of column 0 are loaded from the read-out. *Column
       buffers* in *Weight solver* says that entry d (for example d = 5, kept by
       lane 4) is written only by the lane that keeps its distance, in the sweeps
       and in the load of column 0 alike, and a few lines later that the loader
       writes column 0 of a through ports of its own. A checker written from the
       notes (one writer per entry) fails on one of the two. No result at the
       ports changes.
     - low
     - The notes now state the one writer of each phase. In the load, entry d
       of column 0 is written by the loader through its port for the lane that
       keeps distance d, and in the sweeps by that lane's results
     - ``a_column_load_owned`` and ``a_column_result_owned`` in every solve of
       ``test-top`` and ``test-solver``, and a probe outside the test suite
       that counted 63 load writes per solve, one for each entry 1 to 63

Cases worked through that found no fault:

* C1. The last snapshot reaches the estimator in c + 6. Its 64 reads take every
  other clock (126 clocks from the first to the last), and each write-back
  follows its read by an odd number of clocks, at least three. The last
  write-back therefore lands in c + 132 plus the spacing, plus one if the first
  read waits for its slot. That is c + 144 at most for a spacing of up to 11, so
  the 141 of the design fits the specification's 144.
* C1. A final pair that follows the previous pair by 128 valid beats, with and
  without an odd gap before the window-end beat, does not wait for the earlier
  pass. The earlier pass writes back only in write slots, and each row is
  written back before the final pass reads it.
* C1 and D1, adaptation budget. The plan's phases give 12,744 clocks. The
  measured phases (141, 265, 10,044, 461, 2,050 and 270) add up to 13,231,
  which is 1,169 clocks under the specification's limit of 14,400. The
  Cholesky and back substitution phases exceed their own budgets of 9,300 and
  1,900 by 744 and 150 clocks. The latency of 18 clocks is not touched by any
  correction.
* C2. A read of SHADOW_W or LIVE_W taken in s + 1 and in s + 2 next to a swap beat
  in s returns the old and then the new roles, two cycles after it is taken.
* C2. A shadow write whose first access cycle is s + 2 is taken in s + 9 with 8
  wait states. With a second swap armed in s + 1 and firing up to s + 7, it is
  taken in the second swap's cycle plus 9, at most 13 wait states. An automatic
  swap followed by a clear of ADAPTIVE and a late arm gives 7. A third swap needs
  an arm during the held write, which a single APB host cannot issue.
* C2 and D3. A CFG_C read that starts in the clear after reset, with a commit
  taken in r + 1 (copy r + 256 to r + 512), is taken in r + 513 and completes in
  r + 515, 511 wait states after its first access cycle r + 4.
* D1. SOLVE_CYCLES was recomputed from the write phase table for every set of
  beams (13,231, 13,165, 13,167 and 13,106) and for a clear of beam 0 in
  c + 13,120, which gives weights 0 to 19, beam 1's scale in c + 13,187 and
  13,187, as the specification's example states.
* D1. No swap hold can meet a write phase. The previous automatic swap is at most
  14,400 valid beats after its window end, or at the first valid beat after its
  last write, while the next window end is at least 17,280 valid beats later
  (WIN_INTERVAL 270), or 16,723 clocks later for a RUN window deferred behind a
  single one. The counts are therefore constant.
* D1. A commit waiting at the minimum interval is copied from F + 3 = c + 13,237,
  takes effect in c + 13,493 and its 512 constraint reads end near c + 14,010,
  well before the next window end in c + 17,280 (or c + 16,723 when deferred).
* D2. A clear of ADAPTIVE in S - 1, S, S + 63 and S + 64 of a beam's slot gives
  no write, weight 0, weights 0 to 63 and the full result, and the slot rows
  agree at each boundary.
* D2. A clear taken in the cycle of the beam's last shadow write L, with the late
  swap beat in L, gives no swap and BEAMb_DISCARD, because the done pulse in
  L + 1 meets the registered bit low. A clear in L + 1 leaves that swap made and
  discards nothing.
* D2. Beam 1 cleared in c + 13,166, between beam 0's last write and its own first
  write, ends the solve in c + 13,166. The engine is idle from c + 13,167, and a
  waiting commit is copied from c + 13,168 with RUN low or from F + 3 =
  c + 13,173 at a configuration point.
* D2. A clear taken in c + 2 makes the beam take part and leave, AUTO reads 1 in
  c + 3 only and BEAMb_DISCARD is set. Setting ADAPTIVE again in c + 5 gives no
  write in that solve.
* D2. Setting ADAPTIVE in c + 1 cancels an arm whose beat is in c + 1, and an arm
  whose beat is in c swaps with a hold in c + 2 to c + 8, long before the write
  phase in c + 13,101.
* D3. An access whose first access cycle is r is taken in r + 1 and completes in
  r + 2, or r + 3 for a read from a unit, one wait state more than the table.
  With PSEL and PENABLE held through reset the same holds from r. A CFG_C write
  starting in r is taken in r + 256 with 257 wait states. A lane beat in r takes
  counter index 0, and a preset written by that first access applies from r + 1.
* D3. A commit is taken in r + 1 and RUN in r + 4, which starts a window at once
  and takes the commit at its configuration point. The copy runs from r + 256
  to r + 512, the load waits for it, and the window ends 16,320 valid beats
  after its start.
* D4. The lane distances l + 1, 16 - l, 17 + l and 32 - l cover 1 to 32 exactly
  once. In column 0 (entries 1 to 63, entries d and 64 - d in the same lane) and
  in column 40 (entries 1 to 23) every entry has one writing lane.
* D4. Only the lane of row j + 1 issues that right-hand-side row in sweep j, and
  sweeps are 15 clocks apart after the last issue, so the ORed pivot-row word of
  Z never merges two results.

Not covered by this review:

* The issue order of the lanes cycle by cycle, which the documents do not give.
  Within one back substitution step every row of T has one writer, but we did
  not work out whether results of two overlapping steps can reach one row in the
  same cycle (D4).
* The timing and area figures of C2, D2, D3 and D4, which come from synthesis
  runs and were not recomputed.
* The write-back spacing of the estimator, which the documents do not state, so
  only the range allowed by the stated rules was checked for C1 and D1.

Review of the registered write port
-----------------------------------

The write unit's port to the weight bank was registered after the corrections,
because the unit laid out alone missed setup on the path from the column buffers
through the word select and the bank's hold to the port. The write sequence now
runs one cycle ahead of the port and stalls while the write on the port is
held, so the specified cycles do not move. A reviewer who had no part in the
change read the requirements, the plan with its reviews, a description of the
change and *Solve and result*, *Automatic swaps*, *Ownership of the shadow* and
*Abort* of the interface specification, without the RTL, and worked the cases
below through it. Each was then checked against the RTL as built.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - case
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - W1
     - A clear of beam 0's ADAPTIVE in the cycle of its scale write W, with
       SWAP_OFFSET 0. The bank takes that write, and the done pulse in W + 1 is
       gated with the beam still taking part in W, so it would re-arm the
       automatic swap that the clear discarded.
     - high
     - No change. The swap scheduler meets the done pulse in W + 1 with the
       registered ADAPTIVE bit already low, so no swap follows, as in the
       design before the change.
     - ``adapt_meet_meta``, ``adapt_clear_swap``
   * - W2
     - A clear of beam 1 in the cycle of its last weight word leaves the scale
       write, loaded in that cycle, on the port one cycle later. The bank drops
       it, but a solve end taken from the port would read SOLVE_CYCLES 13,231
       instead of 13,230, and a clear of beam 1 in c + 13,166 would read 13,167
       instead of 13,165.
     - medium
     - The solver control counts a write only while its beam still takes part.
     - ``adapt_meet_meta``, the leave cases of ``test-solver``
   * - W3
     - The hold is internal. A held write, the done pulse and the end of the
       write phase were not defined for a hold, and the specification suggested
       an engine write that a test could hold from the ports.
     - low
     - *Ownership of the shadow* now states that an engine write is never held
       from the ports, and *Weight solver* gives the port rules (a held write
       stays on the port unchanged and is taken when the hold is low). The
       control still counts a held write as a write, which would matter only if
       a beam left while held (a listed weakness).
     - hold scenarios of ``test-solver``, ``adapt_hold_sweep``

Cases worked through that found no fault: a hold rising or falling at the first
word, mid-run, at the scale write and across beam 0's scale write to beam 1's
first word, with no write lost, doubled or made into a referenced bank; every row
of the slot table and the clear of beam 0 in c + 13,120 (SOLVE_CYCLES 13,187);
the fixed SOLVE_CYCLES values and write phase ends; the earliest weight read,
which is beam 0's word 0, converted first; COMMIT_BUSY after a solve.

Constraint check and RAM read data
----------------------------------

Three faults were found after the registered write port, two in the solver and
one in the covariance estimator. Each was shown by a run that failed on the
design as it stood.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - case
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - X1
     - Beam 0 with K = 2, column 1 of C equal to column 0 and two different
       responses, LOADING 0x00010000, random lane data. The rounded Gram pivot
       of the second column is small but positive, so g is divided by rounding
       noise. The beam reported cause 0 and went live with
       ``|c_0^H w - f_0|`` = 1.64 against a tolerance of 2^-12.
     - high
     - Every beam's 16-bit result is checked exactly against the tolerance
       before the write phase (*Weight solver*, constraint check). A beam that
       misses falls back with cause 5. The check runs in a pass of 320 clocks
       per beam, so the write phase and SOLVE_CYCLES move 512 clocks later
       (13,743 with both beams).
     - ``adapt_dependent``, the dependent-column solves of ``test-solver``,
       the model self-test
   * - X2
     - A window of zeros but one sample of 20 on one element, with LOADING 1.
       The conversion scale is fixed, so the loaded pivots are near 2^-53,
       products in T flush to zero without a fault, and the beam went live
       with cause 0 at 108 times the tolerance.
     - high
     - The same check. It covers every route to a missed tolerance, because it
       tests the words that the bank receives.
     - ``adapt_low_power``, the model self-test
   * - X3
     - The estimator added the high halves of a stored row from the RAM output
       one cycle after the port had taken the write-back of the previous row.
       Only the project's own RAM model kept its read data through a write.
       With a model that loads the read data in every enabled cycle, as the
       ASAP7 macros' models do, most sums were wrong and no fault was raised.
     - high
     - Each MAC keeps the stored high halves in a register for p4. The RAM
       wrappers guarantee the read data in the cycle after the read only, and
       the project's models now load the read data in every enabled cycle and
       make it unknown without a read, so a later use fails the tests.
     - ``test-cov``, every adaptive top-level test, ``adapt_sinr1`` built with
       ``TB_MACROS=1``

The check then went through a review that had no part in it. The review saw the
requirements, the plan and the changed *Weight solver* and interface
specification, without the RTL, and worked the cases below through them.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - case
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - K1
     - The tolerance scales with the result's own E. Two constraint columns
       that differ by 4 LSB per entry, LOADING 0, SH 40, give E = 7 and misses
       of 0.48 and 0.19 against a tolerance of 0.5, so the beam passes with
       cause 0 while its weights are 67% off the double-precision solution.
     - medium
     - No change. The check holds the specified tolerance exactly, and the
       accuracy target applies to the requirements' scenarios, whose look and
       derivative constraints are far from dependent. Listed as a weakness.
     - not driven at the top level
   * - K2
     - The width of d was not given. At E = -32, f 2^63 needs 80 bits.
     - low
     - *Weight solver* states it, and that a part above 2^37 faults on its own.
     - the check's own testbench (``test-solver``)
   * - K3
     - *Participation* said a fallback is decided when the back substitution
       ends, which is not so for a constraint fault.
     - low
     - Reworded.
     - none needed
   * - K4
     - The solver unit test listed no case of a constraint fault and none at
       the tolerance boundary.
     - low
     - Added, with d at 2^37 and at 2^37 + 1.
     - ``test-solver``
   * - K5
     - The unit test's abort in the bank writes, 12,990 clocks after the
       hand-over, now lands in the check pass.
     - low
     - That abort moves into the bank writes, and aborts in the check pass are
       added.
     - ``test-solver``
   * - K6
     - ``adapt_meet_end`` tells which window a SWAP_OFFSET write applies to with
       offsets of 27,000 and 26,600 samples, which now both fall before the
       last write, so both swaps go late and look the same.
     - low
     - Offsets of 28,000 and 28,600 samples.
     - ``adapt_meet_end``

Cases worked through that found no fault: the arithmetic of d against the
tolerance at the boundary and at E = -32 and 31, the 39-bit width of P with every
part at -32768, saturated weight parts, all-zero weights, stale columns k >= K,
the configuration store's read port during the pass (no commit copy or prefetch
can start while a solve is in flight), aborts, clears and reset during the pass,
the adaptation time (13,743 of 14,400 clocks with SWAP_OFFSET 0), and every
moved figure of the interface specification.
