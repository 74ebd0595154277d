Weight solver
=============

The weight solver turns the covariance of a finished window into two beams of
16-bit weights. It reads the 2,080 unique sums from the estimator, converts them
to floating point, adds the diagonal loading and factors the loaded matrix once.
The constraint columns of both beams are carried through the same sweeps, so the
forward substitution costs no extra pass. Each beam then solves its own 4 x 4
constraint system, runs a back substitution and is normalized to a block exponent
before it is written into its shadow bank.

We use the square-root-free form of the Cholesky factorization,
A = L' D L'^H with L' unit lower triangular and D diagonal. With L = L' D^(1/2)
this is the factorization R = L L^H of the interface specification, and every
quantity there has a direct counterpart here:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - interface specification
     - this document
   * - Y = L^-1 C
     - Z = L'^-1 C, Y = D^(-1/2) Z
   * - G = Y^H Y
     - G = Z^H D^-1 Z
   * - u = Y g, L^H w = u
     - T = Z g, L'^H w = D^-1 T

The form needs one reciprocal pivot per column and no scaling of stored entries,
so the matrix store is written only by updates.

Operators and notation
----------------------

The operators are those of *Weight solver arithmetic*. Each one rounds its result
as described there.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - name
     - operator
   * - MUL(a, b)
     - ``ayb_fp_mul``
   * - ADD(a, b)
     - ``ayb_fp_add`` with ``sub`` low
   * - CMS(acc, x, y)
     - ``ayb_fp_cmsub`` with ``conj_y`` low, acc - x y
   * - CMSC(acc, x, y)
     - ``ayb_fp_cmsub`` with ``conj_y`` high, acc - x conj(y)
   * - RSQ(a)
     - ``ayb_fp_rsqrt``
   * - CVT(v, s)
     - ``ayb_fp_from_fixed`` with value v (sign extended to 56 bits) and scale s
   * - FIX(a, s)
     - ``ayb_fp_to_fixed16`` with shift s

Further notation:

* Complex values are pairs (re, im) of floats. 0 is the encoding 0x00000000 in
  both parts.
* -x inverts the sign bit of both parts of x, including zeros. conj(x) inverts
  the sign bit of the imaginary part only. Both are exact and need no operator.
* (q, 0) is the complex value with real part q and imaginary part 0.
* re(x) is the real part of x. A real value d used as an accumulator is the pair
  (d, 0), and only the real part of the result is kept.
* A float is non-finite when its exponent field is 127. A pivot is good when it is
  finite, not zero and its sign bit is clear.

The matrix size is N = 64 and the space-time index runs 0..63. Beam b owns
constraint columns 4b..4b + 3 of the right-hand side, so column c = 4b + k is
constraint k of beam b.

Input conversion
----------------

The estimator gives R[p][q] for the unordered pair {p, q} exactly once, as the
entry of row t at distance s, with (p, q) = (t, t + s mod 64), s = 1..32, and
s = 32 only for t < 32. We keep every off-diagonal pair in exactly this orientation
for the whole solve and call V[t][s] the stored value. Because V[t][s] stands for
A[t][t + s mod 64], a value of the lower triangle is

* A[p][q] = V[p][q - p + 64] when p - q > 32 (the pair is stored as row p),
* A[p][q] = conj(V[q][p - q]) when p - q <= 32 (the pair is stored as row q).

The pair p - q = 32 is stored only as row q < 32, so the second rule covers it.

Conversion of the sums, with a fixed scale of 2^-32:

* V[t][s] = (CVT(R_re, -32), CVT(R_im, -32)) for every stored pair.
* R0[p] = CVT(re R[p][p], -32) for the diagonal. The imaginary part of a diagonal
  sum is zero and is not read.

Loading:

1. S = sum over p of re R[p][p], exact in 56-bit two's complement.
2. M = CVT(S, -38), the mean diagonal with the same scale as the entries.
3. RHO = CVT(LOADING, -24), with the register zero extended.
4. LAM = MUL(RHO, M).
5. D[p] = ADD(R0[p], LAM) for every p.

Constraints and responses of beam b, with K = K_b:

* B[i][4b + k] = (CVT(C_re[i][k], -15), CVT(C_im[i][k], -15)) for k < K, and 0
  for k >= K.
* F_b[k] = (CVT(f_re[k], -14), CVT(f_im[k], -14)) for k < K, and 0 for k >= K.

