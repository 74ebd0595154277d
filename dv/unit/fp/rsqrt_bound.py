import random
import sys

import numpy as np

import fp_ref as ref

BOUND_ULP = 2.0
SEEDS = np.array([ref.rsqrt_seed(i) for i in range(128)], dtype=np.int64)
ONE = np.int64(1)


def round_shift(value, shift):
    """value / 2^shift rounded half to even, for positive int64 arrays."""
    whole = value >> shift
    rest = value & ((ONE << shift) - 1)
    half = ONE << (shift - 1)
    return whole + ((rest > half) | ((rest == half) & ((whole & 1) == 1)))


def renormalize(exp, sig):
    carry = sig >> 25
    return exp + carry, np.where(carry == 1, ONE << 24, sig)


def mul(exp_a, sig_a, exp_b, sig_b):
    product = sig_a * sig_b
    top = product >> 49
    return renormalize(exp_a + exp_b - 63 + top, round_shift(product, 24 + top))


def three_halves_minus(exp, sig):
    """1.5 - t for 0 < t < 1.5, with both on a common grid of 2^-54."""
    distance = 63 - exp
    if distance.min() < 0 or distance.max() > 28:
        raise ValueError("correction operand outside the studied range")
    diff = (np.int64(0x180_0000) << 30) - (sig << (30 - distance))
    # float estimate of the bit length, then made exact
    length = np.floor(np.log2(diff.astype(np.float64))).astype(np.int64) + 1
    length = np.where(diff >> (length - 1) == 0, length - 1, length)
    length = np.where(diff >> length != 0, length + 1, length)
    shift = length - 25
    if shift.min() < 1:
        raise ValueError("correction lost bits below the grid")
    return renormalize(33 + shift, round_shift(diff, shift))


def main():
    worst = 0.0
    worst_at = None
    for odd in (0, 1):
        for block in range(16):
            frac = np.arange(block << 20, (block + 1) << 20, dtype=np.int64)
            y_exp = np.full(frac.shape, 62, np.int64)
            y_sig = SEEDS[odd * 64 + (frac >> 18)] << 15
            h_exp = np.full(frac.shape, 62 + odd, np.int64)
            h_sig = frac | (ONE << 24)
            for _ in range(2):
                t_exp, t_sig = mul(y_exp, y_sig, y_exp, y_sig)
                t_exp, t_sig = mul(h_exp, h_sig, t_exp, t_sig)
                c_exp, c_sig = three_halves_minus(t_exp, t_sig)
                y_exp, y_sig = mul(y_exp, y_sig, c_exp, c_sig)
            if not np.isin(y_exp, (62, 63)).all():
                print("result outside [0.5, 1]")
                return 1

            # error in units of the last place of the exact result
            m = (frac + (1 << 24)).astype(np.longdouble) / (1 << 24) * 2**odd
            exact = 1 / np.sqrt(m)
            got = y_sig.astype(np.longdouble) * np.exp2((y_exp - 87).astype(np.longdouble))
            ulp = np.where(exact >= 1, np.longdouble(2.0) ** -24, np.longdouble(2.0) ** -25)
            error = np.abs(got - exact) / ulp
            i = int(np.argmax(error))
            if error[i] > worst:
                worst = float(error[i])
                worst_at = (odd, int(frac[i]))

            # the array model must agree with the operator reference bit for bit
            rng = random.Random(block * 2 + odd)
            for n in rng.sample(range(len(frac)), 40):
                word = ((63 - odd) << 24) | int(frac[n])
                mine = ((int(y_exp[n]) + odd) << 24) | (int(y_sig[n]) & 0xFFFFFF)
                if ref.fp_rsqrt(word) != mine:
                    print(f"array model and reference differ at {word:08x}")
                    return 1

    print(f"largest error {worst:.4f} ulp at odd {worst_at[0]}, fraction {worst_at[1]:06x}")
    if worst >= BOUND_ULP:
        print(f"bound of {BOUND_ULP} ulp exceeded")
        return 1
    print("bound held")
    return 0


if __name__ == "__main__":
    sys.exit(main())
