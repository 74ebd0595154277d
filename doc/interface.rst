Ayacucho-ABF interface specification
====================================

Ayacucho-ABF is a two-beam space-time LCMV receive beamformer for a tile of 16
elements. It runs on one clock and takes two complex samples from every element in
each clock cycle. Both beams are formed by a fixed streaming pipeline whose weights
come from a double-buffered weight bank. The bank is loaded either by the host over
APB or by the adaptive engine, which estimates the covariance of the element data,
solves the constraint problem and swaps the new weights in at an exact sample index.

This document defines what is seen at the ports and registers. Sizes, widths and
register offsets are named as in the include files ``ayb_params.vh`` and
``ayb_regmap.vh``, which hold the values. The arithmetic of the solver is in the
document *Weight solver arithmetic*.

Clock and reset
---------------

The block has one clock domain and one reset.

* ``clk`` runs at 360 MHz. APB, lanes and beam outputs are all synchronous to it.
* ``rst_n`` is active low. Assertion is asynchronous and puts every register of the
  block in its reset state at once. Release is synchronized by two flops: when
  ``rst_n`` is high at two consecutive rising edges E1 and E2, the block is out of
  reset from the cycle that begins at E2.
* While the block is in reset, including the cycle between E1 and E2, ``pready`` is
  low, lane beats are ignored (they are neither counted nor delivered), both
  ``tvalid`` outputs are low and ``irq`` is low. An APB access that is in progress
  when reset is asserted is abandoned.
* In the first cycle out of reset, a lane beat is accepted. The APB port opens
  one cycle later, so an access whose first access cycle is the first cycle out
  of reset is taken in the second and completes normally with one more wait
  state (see *APB access*).

There is no other reset. The adaptive engine has a soft abort (ENGINE_CTRL.ABORT),
described below, which leaves the streaming path and all registers alone.

After reset every register holds its reset value, both banks of both beams hold
zero weights, zero exponent, zero shift and zero TTD, the alignment and
pre-steering delay lines hold zeros, the covariance engine is idle and both beams
are disabled.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 360 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset
   * - ``elem_valid``
     - in
     - 16
     - bit e is the valid of element lane e
   * - ``elem_data``
     - in
     - 1024
     - element e in bits ``[64e+63:64e]`` as {Q1, I1, Q0, I0}, 16 bits each,
       two's complement; sample 0 is the earlier one
   * - ``beam0_tvalid``
     - out
     - 1
     - AXI4-Stream valid of beam 0 (no ready)
   * - ``beam0_tdata``
     - out
     - 64
     - {Q1, I1, Q0, I0}, 16 bits each, sample 0 the earlier one
   * - ``beam0_tuser``
     - out
     - 4
     - {bank1, sat1, bank0, sat0}: per sample the saturation flag and the bank
       that formed it
   * - ``beam1_tvalid``, ``beam1_tdata``, ``beam1_tuser``
     - out
     - 1, 64, 4
     - beam 1, as beam 0
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - byte address; bits 1:0 are ignored
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - write byte strobes
   * - ``pprot``
     - in
     - 3
     - protection type
   * - ``prdata``
     - out
     - 32
     - read data, valid in the completing cycle of a read
   * - ``pready``
     - out
     - 1
     - transfer complete
   * - ``pslverr``
     - out
     - 1
     - transfer refused, valid in the completing cycle
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

When ``tvalid`` is low, ``tdata`` and ``tuser`` of that beam are zero.

Sample stream
-------------

Beats and positions
~~~~~~~~~~~~~~~~~~~

A beat is the set of 16 lanes in one cycle. It is valid when all 16 bits of
``elem_valid`` are high. When some but not all are high, the beat is dropped as a
gap and INT_STATUS.LANE_MISMATCH is set. A beat with no valid bit is a plain gap.
Gaps carry through the pipeline as cycles with ``tvalid`` low.

Every valid beat carries two samples per element. We number the samples of the
valid stream since reset by their position p (0, 1, 2, ...), lane 0 holding the
even position. All delay lines, snapshots and windows count positions, not cycles.

The sample counter is a separate 48-bit index used for swap scheduling and
reporting. It holds the index of the next valid sample. A valid beat takes indices
C and C + 1 for lanes 0 and 1 and advances the counter by two. The counter resets
to zero, wraps modulo 2^48 and can be preset by the host (COUNTER_LO, even values
only). The position p is not affected by a preset.

Timing of settings
~~~~~~~~~~~~~~~~~~

A setting written by an APB access taken in cycle t (see *APB access*) applies
to every beat that is on the lane ports in cycle t or later. This holds for calibration, alignment, beam enable, counter preset and
manual arm. Both samples of a beat always see the same settings.

Latency
~~~~~~~

If a valid beat is on the lane ports in cycle c, the output beat carrying the same
two positions is on the beam ports in cycle c + 18 (``AYB_LATENCY``) for both beams.
The latency is the same for every configuration, delay, gap pattern and swap. The
programmed delays are part of the response and not of the latency.

Element ingest
~~~~~~~~~~~~~~

Each element e has a calibration coefficient c_e = (cI, cQ) in Q2.14 (register
CAL, reset value 1.0) and an alignment delay A_e of 0 to 63 samples (register
ALIGN). For an input sample (I, Q) the calibrated sample is

* re = I cI - Q cQ and im = I cQ + Q cI, exact 33-bit sums,
* a = (sat16(rne(re, 14)), sat16(rne(im, 14))),

where rne(v, s) divides v by 2^s and rounds to the nearest integer with ties to the
even integer, and sat16 limits to -32768..32767. When either part of either sample
of a valid beat saturates, bit e of ELEM_SAT and INT_STATUS.ELEM_SAT are set.

The aligned stream is x_e[p] = a_e[p - A_e], with a_e[q] = 0 for q < 0. An odd
delay pairs samples of two different input beats. When A_e changes, the output
jumps to the new tap at once. The line keeps its contents.
Each aligned sample x_e[p] is formed once, with the A_e that applies to the beat
carrying position p. The pre-steering line and the snapshots hold samples as they
were formed, so after a change of A_e the older taps keep the old delay.

Pre-steering
~~~~~~~~~~~~

For beam b, the sample at position p is formed from the 64-entry space-time vector

  v_b[p][4e + k] = x_e[p - T_be - k],  e = 0..15, k = 0..3,

where T_be (0 to 15) is the TTD of element e in the bank that forms position p of
beam b. The space-time index i = 4e + k is used in the same order for weights,
constraints, quiescent weights and the covariance.

Combiner and output
~~~~~~~~~~~~~~~~~~~