Factorization
-------------

The factorization runs sweeps j = 0..63 in order. Sweep j uses the column values

* a[p] = A[p][j] for p > j, read with the rules above from the values that the
  earlier sweeps left,
* Z[c] = B[j][c] for c = 0..7, as the earlier sweeps left them,

and the reciprocal pivot Q[j] together with the scaled values n[p] of the pivot
step below. Sweep j does, with n and a of column j:

1. Pivot. If D[j] is not good, the solve has a shared fault at pivot j.
   Q[j] = MUL(RSQ(D[j]), RSQ(D[j])), the square of one RSQ result.
2. Scaling. n[p] = CMS(0, a[p], (Q[j], 0)) for p > j, and
   zq[c] = CMS(0, Z[c], (Q[j], 0)) for c = 0..7. These are the negated products
   -a[p] Q[j] and -Z[c] Q[j].
3. Matrix update, for every stored pair with both indices above j. For the stored
   value V of A[p][q] (orientation as stored, p and q > j):
   V = CMSC(V, n[p], -a[q]).
4. Diagonal update, for p > j: D[p] = re CMSC((D[p], 0), n[p], -a[p]).
5. Right-hand side update, for p > j and c = 0..7:
   B[p][c] = CMS(B[p][c], n[p], -Z[c]).
6. Gram update, for each beam b and 0 <= k <= l <= 3:
   G_b[k][l] = CMSC(G_b[k][l], zq[4b + l], Z[4b + k]). G_b starts at 0 before
   sweep 0.

Every stored value receives its updates in sweep order, and every operation
depends only on values of earlier sweeps or of steps 1 and 2 of the same sweep, so
the order in which the lanes issue the operations of a sweep does not change any
result. Note that step 3 uses the stored orientation: the update of V[t][s] takes
n of index t and a of index t + s mod 64 even where that is the upper triangle.

After sweep 63, B[j][c] holds Z = L'^-1 C, Q[j] = 1 / D[j] of the pivots and G_b
holds Z_b^H D^-1 Z_b, the Gram matrix of beam b.

Constraint solve
----------------

Each beam taking part solves G_b g = F_b with the same square-root-free method
on a 4 x 4 matrix H. We drop the index b. The lower triangle of H is built from G
with the padding for K < 4:

* H[l][l] = re G[l][l] for l < K, and 1.0 (0x3F000000) for l >= K.
* H[l][k] = conj(G[k][l]) for k < l < K, and 0 when l >= K.
* z[k] = F[k].

Then, for k = 0..3 in order:

1. If H[k][k] is not good, beam b has a Gram pivot fault.
   P[k] = MUL(RSQ(H[k][k]), RSQ(H[k][k])).
2. m[l] = CMS(0, H[l][k], (P[k], 0)) for l = k + 1..3.
3. For l = k + 1..3 and then i = l..3: H[i][l] = CMSC(H[i][l], m[i], -H[l][k]),
   keeping only the real part when i = l.
4. z[l] = CMS(z[l], m[l], -z[k]) for l = k + 1..3.

Back substitution, for k = 3 down to 0:

1. s = z[k].
2. s = CMSC(s, g[l], H[l][k]) for l = 3 down to k + 1.
3. g[k] = (MUL(P[k], re s), MUL(P[k], im s)).

The H[l][k] of step 2 are the values that the factorization left below the
diagonal (after their own updates in earlier steps, never scaled).

Weights
-------

For each beam b taking part:

1. T[p] = CMS(CMS(CMS(CMS(0, B[p][4b], -g[0]), B[p][4b + 1], -g[1]),
   B[p][4b + 2], -g[2]), B[p][4b + 3], -g[3]) for every p, that is T = Z_b g
   accumulated in column order.
2. Back substitution, for i = 63 down to 0:

   * w[i] = (MUL(Q[i], re T[i]), MUL(Q[i], im T[i])),
   * then for every p < i, T[p] = CMS(T[p], w[i], V[p][i - p]) when
     i - p <= 32 (the stored value holds conj A[i][p]), and
     T[p] = CMSC(T[p], w[i], V[i][p - i + 64]) when i - p > 32 (the stored value
     holds A[i][p]).

   Each T[p] therefore receives its updates in the order i = 63, 62, ..., p + 1.

