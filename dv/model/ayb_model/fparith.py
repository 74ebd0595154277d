from fractions import Fraction
from math import isqrt

import numpy as np

EXP_W = 7
FRAC_W = 24
SIG_W = FRAC_W + 1
BIAS = 63
EXP_NONFINITE = (1 << EXP_W) - 1
EXP_MAX = EXP_NONFINITE - 1
EXP_MIN = 1
ZERO = 0x0000_0000
ONE = 0x3F00_0000
NONFINITE = 0x7F00_0000
MASK = 0xFFFF_FFFF

# ENCODING


def fields(bits):
    return (bits >> 31) & 1, (bits >> FRAC_W) & EXP_NONFINITE, bits & ((1 << FRAC_W) - 1)


def is_nonfinite(bits):
    return fields(bits)[1] == EXP_NONFINITE


def is_zero(bits):
    return fields(bits)[1] == 0


def to_fraction(bits):
    """Exact value of a finite encoding."""
    sign, exp, frac = fields(bits)
    if exp == EXP_NONFINITE:
        raise ValueError("non-finite value has no number")
    if exp == 0:
        return Fraction(0)
    value = Fraction((1 << FRAC_W) | frac) * Fraction(2)**(exp - BIAS - FRAC_W)
    return -value if sign else value


def to_float(bits):
    if is_nonfinite(bits):
        return float("nan")
    return float(to_fraction(bits))


def encode(sign, exp, sig):
    """Pack a normal value (2^24 <= sig < 2^25) or report overflow and underflow."""
    if exp > EXP_MAX:
        return NONFINITE
    if exp < EXP_MIN:
        return ZERO
    return (sign << 31) | (exp << FRAC_W) | (sig & ((1 << FRAC_W) - 1))


def round_ratio(num, den=1):
    """Round num / den to the format: nearest, ties to even, flush to zero."""
    if den <= 0:
        raise ValueError("denominator must be positive")
    if num == 0:
        return ZERO
    sign = 1 if num < 0 else 0
    num = abs(num)

    # Scale so that 2^24 <= quotient < 2^25
    shift = num.bit_length() - den.bit_length() - FRAC_W
    if shift >= 0:
        scaled_num, scaled_den = num, den << shift
    else:
        scaled_num, scaled_den = num << -shift, den
    if scaled_num < (scaled_den << FRAC_W):
        shift -= 1
        scaled_num <<= 1
    elif scaled_num >= (scaled_den << SIG_W):
        shift += 1
        scaled_den <<= 1
    quotient, remainder = divmod(scaled_num, scaled_den)

    # Ties to even
    twice = 2 * remainder
    if twice > scaled_den or (twice == scaled_den and quotient & 1):
        quotient += 1
    if quotient == 1 << SIG_W:
        quotient >>= 1
        shift += 1
    return encode(sign, shift + FRAC_W + BIAS, quotient)


def round_fraction(value):
    value = Fraction(value)
    return round_ratio(value.numerator, value.denominator)


def from_float(value):
    """Nearest encoding of a Python float, for stimulus only."""
    return round_fraction(Fraction(value))


def round_scaled(value, scale):
    """rn(value x 2^scale) for integers value and scale."""
    if scale >= 0:
        return round_ratio(value << scale)
    return round_ratio(value, 1 << -scale)


def mantissa(bits):
    """Signed integer m and scale with value m x 2^scale, for a finite word."""
    sign, exp, frac = fields(bits)
    if exp == 0:
        return 0, 0
    m = (1 << FRAC_W) | frac
    return (-m if sign else m), exp - BIAS - FRAC_W


# OPERATORS


def mul(a, b):
    if is_nonfinite(a) or is_nonfinite(b):
        return NONFINITE
    if is_zero(a) or is_zero(b):
        return ZERO
    ma, sa = mantissa(a)
    mb, sb = mantissa(b)
    return round_scaled(ma * mb, sa + sb)