Weights are 16-bit two's complement I and Q stored as {Q, I}. For the bank that
forms position p of beam b, with weights w_i, exponent E (two's complement, -32 to
31) and output shift SH (0 to 63):

* acc_re = sum over i of (w_re x_re + w_im x_im) and
  acc_im = sum over i of (w_re x_im - w_im x_re), exact (conj(w) times x),
* S = SH - E limited to 0..47 (a negative difference acts as 0, a larger one as 47),
* y = (sat16(rne(acc_re, S)), sat16(rne(acc_im, S))).

The real weight value is w_i 2^(E - 15), so a beam whose output shift is 15 has
unit gain. When either part of an output sample saturates, its ``tuser`` sat flag
is high and the beam's INT_STATUS.BEAMb_OVERFLOW is set. The ``tuser`` bank bit is
the index (0 or 1) of the bank that formed the sample.

A disabled beam (BEAM_CTRL.ENABLE low) drives ``tvalid`` low for every beat whose
enable was low when it was on the lane ports. Its delay lines and banks go on
working, so enabling it later gives correct output from the first valid beat.
Arms and swaps of a disabled beam act on its valid beats as if it were enabled.

Weight banks and swaps
----------------------

Banks
~~~~~

Each beam has bank 0 and bank 1. A bank holds 64 weights, the exponent E, the
output shift SH and 16 TTD values. One bank is live and the other is the shadow.
After reset bank 0 is live. A swap exchanges the roles for that beam alone and
leaves the contents as they are. The new shadow therefore holds the previous live
set until it is written.

The bank of every sample is decided once, when the beat is in the first stage
(the cycle after it was on the ports), and travels with the sample through TTD
select, weight select and the output shift. No output sample mixes two banks.

The roles of the banks change in the same way. If the swap beat (the beat that
carries the swap sample) is on the lane ports in cycle s, the swap is decided in
cycle s + 1. A read taken in cycle s + 1 or earlier still sees the old roles, so
LIVE_W, LIVE_SCALE and LIVE_TTD return the bank that stops being live and the
shadow registers return the bank that goes live. A read taken in cycle s + 2 or
later sees the new roles. BEAM_STATUS follows the same cycles (see *Beam
block*).

Manual swaps
~~~~~~~~~~~~

A manual beam (BEAM_CTRL.ADAPTIVE low) swaps when the host arms an index X. The
host writes ARM_HI (holding register) and then ARM_LO, which arms {ARM_HI, ARM_LO}.
The swap takes effect at the first valid sample, counted from the beat on the ports
in the arming cycle, whose index s satisfies (s - X) mod 2^48 < 2^47. If that
sample's index is not X (the index was already behind the counter, or a counter
preset skipped it), BEAMb_LATE is set along with BEAMb_SWAP. X may be odd: lane 0
of that beat still uses the old bank and lane 1 the new one. Re-arming a pending
swap replaces its index. An arm while the beam is adaptive is refused with
PSLVERR.

Automatic swaps
~~~~~~~~~~~~~~~

An adaptive beam swaps when the adaptive engine has written a complete result
(solved weights or the quiescent fallback) into its shadow. The scheduled point is
SWAP_OFFSET positions (0 to 28,800) after the position of the window's last
snapshot (lane 0 of the window-end beat). It is counted in valid samples from the
window end, so a counter preset does not move it. If the last shadow write of the
result completes in or before the cycle in which that sample's beat is on the
ports, the swap takes effect exactly there (lane 1 if the offset is odd).
Otherwise it takes effect at lane 0 of the first valid beat on the ports in the
cycle of that write or later, and BEAMb_LATE is set. With SWAP_OFFSET = 0 the new
weights are live from the beat of the last shadow write. A larger offset is the
host's choice, and with gaps in the stream it can put the swap later than 14,400
clocks after the window end.

Ownership of the shadow
~~~~~~~~~~~~~~~~~~~~~~~

* A manual beam's shadow belongs to the host. The adaptive engine never writes it.
* An adaptive beam's shadow belongs to the engine. A host write to SHADOW_SCALE,
  SHADOW_TTD or SHADOW_W of an adaptive beam is refused with PSLVERR and has no
  effect. Reads are always allowed.
* Setting ADAPTIVE hands the shadow to the engine at once and cancels a pending
  manual arm (BEAMb_ARM_CANCEL). An arm whose swap sample's beat is on the lane
  ports in the cycle of the write or later is cancelled, and one whose beat was
  on the ports in an earlier cycle has already swapped. A beam takes part in a
  solve only if it is adaptive when its window ends (see *Solve and result*), so
  a beam made adaptive during a solve is first written by the next one.
* Clearing ADAPTIVE hands the shadow to the host from the next cycle. Any result
  of a solve in flight for that beam and any pending automatic swap are discarded
  (BEAMb_DISCARD). Engine writes to that beam stop after the cycle of the clear.
  An engine write in the cycle of the clear is made and stays in the shadow, which
  may therefore be partly written. No automatic swap of that beam follows, even
  when the clear comes in the cycle of the beam's last shadow write. An automatic
  swap whose swap sample's beat is on the lane ports in the cycle of the clear or
  later is discarded, and one whose beat was on the ports in an earlier cycle has
  already been made.
* A bank stays referenced until the last sample tagged with it has passed stage 8
  (``AYB_STG_MUL``). A write to the shadow (by host or engine) is held off until
  then. For the host this shows as wait states. If the swap sample's beat is on
  the ports in cycle c, a shadow write taken in cycle c + 1 or earlier lands in
  the bank that goes live and is used from the swap sample on, and a later one is held, taken no earlier than cycle
  c + 9 and completes no earlier than cycle c + 10. SHADOW_BUSY is high in cycles
  c + 2 to c + 8.
* The engine's writes are never held in practice. A beam that takes part in a
  solve made its last swap at most 14,400 valid beats after the previous window
  end, and the window of this solve ends at least 16,320 valid beats after that
  window end. An adaptive beam cannot be armed, and a manual swap made before
  ADAPTIVE was set is over long before the write phase, which starts 13,613
  cycles after the window end. The hold of an engine write can therefore be
  reached only from inside the block (see *Weight solver*).
* The live bank can never be written. LIVE_W, LIVE_SCALE and LIVE_TTD read it.

Adaptive engine
---------------

Windows and snapshots
~~~~~~~~~~~~~~~~~~~~~

A snapshot is the unsteered space-time vector z[4e + k] = x_e[p - k] at lane 0
(even position p) of a valid beat. A window is 256 snapshots taken every 64 valid
beats (``AYB_SNAP_PERIOD``). The first snapshot of a window is the start beat
itself.

