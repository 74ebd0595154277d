from collections import Counter
from fractions import Fraction
from math import isqrt

BIAS = 63
FRAC_W = 24
EXP_NF = 127
EXP_MAX = 126
ZERO = 0x0000_0000
NONFINITE = 0x7F00_0000
THREE_HALVES = 0x3F80_0000

# Rounding events seen since the last clear, for corner coverage
events = Counter()


def exponent(x):
    return (x >> FRAC_W) & 0x7F


def is_nonfinite(x):
    return exponent(x) == EXP_NF


def is_zero(x):
    return exponent(x) == 0


def value(x):
    """Exact value of a finite word."""
    if is_zero(x):
        return Fraction(0)
    significand = (1 << FRAC_W) | (x & ((1 << FRAC_W) - 1))
    magnitude = Fraction(significand) * Fraction(2) ** (exponent(x) - BIAS - FRAC_W)
    return -magnitude if x >> 31 else magnitude


def round_half_even(v):
    """Nearest integer to a non-negative Fraction, ties to even."""
    whole = v.numerator // v.denominator
    rest = v - whole
    if rest == Fraction(1, 2):
        events["tie"] += 1
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
        whole += 1
    return whole


def encode(v):
    """Round an exact value to the format: 25 significant bits, then the range check."""
    if v == 0:
        return ZERO
    sign = 1 if v < 0 else 0
    magnitude = abs(v)
    power = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** power > magnitude:
        power -= 1
    significand = round_half_even(magnitude / Fraction(2) ** (power - FRAC_W))
    if significand == 1 << (FRAC_W + 1):
        significand >>= 1
        power += 1
    field = power + BIAS
    if field > EXP_MAX:
        events["overflow"] += 1
        return NONFINITE
    if field < 1:
        events["underflow"] += 1
        return ZERO
    return (sign << 31) | (field << FRAC_W) | (significand - (1 << FRAC_W))


def fp_mul(a, b):
    if is_nonfinite(a) or is_nonfinite(b):
        return NONFINITE
    return encode(value(a) * value(b))


def fp_add(a, b, sub=0):
    if is_nonfinite(a) or is_nonfinite(b):
        return NONFINITE
    return encode(value(a) - value(b) if sub else value(a) + value(b))


def split(z):
    return z & 0xFFFF_FFFF, z >> 32


def join(re, im):
    return (im << 32) | re


def fp_cmsub(acc, x, y, conj_y):
    acc_re, acc_im = split(acc)
    x_re, x_im = split(x)
    y_re, y_im = split(y)
    rr = fp_mul(x_re, y_re)
    ii = fp_mul(x_im, y_im)
    ir = fp_mul(x_im, y_re)
    ri = fp_mul(x_re, y_im)
    if conj_y:
        sum_re = fp_add(rr, ii, 0)
        sum_im = fp_add(ir, ri, 1)
    else:
        sum_re = fp_add(rr, ii, 1)
        sum_im = fp_add(ri, ir, 0)
    return join(fp_add(acc_re, sum_re, 1), fp_add(acc_im, sum_im, 1))


def rsqrt_seed(index):
    odd, j = index >> 6, index & 63
    # round(sqrt(X)) for X = 2^20 / m, m = (129 + 2j) / 128 * 2^odd
    root2 = isqrt((4 << 27) // ((129 + 2 * j) << odd))
    return (root2 + 1) // 2


def fp_rsqrt(a):
    field = exponent(a)
    if a >> 31 or field == 0 or field == EXP_NF:
        return NONFINITE
    odd = 1 - (field & 1)
    scale = (field - BIAS - odd) // 2
    fraction = a & ((1 << FRAC_W) - 1)
    half = ((BIAS - 1 + odd) << FRAC_W) | fraction
    y = ((BIAS - 1) << FRAC_W) | ((rsqrt_seed((odd << 6) | (fraction >> 18)) - 512) << 15)
    for _ in range(2):
        square = fp_mul(y, y)
        scaled = fp_mul(half, square)
        correction = fp_add(THREE_HALVES, scaled, 1)
        y = fp_mul(y, correction)
    return (y & 0x80FF_FFFF) | ((exponent(y) - scale) << FRAC_W)


def signed(word, width):
    return word - (1 << width) if word >> (width - 1) else word


def fp_from_fixed(raw, scale):
    return encode(Fraction(signed(raw, 56)) * Fraction(2) ** signed(scale, 8))


def fp_to_fixed16(a, shift):
    """Returns (q, range_err) with q as a 16-bit word."""
    if is_nonfinite(a):
        return 0, 1
    v = value(a) * Fraction(2) ** signed(shift, 8)
    q = round_half_even(abs(v))
    q = -q if v < 0 else q
    if q > 32767 or q < -32768:
        events["saturate"] += 1
        return (0x7FFF if q > 0 else 0x8000), 1
    return q & 0xFFFF, 0
