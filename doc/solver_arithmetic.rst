Weight solver arithmetic
========================

The weight solver computes in a 32-bit floating-point format of its own, with a
24-bit fraction and a 7-bit exponent. Six operators cover everything it does:
multiply, add, complex multiply-subtract, reciprocal square root and the two
conversions to and from fixed point. Each operator is a pure pipeline that takes
one new operation per clock and has no valid, enable or reset. Its result depends
on the operands alone, so a model that follows this note reproduces the solver
bit for bit.

Number format
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - bits
     - meaning
   * - sign s
     - [31]
     - 1 for negative
   * - exponent e
     - [30:24]
     - biased by 63
   * - fraction f
     - [23:0]
     - below a hidden leading one

The exponent field decides the class of a word:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - e
     - value
   * - 0
     - zero, whatever s and f hold
   * - 1 to 126
     - (-1)^s x (2^24 + f) x 2^(e - 87)
   * - 127
     - non-finite, whatever s and f hold

The significand 2^24 + f has 25 bits. The largest finite magnitude is just below
2^64 and the smallest is 2^-62. There are no subnormals.

Operators accept any word on their inputs. Their results use only these
encodings:

* zero is always 0x00000000, so a zero result is never negative,
* non-finite is always 0x7F000000,
* every other result is a normal word with e from 1 to 126.

The solver can still meet a zero with its sign bit set (for example after it
negates a value by flipping the sign bit), and every operator treats it as zero.

A complex number is 64 bits, with the real part in [31:0] and the imaginary part in
[63:32].

Rounding
--------

Every operator except the reciprocal square root computes the exact result v of
its operation and rounds it once, with this procedure:

1. If v is 0, the result is zero.
2. Otherwise write abs(v) = q x 2^(E - 24), with the integer E chosen so that
   2^E <= abs(v) < 2^(E + 1). Round q to the nearest integer, ties to the even
   integer. If the rounded q is 2^25, set q to 2^24 and add 1 to E.
3. If E + 63 > 126 the result is non-finite. If E + 63 < 1 the result is zero.
   Otherwise it is the word with s the sign of v, e = E + 63 and f = q - 2^24.

Note that the range check comes after rounding. A value just below 2^-62 that
rounds up to 2^-62 is kept, and a value that rounds up to 2^64 is non-finite.

We write rn(v) for this procedure below. The reciprocal square root is a fixed
sequence of the other operators, each rounded with rn.

Operators
---------

Operands that are on the ports in cycle c give the result on the output in cycle
c + L, with L the latency. The latencies are the localparams of ``ayb_fp.vh``.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - module
     - L
     - result
   * - ``ayb_fp_mul``
     - 3
     - p = a b
   * - ``ayb_fp_add``
     - 4
     - s = a + b, or a - b when ``sub`` is high
   * - ``ayb_fp_cmsub``
     - 11
     - r = acc - x y, or acc - x conj(y) when ``conj_y`` is high
   * - ``ayb_fp_rsqrt``
     - 30
     - r = 1 / sqrt(a), to within 2 ulp
   * - ``ayb_fp_from_fixed``
     - 3
     - f = value x 2^scale
   * - ``ayb_fp_to_fixed16``
     - 3
     - q = value of a x 2^shift, rounded and saturated to 16 bits

Multiply
~~~~~~~~

The result is rn(a b). It is non-finite if either operand is non-finite, even when
the other one is zero. Otherwise it is zero if either operand is zero. Products
above the range are non-finite and products below it are zero.

Add and subtract
~~~~~~~~~~~~~~~~

The result is rn(a + b), or rn(a - b) when ``sub`` is high. It is non-finite if
either operand is non-finite. A zero operand contributes nothing, so a + 0 gives a
and 0 - b gives b with its sign flipped. Exact cancellation gives zero, and so does
a difference below the range.

Because the exact sum is rounded once, a + b and b + a give the same word.

Complex multiply-subtract
~~~~~~~~~~~~~~~~~~~~~~~~~

The operator is built from four multiplies and four adds, and every intermediate
is rounded. With x = (xr, xi), y = (yr, yi) and acc = (ar, ai), the four products
are

::

   rr = MUL(xr, yr)    ii = MUL(xi, yi)    ir = MUL(xi, yr)    ri = MUL(xr, yi)

and the rest depends on ``conj_y``:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - step
     - ``conj_y`` low, acc - x y
     - ``conj_y`` high, acc - x conj(y)
   * - real sum
     - sr = SUB(rr, ii)
     - sr = ADD(rr, ii)
   * - imaginary sum
     - si = ADD(ri, ir)
     - si = SUB(ir, ri)
   * - result
     - (SUB(ar, sr), SUB(ai, si))
     - (SUB(ar, sr), SUB(ai, si))

MUL, ADD and SUB are the operators above, with their rules for zero and
non-finite operands. A non-finite part of x or y therefore reaches both parts of
the result, and a non-finite part of acc reaches only its own part. An overflow in
any product or sum makes that part non-finite.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

The result is non-finite when a is zero, negative or non-finite. The solver tests its pivots itself and does not depend on this
value.

For every positive finite a with fields e and f, the operator does the following.

1. Split a = m x 2^(2k) with 1 <= m < 4. The flag ``odd`` is 1 when e is even and 0
   when e is odd. Then m = (1 + f / 2^24) x 2^odd and k = (e - 63 - odd) / 2, an
   exact integer from -31 to 31.