* Setting ENGINE_CTRL.RUN starts a window at the first valid beat on the ports in
  the cycle of the write or later. Further windows start every WIN_INTERVAL
  snapshot periods (270 to 1023, reset value 563), counted from the previous start
  beat in valid beats.
* Writing ENGINE_CTRL.SINGLE while RUN is low starts one window in the same way.
  It is ignored while RUN is high or a window or solve is in flight, and in a
  write that sets ABORT or writes RUN.
* No window starts while another window or its read-out is in flight. With the
  start beat of a window on the lane ports in cycle s and its window-end beat in
  cycle c, a start that would take a valid beat on the ports in cycles s + 1 to
  c + 402 takes the first valid beat on the ports in cycle c + 403 or later
  instead, and INT_STATUS.WINDOW_LATE is set. A start that meets no valid beat
  before cycle c + 403 is not late. With the documented interval range this
  occurs only when RUN is set while a single window or its read-out is in flight,
  by a write taken in cycles s + 1 to c + 402.
* An abort ends the read-out, so the rule above no longer holds after one. A RUN
  or SINGLE write taken after an abort in cycles c + 1 to c + 402 starts a window
  at the first valid beat on the ports in the cycle of the write or later, with
  no WINDOW_LATE. For example, an abort taken in c + 1 and RUN taken in c + 4
  start the window at the beat in c + 4.
* The window-end beat is the one carrying the 256th snapshot. The counter index of
  its lane 0 is recorded in WIN_END and WINDOW_END is set. With the window-end
  beat on the lane ports in cycle c, a WIN_END_LO read taken in cycle c + 2 or
  later returns the new index and one taken in c + 1 or earlier the previous
  one. WIN_END therefore changes one cycle before WINDOW_END reads set (c + 3).
  A WIN_END_HI read returns bits [47:32] of the index that the last WIN_END_LO
  read returned, so a pair of reads gives one index even across a window end.

The covariance of a window is R = sum over its snapshots of z z^H. Its 2,080
unique entries R[i][j], j = i + s mod 64 for s = 0..31 and every i, and
s = 32 for i < 32, are exact 48-bit sums. The estimator hands the finished window to
the solver and then starts afresh. The next window's first snapshots overwrite the
previous sums, so no state of a window reaches the next.

The sums of a window are complete at most 144 cycles after its window-end beat.
If that beat is on the lane ports in cycle c, the write-back of the last
accumulator row for the window's final snapshot pair is in cycle c + 144 or
earlier. The figure covers the six cycles until the last snapshot reaches the
estimator and the 64 reads and 64 write-backs of the pair on the one-port
accumulator RAM, each write-back at least three cycles after its read. It is
part of the adaptation time.

The estimator hands the sums over at a fixed cycle inside that figure. Its last
write-back is in cycle c + 141 or earlier, and the read-out of the sums to the
solver runs in cycles c + 142 to c + 403, whatever the data and the valid gaps,
unless an abort stops it. Without an abort the next window starts no earlier
than the last of these cycles (see the list above).

Beam configuration
~~~~~~~~~~~~~~~~~~

Each beam has a configuration in two copies, pending (written by the host) and
committed (used by the engine).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - format
   * - C, 64 x K
     - constraint matrix, entry (i, j) at CFG_C + 0x100 j + 4 i, {Q, I} 16-bit Q1.15
   * - f, K entries
     - responses, CFG_F + 4 j, {Q, I} 16-bit Q2.14
   * - K
     - number of constraints, 1 to 4
   * - TTD
     - 16 values of 4 bits, all equal for a commit to be accepted
   * - SH
     - output shift of solved and quiescent weights, 0 to 63
   * - quiescent set
     - 64 weights {Q, I} and exponent Eq, in the weight bank format

A write of 1 to CFG_COMMIT.COMMIT requests a commit. It is refused with PSLVERR if
the pending TTD values are not all equal or the beam's COMMIT_BUSY is set. This
holds while an earlier commit of the beam waits and while its copy runs, up to
the cycle in which it takes effect. A refused commit has no effect, and the
earlier commit keeps its copy start and the cycle in which it takes effect. An
accepted commit sets BEAM_STATUS.COMMIT_BUSY. From then until the commit takes
effect, any write with a non-zero PSTRB to that beam's pending configuration is
refused with PSLVERR (see *APB access* for PSTRB = 0000), so the committed set is exactly the one that stood at the request. CFG_COMMIT is
not part of the pending configuration, and a write of 0 to COMMIT is accepted
with no effect, also while COMMIT_BUSY is set.

Every solve has a configuration point, after which its constraint load starts.
It is the cycle of its window's start beat, or the cycle in which the previous
solve ends (see *Solve and result*) if that is later. A commit accepted in or
before the cycle of the point is taken by that solve, and the load waits for its
copy. A commit accepted after the point waits for the next point, or for the
engine to become idle if that comes first. A solve therefore uses one committed
configuration throughout.

The engine is idle when no window is due or in flight and no solve is in flight.
In detail:

* A write that sets RUN makes the engine busy from the next cycle, up to an abort
  (clearing RUN aborts as well).
* A SINGLE does not make the engine busy before its window starts. The engine is
  busy from the cycle after the window's start beat, so a commit accepted while
  a SINGLE waits for its start beat, or in the cycle of that beat, is started at
  once and taken by the solve of that window.
* A solve keeps the engine busy up to its end. The engine is idle again from the
  cycle after the end of a solve that made a shadow write, and from the cycle of
  the end of one that made none, unless a window is due or in flight.
* After an abort taken in cycle t, the engine is idle from cycle t + 1.

A commit takes effect when its copy into the committed store has finished. If
the copy starts in cycle k, the commit takes effect in cycle k + 256.
COMMIT_BUSY reads 1 from the cycle after the request up to cycle k + 256 and 0
from cycle k + 257, and INT_STATUS.BEAMb_COMMIT reads set from k + 258. The
pending copy then equals the committed one, so a later partial update changes
only the fields it writes. A commit request or pending-configuration write of
the beam taken in cycle k + 256 is still refused, and one taken in k + 257 is
accepted. The copy starts as follows:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - commit
     - copy starts in cycle k
   * - accepted in cycle t with the engine idle in t
     - t + 1
   * - waiting when the engine becomes idle in cycle x (at the end of a solve
       or after an abort)
     - x + 1
   * - waiting, and taken by the configuration point of a solve whose start
       beat is on the lane ports in cycle s
     - s + 4, or F + 3 if the write phase of the solve before ends in a cycle
       F >= s + 1