def add(a, b, sub=False):
    if is_nonfinite(a) or is_nonfinite(b):
        return NONFINITE
    ma, sa = mantissa(a)
    mb, sb = mantissa(b)
    if sub:
        mb = -mb
    if ma == 0:
        return round_scaled(mb, sb)
    if mb == 0:
        return round_scaled(ma, sa)
    low = min(sa, sb)
    return round_scaled((ma << (sa - low)) + (mb << (sb - low)), low)


def cmsub(acc, x, y, conj_y=False):
    """acc - x y, or acc - x conj(y), as four multiplies and four adds."""
    xr, xi = x
    yr, yi = y
    ar, ai = acc
    rr = mul(xr, yr)
    ii = mul(xi, yi)
    ir = mul(xi, yr)
    ri = mul(xr, yi)
    if conj_y:
        sr = add(rr, ii)
        si = add(ir, ri, sub=True)
    else:
        sr = add(rr, ii, sub=True)
        si = add(ri, ir)
    return add(ar, sr, sub=True), add(ai, si, sub=True)


THREE_HALVES = 0x3F80_0000


def rsqrt_seed(odd, j):
    """T(i) of the seed table, in integers."""
    return (isqrt((1 << 29) // ((129 + 2 * j) << odd)) + 1) // 2


def rsqrt(a):
    sign, exp, frac = fields(a)
    if exp == 0 or exp == EXP_NONFINITE or sign:
        return NONFINITE
    odd = 1 if exp % 2 == 0 else 0
    k = (exp - BIAS - odd) // 2
    h = ((BIAS - 1 + odd) << FRAC_W) | frac
    seed = rsqrt_seed(odd, frac >> 18)
    y = ((BIAS - 1) << FRAC_W) | ((seed - 512) << 15)
    for _ in range(2):
        t = mul(y, y)
        u = mul(h, t)
        c = add(THREE_HALVES, u, sub=True)
        y = mul(y, c)
    y_sign, y_exp, y_frac = fields(y)
    if y_sign or y_exp not in (BIAS - 1, BIAS):
        raise AssertionError("Newton result outside [0.5, 1]: 0x%08x" % y)
    return ((y_exp - k) << FRAC_W) | y_frac


def cvt(value, scale):
    """Fixed point (56-bit two's complement) times 2^scale."""
    if not -(1 << 55) <= value < (1 << 55):
        raise ValueError("value outside 56 bits")
    if not -128 <= scale <= 127:
        raise ValueError("scale outside 8 bits")
    if value == 0:
        return ZERO
    return round_scaled(value, scale)


def to_fixed16_err(a, shift):
    """Round a x 2^shift to an integer, ties to even, saturate to 16 bits."""
    if is_nonfinite(a):
        return 0, True
    if is_zero(a):
        return 0, False
    m, scale = mantissa(a)
    total = scale + shift
    if total >= 0:
        n = m << total
    else:
        div = 1 << -total
        n, rest = divmod(m, div)
        twice = 2 * rest
        if twice > div or (twice == div and n & 1):
            n += 1
    if n > 32767:
        return 32767, True
    if n < -32768:
        return -32768, True
    return n, False


def to_fixed16(a, shift):
    return to_fixed16_err(a, shift)[0]


# ARRAY OPERATORS
# Elementwise mul, add and cmsub on int64 arrays of encodings. They give the
# bits of the scalar operators above and serve the solver's vector steps.

SIGN = 0x8000_0000
FRAC_MASK = (1 << FRAC_W) - 1
FAR = SIG_W + 2  # exponent gap past which the smaller addend cannot change the sum


def bit_length_array(mag):
    """Bit length of every element of a non-negative int64 array below 2^62."""
    length = np.frexp(mag.astype(np.float64))[1].astype(np.int64)
    # the conversion to float may round up to the next power of two
    return length - (np.left_shift(1, np.maximum(length - 1, 0)) > mag)


def round_array(value, scale):
    """round_scaled(value, scale) of every element, |value| < 2^62."""
    sign = (value < 0).astype(np.int64)
    mag = np.abs(value)
    length = bit_length_array(mag)
    down = np.maximum(length - SIG_W, 0)
    quotient = (mag >> down) << np.maximum(SIG_W - length, 0)
    rest = mag & ((np.int64(1) << down) - 1)
    half = (np.int64(1) << down) >> 1
    odd = (quotient & 1) == 1
    quotient = quotient + ((down > 0) & ((rest > half) | ((rest == half) & odd)))
    carry = quotient >> SIG_W
    quotient = quotient >> carry
    exp = length + carry - 1 + scale + BIAS
    word = (sign << 31) | (np.clip(exp, 0, EXP_NONFINITE) << FRAC_W) | (quotient & FRAC_MASK)
    word = np.where(exp > EXP_MAX, NONFINITE, word)
    return np.where((exp < EXP_MIN) | (mag == 0), ZERO, word)


def fields_array(bits):
    return bits >> FRAC_W & EXP_NONFINITE, ((1 << FRAC_W) | (bits & FRAC_MASK)), bits >> 31 & 1


def mantissa_array(bits):
    """Signed significand and scale of every element, (0, 0) for zero."""
    exp, sig, sign = fields_array(bits)
    zero = exp == 0
    return np.where(zero, 0, np.where(sign == 1, -sig, sig)), np.where(zero, 0, exp - BIAS - FRAC_W)


def mul_array(a, b):
    exp_a = a >> FRAC_W & EXP_NONFINITE
    exp_b = b >> FRAC_W & EXP_NONFINITE
    ma, sa = mantissa_array(a)
    mb, sb = mantissa_array(b)
    word = round_array(ma * mb, sa + sb)
    word = np.where((exp_a == 0) | (exp_b == 0), ZERO, word)
    return np.where((exp_a == EXP_NONFINITE) | (exp_b == EXP_NONFINITE), NONFINITE, word)


def add_array(a, b, sub=False):
    exp_a = a >> FRAC_W & EXP_NONFINITE
    exp_b = b >> FRAC_W & EXP_NONFINITE
    ma, sa = mantissa_array(a)
    mb, sb = mantissa_array(b)
    if sub:
        mb = -mb

    # Past FAR the sum rounds to the larger operand, so only near pairs are
    # aligned, which keeps every shifted value inside int64.
    gap = sa - sb
    near = np.abs(gap) < FAR
    low = np.minimum(sa, sb)
    shift_a = np.where(near, sa - low, 0)
    shift_b = np.where(near, sb - low, 0)
    total = np.where(near, (ma << shift_a) + (mb << shift_b), np.where(gap > 0, ma, mb))
    scale = np.where(near, low, np.where(gap > 0, sa, sb))
    total = np.where(ma == 0, mb, np.where(mb == 0, ma, total))
    scale = np.where(ma == 0, sb, np.where(mb == 0, sa, scale))
    word = round_array(total, scale)
    return np.where((exp_a == EXP_NONFINITE) | (exp_b == EXP_NONFINITE), NONFINITE, word)


def cmsub_array(acc, x, y, conj_y=False):
    """cmsub of every element, each complex operand a pair of arrays.

    conj_y may be a mask. Negating an operand only flips the sign of each
    product and each addend, so acc - x conj(y) is taken as acc - x y' with the
    sign of Im y flipped, with the same bits.
    """
    xr, xi = x
    yr, yi = y
    ar, ai = acc
    yi = np.where(conj_y, yi ^ SIGN, yi)
    rr = mul_array(xr, yr)
    ii = mul_array(xi, yi)
    ir = mul_array(xi, yr)
    ri = mul_array(xr, yi)
    sr = add_array(rr, ii, sub=True)
    si = add_array(ri, ir)
    return add_array(ar, sr, sub=True), add_array(ai, si, sub=True)
