from fractions import Fraction
from math import isqrt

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