A waiting commit starts in the earlier of the cycles that the last two rows
give, so an abort never delays a copy that a configuration point has started.
No copy starts before cycle r + 256, with r the first cycle out of reset,
because the constraint store is cleared in the cycles before it. A commit
accepted with the engine idle therefore takes effect 257 cycles after the
request, or in cycle r + 512 at the latest if it was accepted during that clear.

Columns j >= K of C and entries j >= K of f never reach a result.

Solve and result
~~~~~~~~~~~~~~~~

For each window the engine converts R to floating point, adds the loading
rho (trace(R) / 64) to the diagonal, with rho = LOADING / 2^24, factors
R = L L^H once, and for each beam taking part solves

  w = R^-1 C (C^H R^-1 C)^-1 f

through Y = L^-1 C, G = Y^H Y, g = G^-1 f, u = Y g and L^H w = u. The weights are
normalized to 16 bits with a block exponent E and written with the committed TTD
and SH into the beam's shadow. The arithmetic, including the floating-point format
(sign, 7-bit exponent with bias 63, 24-bit fraction, round to nearest even, flush
to zero) and the order of every operation, is fixed in *Weight solver arithmetic* (number format and operators) and *Weight solver* (algorithm and order of operations).
The transaction-level model reproduces it bit for bit.

Every solved weight vector meets its constraints within the tolerance
``|c_j^H w - f_j| <= 2^(E - 8)`` for every j < K, with w the real weight values of
the 16-bit result. The engine checks every beam's 16-bit result against it
exactly before the write phase, and a beam that misses it falls back with cause 5
(see *Faults and fallback*).

The settings of a solve are taken at fixed cycles after its window-end beat. If
that beat is on the lane ports in cycle c:

* BEAM_CTRL.ADAPTIVE (participation) and SWAP_OFFSET count as written by
  accesses taken in cycle c + 1 or earlier. A later write applies from the next
  window. A beam whose ADAPTIVE is cleared in cycle c + 2 or later takes part and
  leaves after the cycle of the clear, with BEAMb_DISCARD.
* LOADING counts as written by accesses taken in cycle c + 142 or earlier, where
  the read-out starts. A later write applies from the next solve.

A WIN_INTERVAL write moves the next window start, which is still counted from the
previous start beat, and applies to every beat on the lane ports in the cycle
of the write or later. If the new interval is at or below the snapshot periods
already counted, the next window starts at the first of those valid beats whose
count of valid beats since the previous start beat is a whole number of snapshot
periods.

Note that c_j^H w = f_j makes the beam's response to the constraint vector c_j
equal to conj(f_j).

A solve ends in the cycle of its last shadow write, or in the cycle in which its
write phase ends if it makes no shadow write (see the schedule below). If the
last beam with writes still to come leaves the solve after its last shadow write
so far, the solve ends in the cycle of that clear of ADAPTIVE instead. This
occurs only when beam 1 leaves between the last write of beam 0 and its own
first write. SOLVE_DONE is set at the end of every solve, also when no beam took
part or every result was discarded. For ENGINE_CTRL.SINGLE the solve is in flight
up to the cycle before it ends, so a SINGLE taken in the cycle in which it ends,
or later, starts a window.

SOLVE_STATUS and SOLVE_CYCLES read the values of a solve from the cycle after
its write phase ends, and INT_STATUS.SOLVE_DONE, SOLVE_FAULT and BEAMb_FAULT
read set from the cycle after that. An abort taken in a cycle t from the end of
the solve up to the cycle before its write phase ends brings them forward, to
cycle t + 2 for the two registers and t + 3 for the status bits.

Two sets of beams are named in this section. They differ only when a beam leaves:

* The beams taking part are those adaptive at the window end (see the settings
  above). They set the schedule, the shadow writes and SOLVE_CYCLES, and a beam
  that leaves stops its writes from the cycle after the clear.
* The beams reported are those still taking part in the cycle in which the
  status is taken. That is the cycle in which the write phase ends, or cycle
  t + 1 for an abort taken in t that brings the status forward.

Only a reported beam has a non-zero cause field or sets BEAMb_FAULT. A beam whose
ADAPTIVE is cleared after the window end and before the cycle in which the
status is taken reads cause 0 and sets no BEAMb_FAULT, even when part or all of
its result, a quiescent fallback included, was written and swapped. A clear taken
in that cycle or later leaves its cause as it was. For example, with both beams
taking part the write phase ends in c + 13,746, so a clear of beam 0 taken in
c + 13,745 gives cause 0 and one taken in c + 13,746 keeps cause 2 of a Gram
fault. SHARED_FAULT, NONFINITE, the failing pivot and SOLVE_FAULT describe the
shared factorization and do not depend on either set.

SOLVE_CYCLES reports the clocks from the cycle in which the window-end beat was on
the ports to the cycle of the last shadow write of that solve. With no shadow
write it counts to the cycle in which the write phase ends. An aborted solve
leaves it unchanged. The schedule depends on nothing but the beams taking part
and the cycles in which beams leave. The data, faults, LOADING, valid gaps and
the clock at which the window started do not change it, so every solve in which
no beam leaves gives exactly the value of its set:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - beams taking part
     - SOLVE_CYCLES
   * - 0 and 1
     - 13,743
   * - 0
     - 13,677
   * - 1
     - 13,679
   * - none
     - 13,618

The engine writes the shadows in a write phase that starts in cycle c + 13,613,
with the window-end beat in cycle c. The phase gives each beam a slot, beam 0
first. Beam 1's slot starts in the cycle after the last cycle of beam 0's slot,
and the phase ends two cycles after the last cycle of beam 1's slot. Each write
fills one shadow word in one cycle, and a read of the shadow taken in the cycle
after the write returns the new word, and one taken in the cycle of the write the old word. If beam b's slot starts in cycle S:

.. list-table::
   :header-rows: 1
   :widths: 34 44 22

   * - beam b in its slot
     - shadow writes
     - last cycle of the slot
   * - takes part up to cycle S + 64 or later
     - weight i in cycle S + i (i = 0 to 63), then E, SH and the 16 TTD values
       together in S + 64
     - S + 65
   * - ADAPTIVE cleared in cycle t, with S <= t <= S + 63
     - weight i in cycle S + i for i = 0 to t - S
     - t + 2
   * - does not take part in cycle S (not adaptive at the window end, or
       ADAPTIVE cleared in S - 1 or earlier)
     - none
     - S + 1

When no beam leaves, beam 0's slot runs from c + 13,613 to c + 13,678, and beam
1's slot starts in c + 13,679, or in c + 13,615 if beam 0 does not take part.
The last shadow write of beam 0 is then in c + 13,677, and that of beam 1 in
c + 13,743 with beam 0 and in c + 13,679 alone. The write phase ends in
c + 13,746 with both beams, c + 13,682 with one of them and c + 13,618 with
none. These last writes are the cycles at which the automatic swap rule compares
the scheduled sample with the last write.