w is the solution of R w = C_b (C_b^H R^-1 C_b)^-1 f_b in the float scale of the
solve. The conversion scale 2^-32 cancels out of the weights.

Normalization
-------------

The weights of a beam share one exponent E (the weight bank format of the
interface specification, real value W 2^(E - 15)).

1. e is the largest exponent field among the 128 parts re w[i] and im w[i] that
   are not zero. If every part is zero, E = 0 and every W is 0.
2. Otherwise E = e - 62, so the largest part lies in [2^(E-1), 2^E).
3. W_re[i] = FIX(re w[i], 77 - e) and W_im[i] = FIX(im w[i], 77 - e). A part that
   rounds up to 2^15 is saturated to 32767 by the operator. This is the only way
   the operator can saturate here, and it is not a fault.
4. The beam has a range fault when E < -32, E > 31, or SH - E is outside 0..47,
   with SH the committed output shift.

The bank receives the 64 weights {W_im, W_re}, the scale {SH, E} and the committed
TTD of the beam.

Constraint check
----------------

Rounding in the solve can leave a result that misses its constraints, for
example when two constraint columns are dependent, so the Gram pivot is small
but positive, or when a window of very low power flushes products of T to zero.
The 16-bit result of every beam is therefore checked against the tolerance of
the interface specification before it is written. The check uses the committed
integers of the beam, C[i][k] (Q1.15) and f[k] (Q2.14), the converted weights W[i]
as the bank receives them (a saturated part as 32767) and E. For every k < K:

1. P[k] = sum over i of conj(C[i][k]) W[i], exact. That is
   P_re = sum of (C_re W_re + C_im W_im) and P_im = sum of (C_re W_im - C_im W_re),
   which fit in 39-bit two's complement.
2. d[k] = P[k] 2^15 - f[k] 2^(31 - E), exact, for each part. A part of d needs
   up to 80 bits (f[k] 2^63 at E = -32), but a part above 2^37 in magnitude
   faults on its own, so it can be limited to 2^37 + 1 before it is squared.
3. The beam has a constraint fault when re(d[k])^2 + im(d[k])^2 > 2^74.

Because c_k^H w - f_k = d[k] 2^(E - 45), the test is exactly
``|c_k^H w - f_k| <= 2^(E - 8)`` on the real weight values. Columns k >= K are
not checked. A beam with a range fault is not checked, because its E has no
meaning for the bank.

Faults and fallback
-------------------

The solver checks every result as it is produced. Which operations belong to the
shared factorization and which to one beam:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - owner
     - operations
   * - shared
     - conversion of R, loading, every pivot D[j], RSQ and Q[j] of the main
       factorization, n[p], matrix and diagonal updates
   * - beam b
     - B columns 4b..4b + 3 and their zq, G_b, the constraint solve, T, w and the
       normalization of beam b

Outcomes:

* Shared fault: a pivot D[j] that is not good, or a non-finite result of a
  shared operation. SOLVE_STATUS.SHARED_FAULT is set, the pivot field holds the
  smallest j whose pivot was not good (0 if every pivot was good), NONFINITE is
  set if a shared result was non-finite, and INT_STATUS.SOLVE_FAULT fires. Every
  beam taking part falls back with cause 1. The BEAMb_FAULT bits stay clear,
  because no beam faulted on its own.
* Beam fault: for a beam without a shared fault, the cause is 2 if a Gram pivot
  was not good, otherwise 3 if a result of that beam was non-finite, otherwise 4
  for a range fault, otherwise 5 for a constraint fault. SOLVE_STATUS.BEAMb_FAULT and INT_STATUS.BEAMb_FAULT are set,
  and only that beam falls back.
* Fallback: the beam's committed quiescent weights, {SH, Eq} and TTD are written
  into its shadow in place of the solution.

A solve that faults runs the same schedule as one that does not, and every beam
runs the constraint check whether or not it takes part or has faulted, so
SOLVE_CYCLES does not change. A dead element with zero loading gives D[j] = 0 exactly at its
first index and faults deterministically. Note that such a pivot also sets
NONFINITE, because RSQ of zero is not finite.

Control
-------