2. Form h = m / 2 exactly, as the word with s = 0, e = 62 + odd and the fraction f
   of a.
3. Read the seed. With j = f[23:18] and i = 64 odd + j, the table entry is

   ::

      T(i) = round(1024 / sqrt(m_i)),    m_i = (1 + (j + 0.5) / 64) x 2^odd

   and the seed y0 is the word with s = 0, e = 62 and f = (T(i) - 512) x 2^15,
   that is y0 = T(i) / 1024. Every T(i) lies between 513 and 1020, and none is
   within 0.004 of a rounding tie. An exact way to compute it in integers is
   T(i) = (isqrt(floor(2^29 / ((129 + 2j) x 2^odd))) + 1) div 2. For checking,
   T(0) = 1020, T(63) = 725, T(64) = 721 and T(127) = 513. The table in
   ``ayb_fp_rsqrt_seed.v`` is written by ``scripts/rsqrt_seed_table.py`` with
   this formula, and ``test-fp`` checks that the two agree.
4. Run two Newton steps, n = 1 and 2, each as four operations:

   ::

      t  = MUL(y(n-1), y(n-1))
      u  = MUL(h, t)
      c  = SUB(1.5, u)           1.5 is 0x3F800000
      yn = MUL(y(n-1), c)

5. y2 always has s = 0 and e = 62 or 63, so it lies in [0.5, 1]. The result is y2
   with k subtracted from its exponent field, which is exact and always in range.

We measured the error of the result against the exact 1/sqrt(a) for all 2^25
pairs of ``odd`` and f (``make test-fp``, which runs ``rsqrt_bound.py``). The
scaling by 2^-k is exact, so this covers every positive finite input. The
largest error is 1.974 ulp, so the result is always within 2 ulp, where an ulp
is 2^(E - 24) for the exact result in [2^E, 2^(E + 1)). The result is not
correctly rounded, and a model must follow the steps above.

Fixed point to float
~~~~~~~~~~~~~~~~~~~~

``value`` is a 56-bit two's complement integer v and ``scale`` an 8-bit two's
complement integer s. The result is rn(v x 2^s). It is zero when v is 0, and out
of range results are zero or non-finite as for any other rounding.

Float to 16-bit fixed point
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``shift`` is an 8-bit two's complement integer s. The operator rounds a x 2^s to
the nearest integer n, ties to the even integer, and then saturates it:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - case
     - q
     - ``range_err``
   * - a is non-finite
     - 0x0000
     - 1
   * - a is zero
     - 0x0000
     - 0
   * - n > 32767
     - 0x7FFF
     - 1
   * - n < -32768
     - 0x8000
     - 1
   * - otherwise
     - n, two's complement
     - 0

Note that the test is on the rounded n, so 32767.5 saturates while -32768.5
rounds to -32768 and does not.

Pipelines
---------

No stage holds more than one 16 x 16 multiply or one carry-propagate add of 40 bits
or less, as the 360 MHz clock on ASAP7 needs. The stages are listed for timing
work. They are not visible at the ports.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - operator
     - stages
   * - multiply
     - (1) four partial products of the 25-bit significands, split 9 + 16 bits,
       and the exponent sum, (2) two carry-save levels and one 34-bit add,
       (3) rounding, exponent adjust and range check
   * - add
     - (1) magnitude compare, swap and exponent difference, (2) alignment shift
       with sticky bit and a 29-bit add, (3) leading-zero count by a tree and
       normalizing shift, (4) rounding, exponent adjust and range check
   * - multiply-subtract
     - four multiplies, then two adds, then two adds, with acc delayed by 7 clocks
   * - reciprocal square root
     - seed lookup, two Newton steps of 13 clocks, exponent scaling, and two
       delay stages that pad the latency to 30
   * - fixed to float
     - (1) low half of the magnitude and the high half with and without its
       carry, (2) choice of the high half and normalization, (3) rounding and
       range check
   * - float to fixed
     - (1) shift distance, (2) right shift with round and sticky bits and the
       rounding add, (3) saturation and sign

The add keeps three bits below the significand (guard, round and a sticky bit
that collects everything shifted out), which is enough for a once-rounded result.

Verification
------------

The operator testbench drives all six operators in every clock from one vector
file and checks each result at its stated latency, so a wrong latency shows up as
mismatches. The expected values come from a short Python reference written from
this note with exact rational arithmetic. The run also compares every operator of
the project model with that reference, and a disagreement or a missing operator
counts as a failure.

The vectors are random on a fixed seed, with corners mixed in:

* zero and non-finite operands with arbitrary sign and fraction bits,
* results near the top and bottom of the range, on both sides of the limits,
* exact ties and near ties, including a half with only the lowest bit below it,
* exact cancellation in add and in both parts of the multiply-subtract,
* negative, zero and non-finite inputs of the reciprocal square root, and every
  seed interval at both of its ends,
* half-integer results of the conversion to fixed point at and beyond the
  saturation limits.

The reference counts ties, overflows, underflows, zero and non-finite operands,
cancellations, saturations and negative square root inputs, and the run fails for
an operator that misses one of its classes. ``make test-fp`` runs about 6,000
vectors per operator and then repeats the exhaustive error measurement of the
reciprocal square root with an independent array model, which must also agree bit
for bit with the reference on samples from every block of the sweep.