A beam that leaves during the write phase shortens it, and beam 1's writes move
earlier. For example, if ADAPTIVE of beam 0 is cleared in cycle c + 13,632, beam
0 keeps the new weights 0 to 19, its slot ends in c + 13,634, beam 1 writes its
weights from c + 13,635 and its scale in c + 13,699, and SOLVE_CYCLES reads
13,699. A swap holds the shadow writes of its beam for a few cycles, but a beam
that takes part is swapped only before the window-end beat or after its own last
write. None of its writes is held, so the schedule is exact.

Faults and fallback
~~~~~~~~~~~~~~~~~~~

* A pivot of the shared factorization that is not positive, or any non-finite
  value in it, is a shared fault. Every beam taking part gets its committed
  quiescent set (weights, Eq, SH, TTD) written to its shadow in place of a
  solution, up to the cycle in which it leaves, and the swap goes ahead as
  scheduled. SOLVE_STATUS gives the failing pivot index, INT_STATUS.SOLVE_FAULT
  is set. The cause field of every reported beam (see *Solve and result*) reads
  1 and BEAMb_FAULT stays clear. NONFINITE is set when a
  value of the shared factorization is not finite, which includes the reciprocal
  of a zero pivot.
* A fault in beam b's own constraint solve, back substitution or normalization
  (a Gram pivot that is not positive, a non-finite value, an exponent outside
  -32..31 or SH - E outside 0..47, or a 16-bit result that misses the constraint
  tolerance of *Solve and result*) falls back for beam b alone. If beam b is
  reported, BEAMb_FAULT is set with its cause.
* A dead element with zero loading gives an exactly zero pivot and so falls back
  deterministically.

Abort
~~~~~

Writing ENGINE_CTRL.ABORT, or clearing RUN, stops the current window and any solve
within 8 cycles and discards their results and any pending automatic swaps. The
live banks are not touched. A window-end beat on the lane ports in the cycle of
the abort or later ends no window, so WIN_END keeps its value and WINDOW_END is
not set. One on the ports in the cycle before the abort ends its window as usual
(WIN_END and WINDOW_END), and the abort then discards the solve of that window,
which sets no SOLVE_DONE. A solve that has ended (see *Solve and result*) in
the cycle of the abort or earlier is not discarded. SOLVE_STATUS, SOLVE_CYCLES
and SOLVE_DONE take its values as usual, and only an automatic swap whose swap
sample's beat is on the lane ports in the cycle of the abort or later is
discarded. An abort in the cycle of the last shadow write therefore keeps the
solve and discards its swap. Engine writes to the shadows stop after the cycle
of the abort. A shadow write that the schedule in *Solve and result* places in
the cycle of the abort or earlier is made, and none after it, so an aborted
solve leaves each shadow with exactly the words scheduled up to the abort. The
next solve rewrites them. ABORT_DONE is set when the
engine is idle. A commit that was waiting then takes effect, whatever the value
of RUN. After an abort no
window starts until RUN is set again from 0, or SINGLE is written with RUN low.
RUN keeps its written value. Such a restart is not deferred behind the window or
read-out that the abort stopped. It starts a window at once and sets no
WINDOW_LATE (see *Windows and snapshots*).

APB access
----------

PREADY, PRDATA and PSLVERR are driven from flops, so nothing on the APB inputs
reaches an output in the same cycle. We call the cycles of a transfer in which
PSEL and PENABLE are both high its access cycles. PREADY is never high in the
first access cycle, so every access has at least one wait state.

The block takes every access in exactly one of its access cycles, called the
cycle t of the access. In t a write changes state, a read samples the data it
returns, and a refused access is refused. The access completes (PREADY high) in
cycle c = t + 1, or c = t + 2 for a read whose data comes from the weight bank or
the configuration store. The wait states of an access are c minus its first
access cycle. Everywhere else in this document, the cycle of an access, of a
write or of a request means its cycle t.

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - access
     - taken in (t)
     - wait states
   * - every refused access (unmapped address, read-only register, PPROT[0] low,
       bad PSTRB, shadow not owned, refused commit or arm, pending write with a
       non-zero PSTRB while COMMIT_BUSY, out-of-range value), whatever its address
     - first access cycle
     - 1
   * - read of a register of the global block other than COUNTER_LO and
       COUNTER_HI, of the element block, BEAM_CTRL or BEAM_STATUS
     - first access cycle
     - 1
   * - write to any register or field outside CFG_QW, CFG_C and the shadow
     - first access cycle
     - 1
   * - read of COUNTER_LO, COUNTER_HI, ARM_LO, ARM_HI, SHADOW_SCALE,
       SHADOW_TTD_LO, SHADOW_TTD_HI, SHADOW_W, LIVE_SCALE, LIVE_TTD_LO,
       LIVE_TTD_HI, LIVE_W, CFG_COMMIT, CFG_K, CFG_SCALE, CFG_TTD_LO, CFG_TTD_HI
       or CFG_F
     - first access cycle
     - 2
   * - write to SHADOW_SCALE, SHADOW_TTD_LO, SHADOW_TTD_HI or SHADOW_W
     - first access cycle in which the beam's shadow is not held
     - 1 to 13
   * - write to CFG_QW or CFG_C
     - first access cycle that is not in the clear of the constraint RAMs
     - 1 to 257
   * - read of CFG_QW or CFG_C
     - first access cycle that is neither in the clear nor in a commit copy of
       the beam
     - 2 to 511

* A write with PSTRB = 0000 is timed as a write, whether it is accepted or
  refused.
* A shadow write is held only when it is accepted and its PSTRB is not 0000. The
  shadow of a beam is held in cycles s + 2 to s + 8 after a swap of that beam
  whose swap sample's beat is on the lane ports in cycle s (see *Ownership of the
  shadow*), which is when SHADOW_BUSY reads high. A write taken in cycle s + 1 or
  earlier lands in the bank that goes live and is used from the swap sample on. A held write is taken in the first
  cycle after the hold, which is s + 9 unless a later swap of the beam extends
  the hold. A write waits at most 8 wait states for one swap. It can wait for two,
  and then takes up to 13, only when the host armed the second swap in the cycle
  in which the first was decided. A third swap cannot follow, because it would
  need an arm while the write is held.