Configuration point and prefetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a window has started and no solve is in flight, the solver pulses the
configuration request of the beam configuration store and waits for its answer,
so a waiting commit takes effect there. The request comes three cycles after the
start beat, or up to seven cycles after the last write of the solve before, so
the solver also passes the age of the configuration point in clocks
(``cfg_point_age``). The store
takes a waiting commit only if it was accepted no later than the point, or if its
copy is already running. It then reads the committed C of both
beams (512 reads, back to back) into the right-hand-side store, writing zeros for
columns k >= K. The load is off the adaptation path, because a window lasts
far longer than it. A solve does not start before its load has finished.

While RUN is low and no single window or solve is in flight, the solver reports
the engine idle, so a commit takes effect at once. A solve counts as over from
the second cycle after its last write, when its end has been registered, although
the write unit and the control need two to four more cycles to return to idle.
A commit that waited for the solve therefore starts its copy in that cycle, even
when a SINGLE written in the cycle after the last write starts the next window
at once.

Participation, abort and status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A beam takes part in a solve when it is adaptive in the cycle of the window-end
  pulse. Clearing ADAPTIVE removes it from the next cycle, when the registered
  ADAPTIVE bit falls. A write to that beam in the cycle of the clear is still
  made, and a done pulse that follows it finds the beam manual, so the weight
  bank discards the automatic swap. After that the solver writes nothing more
  to that beam.
* ENGINE_CTRL.ABORT, or clearing RUN, stops the solver in the next cycle. Results
  still in the operator pipelines are dropped, no further bank write is made and no
  done pulse is sent. ABORT_DONE fires once the solver is idle again.
* An abort pulse that arrives after the last write of a solve finishes that solve
  instead, in the cycle of the pulse, with its status, SOLVE_CYCLES and
  SOLVE_DONE.
* SOLVE_STATUS is updated when the last result of a solve is written, together
  with SOLVE_CYCLES and SOLVE_DONE.
* The cause fields and the BEAMb_FAULT bits are computed from the participation
  in the cycle in which the status is taken, the registered ADAPTIVE bit
  included. A beam that left before that cycle therefore reads cause 0 and sets
  no BEAMb_FAULT, even if its fallback was written and swapped, while the fallback
  itself was decided when the back substitution ended, or for a constraint
  fault when the beam's pass of the write unit ended.
* ENGINE_STATUS.SOLVE is high from the window-end pulse to the cycle before the
  last bank write, and SINGLE is taken again from that write on.
  ENGINE_STATUS.WRITE is high while the solver writes shadows.

Schedule
--------

The datapath has 8 lanes, each with one ``ayb_fp_cmsub``, two 1R1W 128 x 64
register-file banks for the stored pairs and one 1R1W 64 x 64 bank for the
right-hand side. Next to the lanes sit one RSQ unit with its squaring MUL, a
constraint-solve unit with its own CMS and two MUL, four MUL for the weights of the
back substitution and two FIX converters. The read-out has 8 complex CVT (one per
lane) and one for the diagonal, and the constraint load has its own complex CVT.

Lane l keeps the stored pairs at distances s = l + 1, 16 - l, 17 + l and 32 - l,
so lane 0 has 1, 16, 17 and 32 and lane 7 has 8, 9, 24 and 25. Pairing distance s
with 33 - s gives every lane about the same number of active pairs in each sweep.
The first two distances sit in bank 0 and the last two in bank 1, at address
64 (slot mod 2) + t within the bank. The diagonal update, the right-hand-side row
and the scaling of index p belong to lane p mod 8, and Gram entry e (0..19, beam 0
first, upper triangle in row order) to lane e mod 8. D, Q, the column values a, n
and Z with their next-sweep copies, the Gram sums and the T and w vectors sit in
flops.

Sweep j issues, in each lane:

1. the diagonal update of D[j + 1] and the right-hand-side row j + 1, if the lane
   owns index j + 1,
2. the pairs of index j + 1 (the first element of every range of active t), whose
   results form the column values of the next sweep,
3. the remaining pairs, the diagonal updates and right-hand-side rows above
   j + 1, and the lane's Gram entries,
4. the scaling of index j + 1, inserted as soon as Q[j + 1] is ready.

Items 1 and 2 come first so that the next pivot and its scaling run while the rest
of the sweep is issued. A sweep ends when every lane has issued its work, and the
next one starts 15 clocks later, when every result has been written. The back
substitution runs 64 steps of 32 clocks, both beams in each step.

