Ayacucho-ABF design notes
=========================

The block is one clock domain. Samples flow through ingest, pre-steering and the
combiner in a fixed pipeline of 18 stages with no stall. The adaptive path taps the
unsteered pre-steering window, accumulates the covariance, solves for new weights
and hands them to the weight bank, which swaps them in at an exact sample.

.. code-block:: text

    16 lanes --> ayb_ingest --> ayb_presteer --+--> ayb_combiner --> beam 0, beam 1
                 cal, align     per-beam TTD   |        ^ weights, shift (tagged)
                                               |        |
                                               +--> ayb_cov --> ayb_solver --> ayb_wbank
                                                    33 MAC/clk   float, Cholesky   2 banks/beam
                 APB4 <--> ayb_regs (settings, status, interrupt, host ports)

Every unit is instantiated once in ``ayb_top``. Per element and per beam
replication is inside the units.

Pipeline
--------

A beat on the lane ports in cycle c sits in stage register ``_sK`` in cycle c + K.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - stage
     - unit
     - work
   * - s1
     - ingest
     - input register, beat valid, lane mismatch
   * - s2 to s4
     - ingest
     - calibration products, complex combine, rounding and saturation
   * - s2
     - weight bank
     - sample index compare, bank tag and beam valid per beam and lane
   * - s5
     - ingest
     - alignment delay read
   * - s6
     - pre-steering
     - 4-tap window per beam and lane at the tagged TTD, unsteered window
   * - s7, s8
     - combiner
     - weight and shift select by tag, 16x16 products
   * - s9
     - combiner
     - complex combine (conj(w) x)
   * - s10 to s15
     - combiner
     - adder tree, one level per stage, 40 bits
   * - s16, s17
     - combiner
     - shift, convergent rounding, saturation
   * - s18
     - combiner
     - output register

Units and their ports
---------------------

All internal buses are flat vectors. Index formulas give the least significant bit
of a field.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - bus
     - packing
   * - ``elem_data``, ``ing_data_s5``
     - element e at 64 e as {Q1, I1, Q0, I0}
   * - ``reg_cal``, ``reg_align``
     - element e at 32 e ({Q, I}) and at 6 e
   * - ``wb_ttd``
     - beam b, bank k, element e at 4 (16 (2 b + k) + e)
   * - ``wb_weights``
     - beam b, bank k, index i at 32 (64 (2 b + k) + i), {Q, I}
   * - ``wb_scale``
     - beam b, bank k at 12 (2 b + k) as {SH, E}
   * - ``wb_tag_s5``, ``pst_tag_s6``
     - beam b, lane l at bit 2 b + l: the bank of that sample
   * - ``wb_bvalid_s5``, ``pst_bvalid_s6``
     - bit b: beat valid and beam b enabled
   * - ``pst_win_s6``
     - beam b, lane l, index i at 32 (64 (2 b + l) + i), {Q, I}
   * - ``pst_cov_win_s6``
     - index i at 32 i, lane 0, TTD 0
   * - ``cov_rd_data``
     - MAC s at 96 s as {im, re}, 48 bits each; row t holds R[t][t + s mod 64]

Timing of the internal signals:

* ``ing_beat_valid_s1`` and ``ing_mismatch_s1`` are high in cycle c + 1 for a valid
  or a partial beat on the ports in cycle c. ``ing_sat_evt[e]`` is high in
  cycle c + 4 for a valid beat on the ports in cycle c in which element e
  saturates. ``cmb_overflow_evt[b]`` is high in cycle c + 18, with the output beat.
* ``wb_count`` is the sample counter. In cycle c + 1 it is the index of lane 0 of
  the beat in s1.
* ``wb_tag_s5`` and ``wb_bvalid_s5`` are aligned with ``ing_valid_s5``.
  ``wb_ttd``, ``wb_weights`` and ``wb_scale`` are the bank flops themselves. The
  readers select with the tag. The weight bank guarantees that a bank does not
  change while a tag that selects it is in stages 2 to 8.