* The constraint RAMs of both beams are cleared in cycles r to r + 255, with r
  the first cycle out of reset. The RAM of beam b is busy with a commit copy in
  cycles k to k + 256 of every commit of beam b, with k the cycle in which the
  copy starts (see *Beam configuration*). An accepted write to CFG_QW or CFG_C
  waits only for the clear, because a copy always runs under COMMIT_BUSY, which
  refuses it. A read waits for both. Nothing else delays these accesses. The
  engine reads only the committed copy, so its own reads never delay the host,
  and a copy of one beam does not delay an access to the other.
* Once the clear has ended, a read waits for one copy at most, because a beam
  has one commit in flight at a time and no new one can be requested while the
  read is held. A read whose first access cycle is k completes in k + 259, with
  259 wait states.
  Only a read that starts in the clear can wait for the clear and then for the
  copy of a commit accepted in it, which starts in cycle r + 256. That read is
  taken in r + 513 and completes in r + 515. The commit is taken in cycle r + 1
  at the earliest, so the first access cycle of the read is r + 4 or later and
  it has 511 wait states at most.
* PREADY is high for exactly one cycle per access, its completing cycle. PRDATA
  and PSLVERR are zero in every other cycle. PRDATA is zero for a write and for a
  refused read. The next transfer starts with its setup phase as APB4 requires.
* While the block is in reset, including the synchronizer's release cycle,
  PREADY is low. An access in progress when reset is asserted is abandoned. An
  access whose first access cycle is the first cycle out of reset completes
  with one wait state more than the table above gives, because the port opens
  one cycle after the block leaves reset and the access is taken in the second
  cycle out of reset. An access to CFG_C or CFG_QW is the exception, because it
  waits for the clear after reset and completes when the clear allows, as
  below, with no further wait state. If the host keeps PSEL and PENABLE high
  through the reset, the first cycle out of reset counts as the first access
  cycle.
* Writes need PPROT[0] high (privileged). An unprivileged write is refused with
  PSLVERR on every address, including CFG_C and CFG_QW, with one wait state. Reads are allowed for every PPROT. PPROT[2:1] are ignored.
* PSTRB: registers and flop-backed windows update only the bytes whose strobe is
  set. Command registers (COUNTER_LO, ARM_LO, CFG_COMMIT, ENGINE_CTRL) and the RAM
  windows (CFG_C, CFG_QW) take a write only with PSTRB = 1111 and refuse any
  other non-zero pattern with PSLVERR. A write with PSTRB = 0000 changes nothing.
  It is refused only for an unmapped address, a read-only register, a shadow
  that the host does not own, or PPROT[0] low. A pending-configuration write
  with PSTRB = 0000 while COMMIT_BUSY is accepted and changes nothing.
* The limits of WIN_INTERVAL, SWAP_OFFSET and CFG_K apply to the field value that
  the write would leave after byte merging. Bits outside the field are ignored.
* PSLVERR is returned, and the access has no effect, for an unmapped address, a
  write to a read-only register, a refused ownership, a refused commit or arm, a
  pending-configuration write with a non-zero PSTRB while COMMIT_BUSY, and every out-of-range value
  listed with the registers. A refused read returns zero.

Registers
---------

All registers are 32 bits. Unused bits read as zero and ignore writes. Offsets are
bytes. RW registers read back what was written.

Global block
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 10 58

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x41594246
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - major [31:16], minor [15:0]
   * - 0x008
     - ENGINE_CTRL
     - RW
     - 0
     - RUN [0]; SINGLE [1] and ABORT [2] act on writing 1 and read as 0.
       Writing RUN = 0 while RUN is 1 acts as ABORT; writing RUN = 0 while RUN is
       0 has no effect. A write that sets ABORT and RUN together aborts and starts
       no window, and RUN reads 1.
   * - 0x00C
     - ENGINE_STATUS
     - RO
     - 0
     - WINDOW [0], READOUT [1], SOLVE [2], WRITE [3] (engine writing shadows)
   * - 0x010
     - INT_STATUS
     - W1C
     - 0
     - sticky event bits, listed below
   * - 0x014
     - INT_ENABLE
     - RW
     - 0
     - one enable per INT_STATUS bit
   * - 0x018
     - COUNTER_LO
     - RW
     - 0
     - read: counter [31:0], and latches [47:32] for COUNTER_HI. A read that
       is taken in cycle t returns the index that a valid beat on the lane ports
       in cycle t - 1 takes or would take. Write: loads {COUNTER_HI holding
       register, value}; an odd value is refused
   * - 0x01C
     - COUNTER_HI
     - RW
     - 0
     - read: latched counter [47:32] in [15:0]. Write: holding register [15:0]
   * - 0x020
     - ELEM_SAT
     - W1C
     - 0
     - sticky ingest saturation per element [15:0]
   * - 0x024
     - WIN_INTERVAL
     - RW
     - 563
     - snapshot periods between window starts [9:0]; a value below 270 is refused
   * - 0x028
     - SWAP_OFFSET
     - RW
     - 28800
     - samples from window end to automatic swap [14:0]; a value over 28,800 is
       refused
   * - 0x02C
     - LOADING
     - RW
     - 0
     - loading ratio rho, UQ8.24
   * - 0x030
     - WIN_END_LO
     - RO
     - 0
     - index of the last window end [31:0], latches [47:32]
   * - 0x034
     - WIN_END_HI
     - RO
     - 0
     - latched [47:32] in [15:0]
   * - 0x038
     - SOLVE_STATUS
     - RO
     - 0
     - SHARED_FAULT [0], BEAM0_FAULT [1], BEAM1_FAULT [2], NONFINITE [3],
       failing pivot [13:8], beam 0 cause [19:16], beam 1 cause [23:20]; updated
       at the end of each solve
   * - 0x03C
     - SOLVE_CYCLES
     - RO
     - 0
     - clocks from the window-end beat to the last shadow write of the last
       finished solve, a constant for each set of beams taking part (see *Solve
       and result*)

Beam fault causes: 0 none, 1 shared fault, 2 Gram pivot, 3 non-finite value,
4 exponent or shift out of range, 5 constraint tolerance missed. A beam has the
first of these that applies.

The fields of ENGINE_STATUS read 1 in the cycles below, counted in the cycles in
which the reads are taken. The start beat of a window is on the lane ports in
cycle s and its window-end beat in cycle c.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - reads 1
   * - WINDOW
     - from cycle s + 2 up to cycle c + 141
   * - READOUT
     - in the cycles of the read-out (see *Windows and snapshots*)
   * - SOLVE
     - from cycle c + 3 up to the cycle before the solve ends (see *Solve and
       result*)
   * - WRITE
     - from the first cycle of the write phase up to the last cycle of beam 1's
       slot, two cycles before the phase ends (see *Solve and result*), also
       when no beam takes part