Phases for a solve with both beams taking part, in clocks after the window-end
beat, measured in the unit testbench (``make test-solver``) with a ready 128
clocks after the window-end pulse:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - phase
     - starts at
     - clocks
   * - wait for the estimator
     - 2
     - 128
   * - read-out, conversion and loading
     - 130
     - 265
   * - 65 sweeps
     - 395
     - 10,044
   * - constraint solve
     - 10,439
     - 379
   * - T = Z g
     - 10,818
     - 82
   * - back substitution
     - 10,900
     - 2,050
   * - normalization, constraint check and bank writes
     - 12,950
     - 782
   * - last bank write
     - 13,731
     -

Before the first bank write, the write unit runs one pass of 320 clocks for each
beam, beam 0 first, whether or not the beam takes part. In clocks 0 to 255 of a
pass it reads the committed C of the beam from the configuration store, one word
per clock in column order (C[i][k] in clock 64 k + i), and in clocks 256 to 319
the 64 quiescent words. Column 0 arrives while the weights are converted, so
each W[i] meets C[i][0] as it leaves the converter and the later columns take it
from the weight store. The check of a beam therefore ends while its quiescent
words are read, and the write sequence picks the solved or the quiescent words
of each beam once its pass is over.

The bank receives the 64 weights and then the scale of beam 0, then those of beam
1. A beam that does not take part is passed over in two clocks, and a write waits
while the weight bank holds that beam.