* ``cov_win_start`` and ``cov_win_end_s2`` pulse in cycle c + 2 for the window's
  start and end beats. ``cov_win_end_index`` is updated with the end pulse.
* ``cov_win_ready`` rises exactly 142 cycles after the window-end beat was on the
  ports (140 after the ``cov_win_end_s2`` pulse), one or two cycles after the last
  row's write-back, and falls in the cycle after
  ``sol_cov_release``. While it is high the solver reads rows with ``sol_cov_rd_en``
  and ``sol_cov_rd_row``, back to back and in any order, and each read returns one
  ``cov_rd_valid`` pulse with ``cov_rd_data`` exactly two cycles later. A request
  while it is low is ignored.
* ``cov_window_active`` is high from the ``cov_win_start`` pulse until
  ``cov_win_ready`` rises, or until the cycle after an abort. ``cov_readout_active``
  equals ``cov_win_ready``.
* ``cov_win_late_evt`` pulses with the ``cov_win_start`` of a deferred window.
* ``sol_wb_we`` writes weight ``sol_wb_addr`` of beam ``sol_wb_beam``'s shadow, or
  with ``sol_wb_meta`` the scale ({SH, E} in ``sol_wb_wdata[11:0]``) and the TTD
  (``sol_wb_ttd``). Every signal of the port comes from a flop of the solver's
  write unit. A write is taken in a cycle in which it is on the port and
  ``wb_sol_hold`` of its beam is low. A held write stays on the port unchanged
  until it is taken. ``sol_wb_done[b]`` pulses in the cycle after the bank takes
  the last write of beam b's result, and a beat in s1 in that cycle can already swap to it. The weight
  bank takes writes and done pulses for a beam only while it is adaptive and has an
  automatic swap pending from the last window end.
* ``wb_swap_evt`` and ``wb_late_evt`` pulse in cycle c + 2 for a swap beat on the
  ports in cycle c. ``wb_shadow_busy`` and ``wb_sol_hold`` are high in cycles
  c + 2 to c + 8.
* ``reg_run`` is the RUN bit. ``reg_single`` and ``reg_abort`` are one-cycle pulses.
  ``reg_single`` is not pulsed while RUN is high or ``sol_busy`` is high.
  ``reg_abort`` also pulses when RUN is cleared.
* ``reg_beam_adaptive[b]`` falls in the cycle after a write that clears ADAPTIVE
  of beam b is taken. The solver and the weight bank stop that beam's writes
  from the same registered bit, so an engine write in the cycle of the clear is
  still made. The write on the port in the next cycle was loaded before the
  clear was seen, and the bank drops it. No path runs from the APB decode to a
  bank write enable.
* The register file takes no access in the first cycle out of reset. A flop
  that reset clears opens the port in the second cycle, so the synchronized
  reset drives reset pins only.
* All ``*_evt`` signals are one-cycle pulses that set INT_STATUS bits.

Host ports
~~~~~~~~~~

The register file decodes APB and checks PPROT. Addresses that belong to the weight
bank (COUNTER_LO and COUNTER_HI, beam offsets 0x008 to 0x028 and 0x100 to 0x2FC)
and to the solver (beam offsets 0x030 to 0x05C and 0x300 to 0x7FC) are passed on a
host port:

* ``reg_X_sel`` is high in every access cycle of an access to that unit (PSEL and
  PENABLE high) until the unit answers, and low once PREADY is on its way.
* The unit drives ``X_reg_ready`` high in the cycle in which it takes the access,
  which is the first access cycle unless the unit holds the access (a shadow
  write after a swap, a RAM window during the clear or a commit copy).
  ``X_reg_err`` is valid in that cycle.
* A write takes effect in the cycle in which ``reg_X_sel`` and ``X_reg_ready`` are
  both high, and only if ``X_reg_err`` is low. The unit applies PSTRB and its own
  refusal rules.
