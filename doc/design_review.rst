Design review
=============

The architecture plan was reviewed against the requirements before the design
started, and a second set of cases from reading the plan arrived while the units
were being written. Each case below was worked through the plan step by step and
failed on it. The fix is in the specification (*Ayacucho-ABF interface
specification*) and in the RTL, and every row names the test or run that covers it.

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