Several fields can read 1 in the same cycle, for example WINDOW and SOLVE in
cycles c + 3 to c + 141. After an abort taken in cycle t every field reads 0
from cycle t + 2 until the next window starts.

Element block
~~~~~~~~~~~~~

Element e (0 to 15) at 0x100 + 8 e.

.. list-table::
   :header-rows: 1
   :widths: 8 12 6 14 60

   * - offset
     - name
     - type
     - reset
     - fields
   * - +0x0
     - CAL
     - RW
     - 0x00004000
     - I [15:0], Q [31:16], Q2.14
   * - +0x4
     - ALIGN
     - RW
     - 0
     - alignment delay [5:0]

Beam block
~~~~~~~~~~

Beam b (0 or 1) at 0x1000 (b + 1).

.. list-table::
   :header-rows: 1
   :widths: 10 16 6 8 60

   * - offset
     - name
     - type
     - reset
     - fields
   * - +0x000
     - BEAM_CTRL
     - RW
     - 0
     - ENABLE [0], ADAPTIVE [1]. Setting ADAPTIVE (0 to 1) is refused while the
       committed TTD values are unequal (which cannot occur while every commit
       with unequal values is refused)
   * - +0x004
     - BEAM_STATUS
     - RO
     - 0x10
     - LIVE [0] live bank, ARMED [1], AUTO [2] automatic swap pending,
       COMMIT_BUSY [3], HOST_OWNS [4], SHADOW_BUSY [5] shadow still referenced
   * - +0x008
     - ARM_LO
     - RW
     - 0
     - write arms {ARM_HI, value}; read gives bits [31:0] of the last accepted
       arm, also after its swap
   * - +0x00C
     - ARM_HI
     - RW
     - 0
     - holding register [15:0]
   * - +0x010
     - SHADOW_SCALE
     - RW
     - 0
     - shadow exponent E [5:0], shadow output shift SH [13:8]; host owns
   * - +0x014
     - SHADOW_TTD_LO
     - RW
     - 0
     - shadow TTD of element e (0 to 7) in [4e+3:4e]; host owns
   * - +0x018
     - SHADOW_TTD_HI
     - RW
     - 0
     - elements 8 to 15; host owns
   * - +0x020
     - LIVE_SCALE
     - RO
     - 0
     - live E [5:0] and SH [13:8]
   * - +0x024
     - LIVE_TTD_LO
     - RO
     - 0
     - live TTD, elements 0 to 7
   * - +0x028
     - LIVE_TTD_HI
     - RO
     - 0
     - live TTD, elements 8 to 15
   * - +0x030
     - CFG_COMMIT
     - RW
     - 0
     - COMMIT [0] acts on writing 1, reads as 0
   * - +0x034
     - CFG_K
     - RW
     - 1
     - pending K [2:0]; a value outside 1 to 4 is refused
   * - +0x038
     - CFG_SCALE
     - RW
     - 0
     - pending quiescent exponent Eq [5:0], pending output shift SH [13:8]
   * - +0x03C
     - CFG_TTD_LO
     - RW
     - 0
     - pending TTD, elements 0 to 7
   * - +0x040
     - CFG_TTD_HI
     - RW
     - 0
     - pending TTD, elements 8 to 15
   * - +0x050
     - CFG_F[j]
     - RW
     - 0
     - pending response j (0 to 3) at +0x050 + 4 j, I [15:0], Q [31:16]
   * - +0x100
     - SHADOW_W[i]
     - RW
     - 0
     - shadow weight i at +0x100 + 4 i, I [15:0], Q [31:16]; host owns
   * - +0x200
     - LIVE_W[i]
     - RO
     - 0
     - live weight i at +0x200 + 4 i
   * - +0x300
     - CFG_QW[i]
     - RW
     - 0
     - pending quiescent weight i at +0x300 + 4 i, RAM
   * - +0x400
     - CFG_C[j][i]
     - RW
     - 0
     - pending constraint entry (i, j) at +0x400 + 0x100 j + 4 i, RAM

The fields of BEAM_STATUS read 1 in the cycles given below, counted in the
cycles in which the reads are taken. A swap beat is on the lane ports in cycle
s, and the window-end beat of a solve in cycle c.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - reads 1
   * - LIVE
     - while bank 1 is live. A swap changes it for reads from cycle s + 2.
   * - ARMED
     - from the cycle after an accepted ARM_LO write up to cycle s + 1 of the
       swap beat that it fires, or up to cycle a + 1 if ADAPTIVE is set in cycle
       a. An arm written in cycle s + 1 stays pending after that swap.
   * - AUTO
     - for a beam that takes part in a solve, from cycle c + 3 up to cycle s + 1
       of its automatic swap beat. This includes the whole solve, before the
       beam's last shadow write. After an abort or a clear of ADAPTIVE taken in
       cycle t, AUTO reads 0 from cycle t + 2.
   * - COMMIT_BUSY
     - from the cycle after an accepted commit up to the cycle in which the
       commit takes effect (see *Beam configuration*)
   * - HOST_OWNS
     - while ADAPTIVE is clear, from the cycle after the write that clears it up
       to the cycle of the write that sets it
   * - SHADOW_BUSY
     - in cycles s + 2 to s + 8 (see *Ownership of the shadow*)

A read of AUTO in cycle c + 1 or c + 2 returns the value before the window end,
which is 0 because the automatic swap of the solve before has been made by then.

Interrupts
~~~~~~~~~~

Each bit of INT_STATUS is set by the event in the table and reads set from the
cycle in the last column. A write of 1 to the bit taken in the cycle before that
leaves it set, and one taken in that cycle or later clears it. The ELEM_SAT
register sets its bits in the same cycles as INT_STATUS.ELEM_SAT.