* A read that the unit accepts registers its data in the unit, and
  ``X_reg_rdata`` holds it in the next cycle. CFG_C data is the registered
  output of the RAM itself.

PREADY, PSLVERR and PRDATA are flops in the register file. A local access, a
unit's write and every refusal are answered in the cycle after they are taken.
A unit's read is answered one cycle later, when its registered data arrives
(``apb_fetch_q``). While an answer is pending the register file masks the access
phase, so neither it nor a unit sees the access again. No path runs from an APB
input to an APB output, and the weight bank's 256-word read mux ends in a flop
inside the weight bank.

RAMs
----

Every RAM is an instance of one of two wrappers. ``ayb_ram_sp`` has one port
and no write mask, and ``ayb_ram_1r1w`` has one read and one write port. With
``AYB_ASAP7_MACROS`` defined, as in synthesis, a wrapper of a macro's shape
instantiates that macro, and a wrapper of any other shape stays a flop array.

A wrapper guarantees its read data only in the cycle after the read, that is
after a cycle with ``ce`` high (one port) or ``re`` high (1R1W). A unit that
needs the word later keeps it in a flop of its own. Note that the one-port
macros load their read data in every enabled cycle, so a write on the port
also replaces the word of an earlier read.

.. list-table::
   :header-rows: 1
   :widths: 22 22 22 34

   * - instance
     - shape and macro
     - read
     - read data used in the next cycle by
   * - ``ayb_cov``, ``g_ram[0..12].u_ram``
     - one port, 64 x 256, ``fakeram7_64x256``
     - an accumulator row in p2 of a pass, and a row in the cycle after a read-out
       request
     - the MACs in p3, which add the low halves and keep the high halves in
       flops for p4, and the solver's read-out in the ``cov_rd_valid`` cycle
   * - ``ayb_cfg_store``, ``u_pend_c`` of each beam
     - one port, 256 x 32, ``fakeram7_256x32``
     - a CFG_C read taken from the host port, and each step of a commit copy
     - the PRDATA register of ``ayb_regs``, and the copy's write into
       ``u_cmt_c``
   * - ``ayb_cfg_store``, ``u_cmt_c`` of each beam
     - one port, 256 x 32, ``fakeram7_256x32``
     - an engine read (``cfg_rd_en``) of a constraint entry
     - the ``cfg_rd_data`` register
   * - ``ayb_solver_lane``, ``u_bank`` (two per lane)
     - 1R1W, 128 x 64, ``fakeregfile_128x64``
     - an issue with ``op_ram_rd``
     - the lane's ``ayb_fp_cmsub`` operands
   * - ``ayb_solver_lane``, ``u_rhs``
     - 1R1W, 64 x 64, flops
     - an issue with ``op_rhs_rd``
     - the lane's ``ayb_fp_cmsub`` operands

Adaptation budget
-----------------

The solve schedule does not depend on the data. The phases below were measured
in the solver's unit testbench (``make test``, ``test-solver``) and the total at
the top level (``test-top``). The estimator's phase ends 141 clocks after the
window-end beat, and ``cov_win_ready`` rises in the next clock. Its last
write-back is checked against the specification's 144 clocks in its own unit
testbench (``test-cov``).

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - phase
     - clocks
     - budget
   * - last snapshot pair in the estimator
     - 141
     - 144
   * - read-out, conversion and loading
     - 265
     - 300
   * - Cholesky sweeps with the constraint columns
     - 10,044
     - 9,300
   * - constraint solve and u = Y g
     - 461
     - 800
   * - back substitution
     - 2,050
     - 1,900
   * - normalization, constraint check and bank write
     - 782
     - 300
   * - window end to weights live, both beams (``test-top``)
     - 13,743
     - 14,400 (target)

The factorization runs L D L^H without square roots, which needs one reciprocal
per pivot and never rescales stored entries. It is the same factor as the L L^H
of the interface specification, scaled by D^(1/2), and *Weight solver* maps each
quantity to its counterpart.