The write unit's port to the bank is registered. Every signal of the port,
``wr_done`` and ``wr_writing`` come from flops of the write unit, and
``wb_sol_hold`` drives only flop enables and the write sequence, so no path runs
from the hold to ``sol_wb_we`` within a cycle. The bank takes a write in a
cycle in which it is on the port and the hold of its beam is low. A held write
stays on the port unchanged and the whole sequence stalls until the hold
falls, so no write is lost or made twice. To keep the port cycles of the
interface specification, the sequence loads each word into the port register
one cycle before its port cycle, and the last conversion drain (beam 1's) ends
one cycle earlier. A beam that leaves with its next word already on the port
has that word dropped by the bank, and the sequence goes to the next beam in
the following cycle, so its slot still ends two cycles after the clear. A beam
that no longer takes part when its first word is due keeps the two-cycle slot.

In the unit testbench SOLVE_CYCLES is
therefore 13,731 when both beams take part, 66 less with beam 0 alone, 64 less
with beam 1 alone and 125 less with none, plus one for every held cycle. It does
not depend on the data or on a fault.

Everything after the read-out starts runs on the solver's own schedule, so the
only phase that the solver does not set is the wait for the estimator. The
estimator hands a window over exactly 140 clocks after the window-end pulse, 12
more than the unit testbench, which gives the values of the interface
specification (13,743, 13,677, 13,679 and 13,618). Its last pass waits up to one
clock for a read slot of the one-port RAM, and a pass that did not wait hands
over one clock after its last write-back, so the slot parity at the window end
does not reach the count. ``test-solver`` checks every solve, holds included,
against these values, and ``test-top`` checks every SOLVE_CYCLES read.

Column buffers
~~~~~~~~~~~~~~

The flops beside the lanes (``ayb_solver_colbuf``) are laid out so that almost
every entry has one lane as its only result writer, and a lane writes its own
eight entries with a 3-bit local index.

* n, D and the Gram sums follow the row ownership above. Row p = 8 r + l of n and
  D, and Gram entry e = 8 r + l, are written only by lane l, at local index r.
* zq[c] is written by lane c.
* The column values a are kept relative to their pivot. Entry d of a holds row
  (j + d) mod 64 of column j, and entry 0 (the pivot row) is not stored. The pair
  of row j + d with index j has distance d or 64 - d, so in the sweeps entry d
  is written only by the results of the lane that keeps that distance (d = 5 by
  lane 4). A reader subtracts the column's pivot index from the row. Entry 0
  reads as zero, and the schedule never reads it.
* Column 0 of a is written by the loader during the read-out, not by the lanes.
  The loader has one port for each lane, carrying the converted pair that the
  lane stores, and entry d takes only the port of the lane that keeps its
  distance. The 63 load writes end before the first sweep, so an entry never has
  a loader write and a lane result in one cycle.

Some writes reach entries that no lane owns, and each has its own path:

* The row of Z at the pivot index comes from the lane that owns the pivot. Only
  one lane writes it in a cycle, so the lanes' results are ORed into one
  pivot-row word with its column index.
* Q[j] from the pivot unit replaces D[j] through its own port, and the loader
  writes D and Z through ports of its own.
* In the back substitution the update of T[p] at step i comes from the lane that
  keeps distance i - p, so every lane can write every row of T. Each row takes
  one word from a one-hot choice of the eight lanes and the port of the
  back-substitution and write units, and the vector of the word's beam stores
  it. This needs two properties of the schedule, which the bound checker
  asserts: no row has two writers in one cycle, and all lanes read T of the same
  beam in a cycle, because they step through the beams together. The lane
  schedule group of the formal proofs covers both for the lanes and the back
  substitution.

The read side keeps what the schedule needs. The lanes step through the pairs of
their own distances each at its own pace, so the n and a operands of a matrix
update can be any row, and each lane has a 64:1 choice for n, for the current a
and, because the offset of an own row from the pivot can be any entry, for the
next a. The T operand of the back substitution is at row i - d for any of the
lane's distances, so it is a 64:1 choice as well, made from one copy of T that
is switched to the beam in use. D and the Gram sums are read only by their own
lane. These 64:1 choices, four in each of the eight lanes, hold most of the
cells of the column buffers. The full-width D and T buses feed the back
substitution, which reads row i of each step, the write unit, which reads T in
order and stores the converted words back into it, and the loader, which reads
D for the trace. They carry no logic in the buffers, and their muxes sit in
those units.

Verification
------------

The unit testbench drives ``ayb_solver`` alone with a behavioral covariance source
and weight bank. Python builds the covariance of plane waves in noise, runs the
testbench and checks every solve against the bit-accurate model and against a
double-precision LCMV solution (``scipy.linalg.cho_factor`` and ``cho_solve``).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - check
     - limit
   * - weights and exponent
     - bit-exact to the model
   * - SOLVE_STATUS
     - equal to the model
   * - weights against SciPy
     - relative error norm at most 2^-10
   * - constraints
     - the interface specification's tolerance
   * - fallback
     - the committed quiescent weights and Eq
   * - SOLVE_CYCLES
     - the specified value of the beams taking part, less the 12 clocks by which
       the testbench hands over earlier, plus the held cycles
   * - bank writes
     - 65 per beam taking part, in order, none to another beam, one done pulse
       in the cycle after the scale write

The cases are: K = 1 and 4, K = 2, 3 and 1 after K = 4, two and three interferers,
zero loading, a full-scale interferer, a dead element with zero loading (shared
fault at pivot 20), either beam manual, no adaptive beam, a shift out of range,
an abort in the
factorization and a reset in the back substitution, each followed by a clean
solve, and holds of the bank. The holds are random on both beams in one solve,
and in two more they rise and fall at every word of one beam, 0 to 63 and the
scale, with the other beam's hold rising at beam 0's scale and falling on beam
1's first word. Another solve of beam 1 alone holds its first word from before it
reaches the port, its last weight and its scale. In four more solves a beam is
made manual during its writes (beam 0 at its weight 19, as in the example of the
interface specification, and at its last weight, beam 1 at its first weight and
at its weight 40), and the words kept, the untouched rest of the shadow and
SOLVE_CYCLES are checked against the leave rules. In three solves column 1 of a
beam equals column 0 while f[1] differs from f[0], which gives cause 5 (on beam
0, on beam 0 made manual at its weight 19, and on beam 1 with random holds), and
four solves with random constraints and interferers must pass the check. Two
aborts land in the check pass, one while beam 0 reads C and one while beam 1
reads its quiescent words. The constraint check also runs alone, on vectors
with d on and next to the tolerance, against the model's test. The testbench's bank takes a
write only while its beam is adaptive and its hold is low, checks that each beam is written in
order and that the done pulse follows its scale write, and the Python side
predicts every held cycle and SOLVE_CYCLES from the port protocol. The bound
checker asserts that a held write stays on the port unchanged, that each beam
takes weight 0 to 63 in order and then its scale, 65 writes in all unless it
leaves or an abort comes, that rows are read only while the window is ready, that a RAM bank
has one writer per cycle and is never read at the word being written, that an
abort stops writes at once, and that every result reaches the column-buffer entry
of the lane that produced it. The results of ``make test-solver`` are in
*Verification plan*, section Solver unit test.