.. list-table::
   :header-rows: 1
   :widths: 8 22 48 22

   * - bit
     - name
     - set when
     - reads set from
   * - 0
     - LANE_MISMATCH
     - some but not all lane valids are high in cycle c
     - c + 2
   * - 1
     - ELEM_SAT
     - an ingest sample of the valid beat on the lane ports in cycle c saturates
     - c + 5
   * - 2, 3
     - BEAM0_OVERFLOW, BEAM1_OVERFLOW
     - an output sample of the beam saturates, in the beat on the beam ports in
       cycle o
     - o + 1
   * - 4, 5
     - BEAM0_SWAP, BEAM1_SWAP
     - the beam's banks swap, with the swap beat on the lane ports in cycle s
     - s + 3
   * - 6, 7
     - BEAM0_LATE, BEAM1_LATE
     - a swap took effect after its index, swap beat in cycle s
     - s + 3
   * - 8
     - WINDOW_END
     - a window ends, with the window-end beat on the lane ports in cycle c
     - c + 3
   * - 9
     - SOLVE_DONE
     - a solve has written its last result
     - see *Solve and result*
   * - 10
     - SOLVE_FAULT
     - the shared factorization faulted
     - as SOLVE_DONE
   * - 11, 12
     - BEAM0_FAULT, BEAM1_FAULT
     - the beam's own solve faulted
     - as SOLVE_DONE
   * - 13, 14
     - BEAM0_DISCARD, BEAM1_DISCARD
     - a result or automatic swap was discarded because ADAPTIVE was cleared in
       cycle t
     - t + 3
   * - 15, 16
     - BEAM0_ARM_CANCEL, BEAM1_ARM_CANCEL
     - a manual arm was cancelled by setting ADAPTIVE in cycle t
     - t + 3
   * - 17, 18
     - BEAM0_COMMIT, BEAM1_COMMIT
     - a commit took effect in cycle e (see *Beam configuration*)
     - e + 2
   * - 19
     - ABORT_DONE
     - an abort taken in cycle t has finished
     - t + 4
   * - 20
     - WINDOW_LATE
     - a window start was deferred behind the read-out, to the start beat on
       the lane ports in cycle s
     - s + 3

BEAMb_DISCARD is set only when a result or an automatic swap was actually
discarded. ``irq`` is high while (INT_STATUS & INT_ENABLE) is not zero.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - host write to a shadow in the cycles after its swap
     - held with wait states until the bank is free, then taken (no earlier than
       cycle c + 9, completing no earlier than c + 10)
   * - host write to the shadow of an adaptive beam
     - refused with PSLVERR, no effect
   * - read of a bank register or BEAM_STATUS in the cycle after a swap beat
     - sees the roles before the swap, and a read one cycle later sees the new
       ones
   * - arm and swap of the same beam in one cycle
     - the swap decided in that cycle uses the index armed before; the new arm is
       pending afterwards for the new shadow
   * - re-arm while armed
     - the new index replaces the old one
   * - counter preset while a manual swap is armed
     - the swap fires at the first sample at or past the index in the modular
       sense, late if the index was skipped
   * - counter preset while an automatic swap is scheduled
     - no effect on the swap, which counts samples from the window end
   * - counter preset in the cycle of a valid beat
     - the preset wins: that beat takes the written value X for lane 0, and the
       next valid beat takes X + 2
   * - swap index on a window's last snapshot
     - the window-end beat uses the old bank (or the new one from the swap sample
       on); the covariance is unsteered, so the window sums do not depend on it
   * - setting ADAPTIVE while a manual arm is pending
     - the arm is cancelled, BEAMb_ARM_CANCEL
   * - clearing ADAPTIVE during a solve or its bank write
     - the host owns the shadow from the next cycle, engine writes to that beam
       stop after the cycle of the clear, the result and the automatic swap are
       discarded, BEAMb_DISCARD
   * - setting ADAPTIVE during a solve
     - the beam takes part from the next window end
   * - commit while a solve runs
     - waits for the next configuration point, COMMIT_BUSY set
   * - commit while a SINGLE waits for its start beat, or in the cycle of that
       beat
     - the engine is idle, so the copy starts in the next cycle, and the solve of
       that window takes the commit
   * - commit after the start beat of a window, with the engine idle before it
     - the solve of that window uses the earlier set, and the commit takes effect
       at the next configuration point or when the engine is idle after the solve
   * - setting ADAPTIVE in the cycle of an armed swap beat
     - the arm is cancelled, BEAMb_ARM_CANCEL, no swap
   * - clearing ADAPTIVE in the cycle of an automatic swap beat of that beam
     - the swap is discarded, BEAMb_DISCARD, and the live bank stays; a swap whose
       beat was on the ports one cycle earlier has been made
   * - clearing ADAPTIVE in the cycle of an engine write to that beam
     - the write is made and is the beam's last; if it was the beam's last shadow
       write of the solve, the result stays in the shadow, no automatic swap
       follows and BEAMb_DISCARD is set
   * - ADAPTIVE, SWAP_OFFSET or LOADING written just after a window end
     - counts for that window up to cycle c + 1 (ADAPTIVE, SWAP_OFFSET) or
       c + 142 (LOADING) after the window-end beat in c, and from the next one
       after that
   * - pending-configuration write while COMMIT_BUSY
     - refused with PSLVERR, except with PSTRB = 0000, which is accepted and
       changes nothing
   * - commit of a beam while an earlier commit of it waits or copies
       (COMMIT_BUSY), copy starting in cycle k
     - refused with PSLVERR and no effect, and the earlier commit is unchanged.
       A request taken in k + 256 is refused and one taken in k + 257 accepted
   * - write of 0 to CFG_COMMIT while COMMIT_BUSY
     - accepted, no effect
   * - host access to CFG_C or CFG_QW while the clear after reset or a commit
       copy uses that RAM
     - wait states until the clear or copy ends; order between them is the
       engine's first
   * - host access to CFG_C or CFG_QW while the engine reads the committed
       configuration
     - no wait state added, the engine reads only the committed copy
   * - RUN set while a single window or its read-out is in flight (window-end
       beat in cycle c), with no abort taken since
     - the first window of the run starts at the first valid beat on the ports
       in cycle c + 403 or later, with WINDOW_LATE if a valid beat was passed
       over. A RUN write taken in c + 403 or later starts at once
   * - RUN set or SINGLE written after an abort taken in cycles c + 1 to c + 402
       (window-end beat in cycle c)
     - the window starts at the first valid beat on the ports in the cycle of
       the write or later, with no WINDOW_LATE, because the abort ended the
       read-out
   * - WIN_END_LO read next to a window end (window-end beat in cycle c)
     - a read taken in c + 1 or earlier returns the previous index, one taken
       in c + 2 or later the new one
   * - abort next to a window-end beat on the lane ports in cycle c
     - an abort taken in cycle c or earlier ends no window (WIN_END unchanged, no
       WINDOW_END), and one taken in c + 1 lets the window end (WIN_END,
       WINDOW_END) and discards its solve, with no SOLVE_DONE
   * - abort during a bank write
     - the shadow write scheduled in the cycle of the abort is the last one made,
       no swap follows and the live bank stays
   * - abort in or after the cycle in which a solve ends
     - the solve sets SOLVE_DONE and its status, a swap not yet on the ports is
       discarded
   * - SINGLE in the last cycles of a solve
     - ignored before the cycle in which the solve ends, taken from that cycle on
   * - reset during a solve
     - the whole block returns to its reset state
   * - INT_STATUS clear in the cycle before its bit reads set
     - the bit stays set
