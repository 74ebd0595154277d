#!/usr/bin/env python3
"""Self-test of the adaptive model: float operators, window sums and solver."""

import os
import random
import sys
import traceback
from fractions import Fraction

# One BLAS thread, as in the log checks that run beside this test
os.environ["OPENBLAS_NUM_THREADS"] = "1"

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_adaptive as chk  # noqa: E402
from ayb_model import cov, lcmv, scenario, solver  # noqa: E402
from ayb_model import fparith as fp  # noqa: E402

RANDOM_CASES = 3000
SEED = 20240


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, case):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if self.failed <= 30:
                print(f"FAIL {case}")


# REFERENCE ROUNDING
# Written apart from fparith: exact rationals and Python's round(), which
# rounds a Fraction half to even.


def ref_value(bits):
    exp = bits >> 24 & 0x7F
    if exp == 0:
        return Fraction(0)
    value = Fraction((1 << 24) + (bits & 0xFFFFFF), 1) * Fraction(2) ** (exp - 87)
    return -value if bits >> 31 else value


def ref_round(value):
    if value == 0:
        return 0
    magnitude = abs(value)
    exponent = 0
    while magnitude >= Fraction(2) ** (exponent + 1):
        exponent += 1
    while magnitude < Fraction(2) ** exponent:
        exponent -= 1
    q = round(magnitude / Fraction(2) ** (exponent - 24))
    if q == 1 << 25:
        q = 1 << 24
        exponent += 1
    if exponent + 63 > 126:
        return 0x7F000000
    if exponent + 63 < 1:
        return 0
    sign = 1 if value < 0 else 0
    return sign << 31 | (exponent + 63) << 24 | (q - (1 << 24))


def nonfinite(bits):
    return bits >> 24 & 0x7F == 0x7F


def zero(bits):
    return bits >> 24 & 0x7F == 0


def random_word(rng, special=True):
    pick = rng.random()
    if special and pick < 0.04:
        return rng.choice([0x0, 0x8000_0000, 0x0012_3456, 0x7F00_0000, 0xFF12_3456])
    if pick < 0.10:
        exp = rng.choice([1, 2, 125, 126])
    else:
        exp = rng.randint(40, 86)
    frac = rng.getrandbits(24)
    if rng.random() < 0.1:
        frac &= 0xFFF000
    return rng.getrandbits(1) << 31 | exp << 24 | frac


# FLOAT OPERATORS


def test_float(res):
    rng = random.Random(SEED)
    classes = {"tie": 0, "overflow": 0, "underflow": 0, "cancel": 0}
    for n in range(RANDOM_CASES):
        a = random_word(rng)
        b = random_word(rng)
        if n % 7 == 0 and not nonfinite(a):
            b = a ^ 0x8000_0000  # exact cancellation
        if n % 11 == 0 and 25 < (a >> 24 & 0x7F) < 0x7F:
            # half an ulp of a, so the sum is an exact tie
            b = (a & 0x8000_0000) | ((a >> 24 & 0x7F) - 25) << 24

        # multiply
        got = fp.mul(a, b)
        if nonfinite(a) or nonfinite(b):
            want = 0x7F000000
        elif zero(a) or zero(b):
            want = 0
        else:
            exact = ref_value(a) * ref_value(b)
            want = ref_round(exact)
            if want == 0x7F000000:
                classes["overflow"] += 1
            if want == 0:
                classes["underflow"] += 1
        res.check(got == want, f"mul {a:08x} {b:08x}: {got:08x}, expected {want:08x}")

        # add and subtract
        for sub in (False, True):
            got = fp.add(a, b, sub)
            if nonfinite(a) or nonfinite(b):
                want = 0x7F000000
            else:
                exact = ref_value(a) - ref_value(b) if sub else ref_value(a) + ref_value(b)
                want = ref_round(exact)
                if exact == 0 and not (zero(a) and zero(b)):
                    classes["cancel"] += 1
                scaled = abs(exact) * 2 ** 200
                if exact != 0 and scaled.denominator == 1 and want != 0x7F000000:
                    q = abs(exact) / Fraction(2) ** (((want >> 24) & 0x7F) - 87)
                    if q.denominator == 2:
                        classes["tie"] += 1
            res.check(got == want, f"add sub={int(sub)} {a:08x} {b:08x}: {got:08x}, "
                      f"expected {want:08x}")

    for name, count in classes.items():
        res.check(count > 0, f"float class {name} never reached by the random operands")

    # complex multiply-subtract, each step rounded
    for n in range(RANDOM_CASES // 3):
        acc = (random_word(rng), random_word(rng))
        x = (random_word(rng), random_word(rng))
        y = (random_word(rng), random_word(rng))
        for conj in (False, True):
            got = fp.cmsub(acc, x, y, conj)
            rr = fp.mul(x[0], y[0])
            ii = fp.mul(x[1], y[1])
            ir = fp.mul(x[1], y[0])
            ri = fp.mul(x[0], y[1])
            want_products = [ref_mul(x[0], y[0]), ref_mul(x[1], y[1]), ref_mul(x[1], y[0]),
                             ref_mul(x[0], y[1])]
            res.check([rr, ii, ir, ri] == want_products, "cmsub products")
            if conj:
                sr = ref_add(rr, ii, 1)
                si = ref_add(ir, ri, -1)
            else:
                sr = ref_add(rr, ii, -1)
                si = ref_add(ri, ir, 1)
            want = (ref_add(acc[0], sr, -1), ref_add(acc[1], si, -1))
            res.check(got == want, f"cmsub conj={int(conj)} {acc} {x} {y}: {got}, expected {want}")

    # conversions
    for n in range(RANDOM_CASES):
        value = rng.randint(-(1 << 55), (1 << 55) - 1) >> rng.randint(0, 54)
        scale = rng.randint(-128, 127)
        got = fp.cvt(value, scale)
        want = ref_round(Fraction(value) * Fraction(2) ** scale)
        res.check(got == want, f"cvt {value} {scale}: {got:08x}, expected {want:08x}")
        a = random_word(rng)
        shift = rng.randint(-40, 40)
        got_q, got_err = fp.to_fixed16_err(a, shift)
        if nonfinite(a):
            want_q, want_err = 0, True
        else:
            n_round = round(ref_value(a) * Fraction(2) ** shift)
            want_q = max(-32768, min(32767, n_round))
            want_err = want_q != n_round
        res.check((got_q, got_err) == (want_q, want_err),
                  f"to_fixed16 {a:08x} {shift}: {got_q} {got_err}, expected {want_q} {want_err}")
    res.check(fp.to_fixed16_err(fp.cvt(65535, -1), 0) == (32767, True), "32767.5 saturates")
    res.check(fp.to_fixed16_err(fp.cvt(-65537, -1), 0) == (-32768, False),
              "-32768.5 rounds to -32768")

    # reciprocal square root: within 2 ulp, and the documented table points
    res.check([fp.rsqrt_seed(0, 0), fp.rsqrt_seed(0, 63), fp.rsqrt_seed(1, 0),
               fp.rsqrt_seed(1, 63)] == [1020, 725, 721, 513], "rsqrt table check points")
    for j in range(64):
        for odd in (0, 1):
            exact = 1024 / np.sqrt((1 + (j + 0.5) / 64) * 2**odd)
            res.check(fp.rsqrt_seed(odd, j) == round(exact), f"rsqrt table entry {odd} {j}")
    for n in range(RANDOM_CASES // 3):
        a = random_word(rng) & 0x7FFF_FFFF
        if n % 50 == 0:
            a = rng.choice([0, 0x8000_0000, 0x7F00_0000, 0xBF00_0000])
        got = fp.rsqrt(a)
        if zero(a) or nonfinite(a) or a >> 31:
            res.check(got == 0x7F000000, f"rsqrt {a:08x} must be non-finite")
            continue
        exact = 1 / np.sqrt(float(ref_value(a)))
        ulp = 2.0 ** (np.floor(np.log2(exact)) - 24)
        res.check(abs(fp.to_float(got) - exact) <= 2 * ulp,
                  f"rsqrt {a:08x}: {fp.to_float(got)} against {exact}")


def ref_mul(a, b):
    if nonfinite(a) or nonfinite(b):
        return 0x7F000000
    return ref_round(ref_value(a) * ref_value(b))


def ref_add(a, b, sign):
    if nonfinite(a) or nonfinite(b):
        return 0x7F000000
    return ref_round(ref_value(a) + sign * ref_value(b))


# ARRAY OPERATORS
# The solver runs on the array forms, so they must give the scalar bits.


def test_float_arrays(res):
    rng = random.Random(SEED + 1)
    a = []
    b = []
    for n in range(4 * RANDOM_CASES):
        first = random_word(rng)
        second = random_word(rng)
        if n % 2 and not nonfinite(first) and not zero(first):
            # exponent gaps on both sides of the point past which one addend vanishes
            exp = min(126, max(1, (first >> 24 & 0x7F) + rng.randint(-30, 30)))
            frac = rng.choice([0, 0xFFFFFF, rng.getrandbits(24)])
            second = rng.getrandbits(1) << 31 | exp << 24 | frac
        a.append(first)
        b.append(second)
    words_a = np.array(a, dtype=np.int64)
    words_b = np.array(b, dtype=np.int64)
    checks = [("mul", fp.mul_array(words_a, words_b), lambda x, y: fp.mul(x, y)),
              ("add", fp.add_array(words_a, words_b), lambda x, y: fp.add(x, y)),
              ("sub", fp.add_array(words_a, words_b, sub=True),
               lambda x, y: fp.add(x, y, sub=True))]
    for name, got, scalar in checks:
        wrong = [(x, y) for x, y, g in zip(a, b, got.tolist()) if g != scalar(x, y)]
        res.check(not wrong, f"{name}_array differs from {name} for {len(wrong)} operand pairs, "
                  f"first {[f'{x:08x} {y:08x}' for x, y in wrong[:1]]}")

    values = [rng.choice([-1, 1]) * rng.getrandbits(rng.randint(0, 61)) for _ in a]
    scales = [rng.randint(-150, 90) for _ in a]
    got = fp.round_array(np.array(values, dtype=np.int64), np.array(scales, dtype=np.int64))
    wrong = sum(g != fp.round_scaled(v, s) for v, s, g in zip(values, scales, got.tolist()))
    res.check(wrong == 0, f"round_array differs from round_scaled in {wrong} cases")

    count = len(a) // 6
    conj = np.array([rng.random() < 0.5 for _ in range(count)])
    parts = [words_a[:count], words_b[:count], words_a[count:2 * count],
             words_b[count:2 * count], words_a[2 * count:3 * count], words_b[2 * count:3 * count]]
    got_re, got_im = fp.cmsub_array((parts[0], parts[1]), (parts[2], parts[3]),
                                    (parts[4], parts[5]), conj_y=conj)
    wrong = 0
    for n in range(count):
        want = fp.cmsub(*[(int(parts[2 * k][n]), int(parts[2 * k + 1][n])) for k in range(3)],
                        conj_y=bool(conj[n]))
        wrong += want != (int(got_re[n]), int(got_im[n]))
    res.check(wrong == 0, f"cmsub_array differs from cmsub in {wrong} cases")


# WINDOW SUMS


def test_cov(res):
    rng = np.random.default_rng(SEED)
    length = 40000
    x_re = rng.integers(-32768, 32768, size=(16, length))
    x_im = rng.integers(-32768, 32768, size=(16, length))
    x_re[3, :500] = -32768
    x_im[3, :500] = -32768
    start = 6
    r_re, r_im = cov.window_covariance(x_re, x_im, start)
    x = x_re.astype(complex) + 1j * x_im
    positions = start + 128 * np.arange(256)
    z = np.zeros((256, 64), dtype=complex)
    for e in range(16):
        for k in range(4):
            q = positions - k
            z[:, 4 * e + k] = np.where(q >= 0, x[e, np.maximum(q, 0)], 0)
    ref = np.einsum("mi,mj->ij", z, z.conj())
    res.check(np.array_equal(r_re, ref.real.astype(np.int64)) and
              np.array_equal(r_im, ref.imag.astype(np.int64)), "window sums against einsum")
    pairs = cov.unique_index()
    unordered = {frozenset((i, j)) if i != j else (i,) for i, j in pairs}
    res.check(len(pairs) == 2080 and len(unordered) == 2080, "2,080 distinct stored entries")
    entries = {(i, j): (int(r_re[i, j]), int(r_im[i, j])) for i, j in pairs}
    back_re, back_im = cov.hermitian_from_entries(entries)
    res.check(np.array_equal(back_re, r_re) and np.array_equal(back_im, r_im),
              "full matrix rebuilt from the stored entries")
    word = cov.pack_row(r_re, r_im, 40)
    mask = (1 << 48) - 1
    field = word >> (96 * 5)
    re = field & mask
    im = field >> 48 & mask
    re -= (1 << 48) if re >> 47 else 0
    im -= (1 << 48) if im >> 47 else 0
    res.check((re, im) == (int(r_re[40, 45]), int(r_im[40, 45])), "row 40 MAC 5 packing")


# BEAMS REPORTED IN THE SOLVE STATUS
# Cases worked by hand from Solve and result: both beams take part at a window
# end in cycle 1000, so the write phase ends and the status is taken in 14,746,
# or in the cycle after an abort taken after the solve ended.


class FixedStatus:
    def __init__(self, word):
        self.word = word

    def status_word(self):
        return self.word


def reported_solve(word, clears, abort_cycle=None):
    solve = chk.Solve(0, 0, 0)
    solve.end_cycle = 1000
    solve.end_participants = (0, 1)
    solve.participants = [0, 1]
    solve.schedule()
    solve.abort_cycle = abort_cycle
    solve.clears = dict(clears)
    solve.result = FixedStatus(word)
    return solve


def test_reported_beams(res):
    gram1 = 1 << 2 | 2 << 20  # BEAM1_FAULT, beam 1 cause 2
    shared = 1 | 1 << 3 | 63 << 8 | 1 << 16 | 1 << 20  # pivot 63, both causes 1
    taken = 1000 + 13746
    fault1 = {"bit": chk.REG["AYB_INT_BEAM1_FAULT"], "from": None, "solve": None,
              "commit": None}
    cases = [
        (gram1, {}, None, gram1, "no beam leaves"),
        (gram1, {1: taken - 1}, None, 0, "beam 1 leaves one cycle before the status"),
        (gram1, {1: taken}, None, gram1, "beam 1 leaves in the cycle of the status"),
        (gram1, {0: 1002}, None, gram1, "beam 0 leaves, beam 1 keeps its fault"),
        (shared, {0: taken - 1}, None, shared & ~(0xF << 16), "shared fault, beam 0 leaves"),
        (gram1, {1: taken - 1}, taken - 2, gram1, "beam 1 leaves in the cycle after an abort"),
        (gram1, {1: taken - 2}, taken - 2, 0, "beam 1 leaves in the cycle of an abort"),
    ]
    for word, clears, abort_cycle, want, what in cases:
        solve = reported_solve(word, clears, abort_cycle)
        got = chk.status_word(solve)
        res.check(got == want, f"{what}: SOLVE_STATUS 0x{got:08x}, expected 0x{want:08x}")
        if word != gram1:
            continue
        shown = chk.event_from(dict(fault1, solve=solve))
        first = abort_cycle + 3 if abort_cycle is not None else taken + 2
        want_bit = first if want else None
        res.check(shown == want_bit, f"{what}: BEAM1_FAULT reads set from {shown}, expected "
                  f"{want_bit}")


# SOLVER


def beam_config(setup, stale=False):
    c_int, f_int = scenario.constraint_set(setup)
    q_int = scenario.quiescent_set(setup)
    rng = random.Random(setup.num_cons)
    cols = []
    for k in range(4):
        if k < setup.num_cons:
            cols.append([(int(c_int[i, k].real), int(c_int[i, k].imag)) for i in range(64)])
        elif stale:
            cols.append([(rng.randint(-32768, 32767), rng.randint(-32768, 32767))
                         for _ in range(64)])
        else:
            cols.append([(0, 0)] * 64)
    f = [(int(f_int[k].real), int(f_int[k].imag)) if k < setup.num_cons else
         ((rng.randint(-9999, 9999), 77) if stale else (0, 0)) for k in range(4)]
    return solver.BeamConfig(setup.num_cons, cols, f, setup.shift,
                             [(int(v.real), int(v.imag)) for v in q_int],
                             setup.quiescent_exp, setup.ttd)


def test_solver(res):
    scn = scenario.get("adapt_i2")
    x_re, x_im = scenario.generate(scn)
    r_re, r_im = cov.window_covariance(x_re, x_im, 2000)
    loading = scn.loading_register()
    r_loaded = lcmv.loaded_matrix(r_re, r_im, loading)
    for k0, k1 in ((4, 1), (2, 3)):
        setups = [scenario.BeamSetup(10.0, 30.0, k0, 3), scenario.BeamSetup(35.0, 200.0, k1, 9)]
        configs = [beam_config(s, stale=True) for s in setups]
        result = solver.solve(r_re, r_im, loading, configs, [True, True])
        res.check(not result.shared_fault and result.status_word() == 0,
                  f"K = {k0}, {k1}: status 0x{result.status_word():08x}")
        for b, setup in enumerate(setups):
            beam = result.beams[b]
            c_int, f_int = scenario.constraint_set(setup)
            c = scenario.c_real(c_int)
            f = scenario.f_real(f_int)
            w_ref = lcmv.weights(r_loaded, c, f)
            w_hw = np.array(solver.real_weights(beam))
            rel = np.linalg.norm(w_hw - w_ref) / np.linalg.norm(w_ref)
            res.check(rel < 1e-3, f"K = {setup.num_cons}: weights differ from SciPy by {rel:.2e}")
            tol = lcmv.constraint_tolerance(beam.exponent)
            res.check(bool(np.all(lcmv.constraint_errors(c, f, w_hw) <= tol)),
                      f"K = {setup.num_cons}: constraint residual over 2^(E-8)")
            r_s, r_in = scenario.model_covariances(scn, setup, setup.ttd)
            gap = lcmv.sinr(w_hw, r_s, r_in) - lcmv.sinr(w_ref, r_s, r_in)
            res.check(abs(gap) < 0.05, f"K = {setup.num_cons}: SINR differs by {gap:.3f} dB")
            peak = max(max(abs(re), abs(im)) for re, im in beam.weights)
            res.check(16384 <= peak <= 32767, f"K = {setup.num_cons}: normalized peak {peak}")

        # stale columns and responses beyond K never reach the result
        clean = solver.solve(r_re, r_im, loading, [beam_config(s) for s in setups], [True, True])
        res.check(all(clean.beams[b].weights == result.beams[b].weights for b in range(2)),
                  f"K = {k0}, {k1}: stale columns changed the result")

    # a beam that does not take part gets nothing
    part = solver.solve(r_re, r_im, loading, configs, [False, True])
    res.check(part.beams[0] is None and part.beams[1].weights == result.beams[1].weights,
              "beam 0 not taking part")

    # dead element: zero loading falls back at its first index, loading solves
    dead = scenario.get("adapt_dead")
    x_re, x_im = scenario.generate(dead)
    r_re, r_im = cov.window_covariance(x_re, x_im, 0)
    configs = [beam_config(s) for s in dead.configs["main"]]
    result = solver.solve(r_re, r_im, 0, configs, [True, True])
    first = 4 * dead.dead_element
    res.check(result.shared_fault and result.pivot == first,
              f"dead element: shared fault {result.shared_fault} at pivot {result.pivot}, "
              f"expected {first}")
    res.check(all(r.cause == solver.CAUSE_SHARED and r.weights == configs[b].quiescent and
                  r.exponent == configs[b].quiescent_exp for b, r in enumerate(result.beams)),
              "dead element: both beams take the committed quiescent set")
    res.check(lcmv.weights(lcmv.loaded_matrix(r_re, r_im, 0), np.eye(64, 1), np.ones(1)) is None,
              "dead element: SciPy factorization fails without loading")
    result = solver.solve(r_re, r_im, dead.loading_register(), configs, [True, True])
    res.check(not result.shared_fault and not any(r.fault for r in result.beams),
              "dead element with loading solves")


# CONSTRAINT CHECK
# The integer test of Constraint check against exact rationals on the real
# values, |c_k^H w - f_k| <= 2^(E - 8), and three kinds of solve.

CHECK_CASES = 24
SPARSE_SNAPSHOT = 100
WINDOW_LENGTH = cov.SNAP_STRIDE * (cov.WIN_SNAPS - 1) + 2


def exact_miss(cfg, weights, exponent):
    scale_c = Fraction(1, 1 << 15)
    scale_w = Fraction(2) ** (exponent - 15)
    misses = []
    for k in range(cfg.num_cons):
        res_re = -Fraction(cfg.f[k][0], 1 << 14)
        res_im = -Fraction(cfg.f[k][1], 1 << 14)
        for (c_re, c_im), (w_re, w_im) in zip(cfg.c[k], weights):
            res_re += (c_re * w_re + c_im * w_im) * scale_c * scale_w
            res_im += (c_re * w_im - c_im * w_re) * scale_c * scale_w
        if res_re ** 2 + res_im ** 2 > Fraction(2) ** (2 * exponent - 16):
            misses.append(k)
    return misses


def one_column(column, response):
    return solver.BeamConfig(1, [column] + [[(0, 0)] * 64] * 3, [response] + [(0, 0)] * 3,
                             20, [(0, 0)] * 64, 0, 0)


def test_check_rule(res):
    unit = [(16384, 0)] + [(0, 0)] * 63
    turned = [(0, 16384)] + [(0, 0)] * 63
    zero = [(0, 0)] * 64
    # weight, response, exponent, column, misses, what
    cases = [
        ((256, 0), (0, 0), 0, unit, [], "real residual exactly at the tolerance"),
        ((257, 0), (0, 0), 0, unit, [0], "real residual one step over"),
        ((256, 0), (0, 0), 0, turned, [], "imaginary residual exactly at the tolerance"),
        ((257, 0), (0, 0), 0, turned, [0], "imaginary residual one step over"),
        ((0, 0), (64, 0), 0, zero, [], "zero weights, |f| at the tolerance"),
        ((0, 0), (0, -65), 0, zero, [0], "zero weights, |f| one step over"),
        ((0, 0), (1, 0), -6, zero, [], "f of one LSB at E = -6"),
        ((0, 0), (1, 0), -7, zero, [0], "f of one LSB at E = -7"),
        ((32767, 0), (4096, 0), -1, unit, [], "saturated part, residual 2^-17 at E = -1"),
        ((1, 0), (0, 0), 31, unit, [], "largest exponent"),
    ]
    for weight, response, exponent, column, want, what in cases:
        cfg = one_column(column, response)
        weights = [weight] + [(0, 0)] * 63
        got = solver.constraint_misses(cfg, weights, exponent)
        res.check(got == want, f"constraint check, {what}: misses {got}, expected {want}")
        res.check(exact_miss(cfg, weights, exponent) == want, f"exact rationals, {what}")

    # random results against exact rationals, many near the tolerance
    rng = random.Random(SEED + 5)
    outcomes = {"met": 0, "missed": 0}
    for n in range(400):
        big_k = rng.randint(1, 4)
        cols = [[(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(64)]
                for _ in range(4)]
        if n % 2:
            index = rng.randrange(64)
            weights = [(0, 0)] * 64
            weights[index] = (rng.randint(-300, 300), rng.randint(-300, 300))
            exponent = rng.randint(-8, -3)
        else:
            weights = [(rng.randint(-32768, 32767), rng.randint(-32768, 32767))
                       for _ in range(64)]
            exponent = rng.randint(-32, 31)
        f = []
        for k in range(4):
            value = sum(complex(*c).conjugate() * complex(*w) for c, w in zip(cols[k], weights))
            value *= 2.0 ** (exponent - 16)
            if abs(value.real) < 32000 and abs(value.imag) < 32000:
                f.append((round(value.real) + rng.randint(-3, 3),
                          round(value.imag) + rng.randint(-3, 3)))
            else:
                f.append((rng.randint(-32768, 32767), rng.randint(-32768, 32767)))
        cfg = solver.BeamConfig(big_k, cols, f, 20, [(0, 0)] * 64, 0, 0)
        got = solver.constraint_misses(cfg, weights, exponent)
        want = exact_miss(cfg, weights, exponent)
        outcomes["missed" if want else "met"] += 1
        res.check(got == want, f"constraint check case {n}: misses {got}, exact {want}")
    for name, count in outcomes.items():
        res.check(count > 0, f"random constraint checks never {name} the tolerance")
    print(f"constraint check rule: {len(cases)} worked cases, random {outcomes}")


def random_column(rng):
    return [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(64)]


def random_quiescent(rng):
    return [(rng.randint(-32767, 32767), rng.randint(-32767, 32767)) for _ in range(64)]


def check_fallback(res, result, cfg, cause, what):
    res.check(result.fault and result.cause == cause and result.weights == cfg.quiescent and
              result.exponent == cfg.quiescent_exp and result.shift == cfg.shift and
              result.ttd == cfg.ttd,
              f"{what}: cause {result.cause}, expected the quiescent set with cause {cause}")


class CheckerStub:
    """Enough of the log checker to run its double-precision test of a cause 5 result."""

    def __init__(self):
        self.outcomes = []

    def check(self, ok, case):
        self.outcomes.append((ok, case))

    def figure(self, text):
        pass


def check_refused(res, result, cfg, what):
    """A cause 5 result must miss in exact rationals and in the log checker's
    double-precision test, and one of cause 0 must meet."""
    if result.cause == solver.CAUSE_CONSTRAINT:
        weights, exponent = result.solved
        missed = exact_miss(cfg, weights, exponent)
        res.check(missed and missed == result.missed,
                  f"{what}: cause 5 with misses {result.missed}, exact misses {missed}")
        c = np.array([[complex(*cfg.c[k][i]) for k in range(cfg.num_cons)]
                      for i in range(64)]) / 2**15
        f = np.array([complex(*cfg.f[k]) for k in range(cfg.num_cons)]) / 2**14
        stub = CheckerStub()
        chk.Checker.check_refused(stub, chk.Solve(0, 0, 0), 0, c, f, result)
        res.check(len(stub.outcomes) == 1 and stub.outcomes[0][0],
                  f"{what}: the log checker does not accept cause 5 ({stub.outcomes})")
    elif result.cause == solver.CAUSE_NONE:
        missed = exact_miss(cfg, result.weights, result.exponent)
        res.check(not missed, f"{what}: cause 0 with a miss of constraints {missed}")


def test_dependent_columns(res):
    """K = 2 with column 1 equal to column 0 and f[0] != f[1] has no solution.

    Rounding leaves the second Gram pivot near zero on either side. A pivot
    that is not positive gives cause 2 at Gram pivot 1, which comes first, and
    a small positive one gives a result that the check refuses with cause 5.
    """
    rng = random.Random(SEED + 6)
    counts = {}
    for n in range(CHECK_CASES // 2):
        data = np.random.default_rng([SEED, 6, n])
        x_re = data.integers(-1500, 1501, size=(16, WINDOW_LENGTH))
        x_im = data.integers(-1500, 1501, size=(16, WINDOW_LENGTH))
        r_re, r_im = cov.window_covariance(x_re, x_im, 0)
        configs = []
        for b in range(2):
            column = random_column(rng)
            f0 = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
            f1 = f0
            while f1 == f0:
                f1 = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
            configs.append(solver.BeamConfig(2, [column, column] + [[(0, 0)] * 64] * 2,
                                             [f0, f1, (0, 0), (0, 0)], 20, random_quiescent(rng),
                                             rng.randint(-32, 31), rng.randint(0, 15)))
        result = solver.solve(r_re, r_im, 0x0001_0000, configs, [True, True])
        res.check(not result.shared_fault, f"dependent columns case {n}: shared fault")
        for b, cfg in enumerate(configs):
            beam = result.beams[b]
            what = f"dependent columns case {n} beam {b}"
            counts[beam.cause] = counts.get(beam.cause, 0) + 1
            if beam.cause == solver.CAUSE_GRAM_PIVOT:
                check_fallback(res, beam, cfg, solver.CAUSE_GRAM_PIVOT, what)
                res.check(beam.gram_fault_index == 1, f"{what}: Gram pivot "
                          f"{beam.gram_fault_index} failed, expected 1")
                continue
            check_fallback(res, beam, cfg, solver.CAUSE_CONSTRAINT, what)
            check_refused(res, beam, cfg, what)
            res.check(result.status_word() >> (16 + 4 * b) & 0xF == solver.CAUSE_CONSTRAINT and
                      result.status_word() >> (1 + b) & 1,
                      f"{what}: SOLVE_STATUS 0x{result.status_word():08x}")
    res.check(counts.get(solver.CAUSE_CONSTRAINT, 0) > 0,
              "dependent columns never reached the constraint check")
    print(f"dependent columns: {2 * (CHECK_CASES // 2)} beams, causes "
          f"{dict(sorted(counts.items()))}")


def test_sparse_window(res):
    """A window with one sample (20, 0) on element 6 at snapshot 100, LOADING = 1.

    The loaded diagonal is near the bottom of the float range, and products of
    the solve flush to zero. Every beam must be solved within the tolerance or
    fall back with cause 5.
    """
    rng = random.Random(SEED + 7)
    counts = {}
    for n in range(CHECK_CASES // 2):
        start = 2 * rng.randint(0, 200)
        x_re = np.zeros((16, start + WINDOW_LENGTH), dtype=np.int64)
        x_im = np.zeros_like(x_re)
        x_re[6, start + cov.SNAP_STRIDE * SPARSE_SNAPSHOT] = 20
        r_re, r_im = cov.window_covariance(x_re, x_im, start)
        configs = []
        for b in range(2):
            big_k = rng.randint(1, 4)
            cols = [random_column(rng) if k < big_k else [(0, 0)] * 64 for k in range(4)]
            f = [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) if k < big_k
                 else (0, 0) for k in range(4)]
            configs.append(solver.BeamConfig(big_k, cols, f, 20, random_quiescent(rng),
                                             rng.randint(-32, 31), rng.randint(0, 15)))
        result = solver.solve(r_re, r_im, 1, configs, [True, True])
        for b, cfg in enumerate(configs):
            beam = result.beams[b]
            what = f"sparse window case {n} beam {b} (K = {cfg.num_cons})"
            counts[beam.cause] = counts.get(beam.cause, 0) + 1
            res.check(beam.cause in (solver.CAUSE_NONE, solver.CAUSE_CONSTRAINT),
                      f"{what}: cause {beam.cause}, expected 0 or 5")
            if beam.cause == solver.CAUSE_CONSTRAINT:
                check_fallback(res, beam, cfg, solver.CAUSE_CONSTRAINT, what)
            check_refused(res, beam, cfg, what)
    print(f"sparse window: {2 * (CHECK_CASES // 2)} beams, causes {dict(sorted(counts.items()))}")


def test_solvable(res):
    """Random plane-wave scenarios and beams, which must solve and pass the check."""
    rng = random.Random(SEED + 8)
    counts = {}
    for n in range(CHECK_CASES // 2):
        scn = scenario.get(rng.choice(["adapt_i1", "adapt_i2", "adapt_i3"]), rng.randint(2, 999))
        x_re, x_im = scenario.generate(scn)
        start = 2 * rng.randint(0, (scn.length - WINDOW_LENGTH) // 2)
        r_re, r_im = cov.window_covariance(x_re, x_im, start)
        loading = scn.loading_register()
        r_loaded = lcmv.loaded_matrix(r_re, r_im, loading)
        setups = [scenario.BeamSetup(rng.uniform(0.0, 45.0), rng.uniform(0.0, 360.0),
                                     rng.randint(1, 4), rng.randint(0, 15),
                                     gain=rng.uniform(0.2, 1.5)) for _ in range(2)]
        configs = [beam_config(setup) for setup in setups]
        result = solver.solve(r_re, r_im, loading, configs, [True, True])
        res.check(result.status_word() == 0, f"solvable case {n} ({scn.name} seed {scn.seed}): "
                  f"SOLVE_STATUS 0x{result.status_word():08x}")
        for b, setup in enumerate(setups):
            beam = result.beams[b]
            what = f"solvable case {n} beam {b} (K = {setup.num_cons})"
            counts[beam.cause] = counts.get(beam.cause, 0) + 1
            res.check(beam.cause == solver.CAUSE_NONE, f"{what}: cause {beam.cause}")
            if beam.cause != solver.CAUSE_NONE:
                continue
            check_refused(res, beam, configs[b], what)
            c_int, f_int = scenario.constraint_set(setup)
            w_ref = lcmv.weights(r_loaded, scenario.c_real(c_int), scenario.f_real(f_int))
            w_hw = np.array(solver.real_weights(beam))
            rel = np.linalg.norm(w_hw - w_ref) / np.linalg.norm(w_ref)
            res.check(rel < 1e-3, f"{what}: weights differ from SciPy by {rel:.2e}")
    print(f"solvable scenarios: {2 * (CHECK_CASES // 2)} beams, causes "
          f"{dict(sorted(counts.items()))}")


# CHECKER RULES
# Cases worked by hand from the interface specification.


def test_checker_rules(res):
    period = chk.SNAP_PERIOD

    # next window start after a WIN_INTERVAL write (Solve and result)
    cases = [
        (100, 563, 563 * period, "write during the window moves the start"),
        (270 * period - 1, 270, 270 * period, "beat of the write is the start beat"),
        (270 * period, 270, 271 * period, "start beat one beat before the write"),
        (300 * period + 19, 270, 301 * period, "interval far below the count"),
        (300 * period + 19, 300, 301 * period, "interval equal to the periods counted"),
        (301 * period - 1, 290, 301 * period, "next whole period is the beat of the write"),
        (17000, 280, 280 * period, "interval still ahead of the count"),
    ]
    for counted, interval, want, what in cases:
        got = chk.start_count(counted, interval)
        res.check(got == want, f"{what}: count {counted}, interval {interval} gives start "
                  f"beat {got}, expected {want}")

    # constraint RAM reads (APB access)
    clear_end = 10 + 256
    cases = [
        (11, [], clear_end, "read in the clear after reset"),
        (400, [], 400, "read with the RAM free"),
        (400, [401], 400, "read in the cycle before a copy starts"),
        (401, [401], 401 + 257, "read in the first cycle of a copy"),
        (657, [401], 658, "read in the last cycle of a copy"),
        (658, [401], 658, "read in the cycle in which the RAM is free again"),
        (100, [clear_end], clear_end + 257, "copy that starts at the end of the clear"),
        (500, [401, 658], 658 + 257, "copy that starts as the one before ends"),
    ]
    for opened, copies, want, what in cases:
        got = chk.ram_read_taken(opened, clear_end, copies)
        res.check(got == want, f"{what}: first access cycle {opened}, copies {copies}, taken "
                  f"in {got}, expected {want}")

    # commit requests (Beam configuration)
    copied = {"request": 100, "start": 101}
    waiting = {"request": 100, "start": None}
    cases = [
        (True, [], 50, False, "first commit"),
        (False, [], 50, True, "unequal pending TTD values"),
        (True, [waiting], 5000, True, "commit while an earlier one waits"),
        (True, [copied], 101, True, "commit in the first cycle of the copy"),
        (True, [copied], 101 + 256, True, "commit in the cycle the earlier one takes effect"),
        (True, [copied], 101 + 257, False, "commit in the cycle after"),
    ]
    for ttd_ok, commits, cycle, want, what in cases:
        got = chk.commit_refused(ttd_ok, commits, cycle)
        res.check(got == want, f"{what}: refused {got}, expected {want}")

    # WIN_END_LO next to a window end (Windows and snapshots)
    ends = [(1000, 0x7FC0), (20000, 0x1_0000_06C0)]
    cases = [(1001, 0), (1002, 0x7FC0), (20001, 0x7FC0), (20002, 0x1_0000_06C0)]
    for cycle, want in cases:
        got = chk.win_end_index(ends, cycle)
        res.check(got == want, f"WIN_END read in cycle {cycle}: 0x{got:x}, expected 0x{want:x}")

    # start behind a read-out (Windows and snapshots)
    res.check(not chk.readout_over(1000 + 402, [1000]), "start in the last cycle but one "
              "of the read-out")
    res.check(chk.readout_over(1000 + 403, [1000]), "start in the last cycle of the read-out")
    res.check(chk.readout_over(5, []), "start with no window before")

    # ENGINE_STATUS of one solve of beam 0 alone (Global block)
    solve = chk.Solve(0, 100, 0)
    c = solve.end_cycle = 100 + 64 * 255
    solve.end_participants = (0,)
    solve.participants = [0]
    solve.schedule()
    cases = [(101, 0), (102, 1), (c + 2, 1), (c + 3, 5), (c + 141, 5), (c + 142, 6),
             (c + 403, 6), (c + 404, 4), (c + 13612, 4), (c + 13613, 12), (c + 13676, 12),
             (c + 13677, 8), (c + 13680, 8), (c + 13681, 0)]
    for cycle, want in cases:
        got = chk.engine_status([solve], [], cycle)
        res.check(got == want, f"ENGINE_STATUS in c + {cycle - c}: 0x{got:x}, expected 0x{want:x}")
    for cycle, want in ((c + 501, 4), (c + 502, 0)):
        got = chk.engine_status([solve], [c + 500], cycle)
        res.check(got == want, f"ENGINE_STATUS in c + {cycle - c} after an abort in c + 500: "
                  f"0x{got:x}, expected 0x{want:x}")

    # beam 1 leaving a solve of both beams around its own slot (Solve and result)
    # leave, beam 1 weights, scale cycle, solve end, SOLVE_CYCLES, phase end
    cases = [
        (None, 64, c + 13743, c + 13743, 13743, c + 13746, "no beam leaves"),
        (c + 13678, 0, None, c + 13678, 13677, c + 13682, "leave before the slot starts"),
        (c + 13679, 1, None, c + 13679, 13679, c + 13683, "leave at the slot start"),
        (c + 13741, 63, None, c + 13741, 13741, c + 13745, "leave at weight 62"),
        (c + 13742, 64, None, c + 13742, 13742, c + 13746, "leave at weight 63"),
        (c + 13743, 64, c + 13743, c + 13743, 13743, c + 13746, "leave at the scale write"),
    ]
    for leave, weights, scale, done, count, phase_end, what in cases:
        solve = chk.Solve(1, 100, 0)
        solve.end_cycle = c
        solve.end_participants = (0, 1)
        solve.participants = [0, 1]
        if leave is not None:
            solve.leaves[1] = leave
        solve.schedule()
        got = (len(solve.slots[1]["writes"]), solve.slots[1]["scale"], solve.done_cycle,
               chk.solve_cycles(solve), solve.phase_end)
        want = (weights, scale, done, count, phase_end)
        res.check(got == want, f"beam 1 {what}: weights, scale, end, SOLVE_CYCLES and phase "
                  f"end {got}, expected {want}")
        res.check(solve.last_write(0) == c + 13677, f"beam 1 {what}: beam 0's last write in "
                  f"c + {solve.last_write(0) - c}, expected c + 13677")

    # write phase behind a forced engine hold (Solve and result)
    c = 1000
    cases = [
        ((0, 1), {}, 0, 13613, 13679, 13743, "no hold"),
        ((0, 1), {13613: 1}, 1, 13614, 13680, 13744, "beam 0 held at its first word"),
        ((0, 1), dict.fromkeys(range(13610, 13617), 1), 4, 13617, 13683, 13747,
         "beam 0 held from three cycles before the phase"),
        ((0, 1), dict.fromkeys(range(13676, 13683), 3), 7, 13613, 13686, 13750,
         "both beams held from beam 0's last weight"),
        ((0, 1), dict.fromkeys(range(13676, 13683), 2), 4, 13613, 13683, 13747,
         "beam 1 held from beam 0's last weight"),
        ((0, 1), dict.fromkeys(range(13613, 13620), 2), 0, 13613, 13679, 13743,
         "beam 1 held over beam 0's first words"),
        ((0, 1), {13678: 1}, 0, 13613, 13679, 13743, "beam 0 held in its slot's last cycle"),
        ((0, 1), {13743: 2, 13744: 2}, 2, 13613, 13679, 13745, "beam 1 held at its scale"),
        ((1,), {13615: 2, 13616: 2}, 2, None, 13617, 13681, "beam 1 alone, held at its first"),
        ((0,), {13678: 2, 13679: 2}, 0, 13613, None, 13677, "beam 0 alone, beam 1 held"),
    ]
    for beams, holds, delay, first0, first1, last, what in cases:
        solve = chk.Solve(0, 0, 0)
        solve.end_cycle = c
        solve.end_participants = beams
        solve.participants = list(beams)
        solve.holds = {c + offset: mask for offset, mask in holds.items()}
        solve.schedule()
        firsts = [solve.slots[b]["writes"][0] - c if solve.slots[b]["writes"] else None
                  for b in range(2)]
        got = (solve.delay, firsts[0], firsts[1], solve.done_cycle - c)
        want = (delay, first0, first1, last)
        res.check(got == want, f"{what}: delay, first writes and last write {got}, expected "
                  f"{want}")
        res.check(chk.solve_cycles(solve) == last, f"{what}: SOLVE_CYCLES "
                  f"{chk.solve_cycles(solve)}, expected {last}")
        phase_end = solve.phase_end - c
        want_end = (13746 if len(beams) == 2 else 13682) + delay
        res.check(phase_end == want_end, f"{what}: write phase ends in c + {phase_end}, "
                  f"expected c + {want_end}")
    solve = chk.Solve(0, 0, 0)
    solve.end_cycle = c
    solve.end_participants = (0, 1)
    solve.participants = [0, 1]
    solve.holds = {c + 13645 + n: 1 for n in range(7)}
    solve.schedule()
    got = [solve.slots[0]["writes"][i] - c for i in (31, 32, 63)] + [solve.slots[0]["scale"] - c]
    res.check(got == [13644, 13652, 13683, 13684], f"beam 0 held at word 32: words 31, 32, 63 "
              f"and scale in c + {got}, expected [13644, 13652, 13683, 13684]")
    for cycle, want in ((c + 13749, 12), (c + 13750, 8), (c + 13751, 8), (c + 13752, 0)):
        got = chk.engine_status([solve], [], cycle)
        res.check(got == want, f"ENGINE_STATUS in c + {cycle - c} with 7 cycles held: "
                  f"0x{got:x}, expected 0x{want:x}")
    solve.leaves = {1: c + 13692}
    solve.schedule()
    res.check(solve.hold_conflict, "a clear of ADAPTIVE in a held write phase is marked "
              "as not modelled")

    # byte merging of a register write with partial strobes
    res.check(chk.merge(563, 0x0000_0110, 0b0001) & 0x3FF == 0x210,
              "WIN_INTERVAL low byte merged onto 563")
    res.check(chk.merge(28800, 0xFFFF_FFFF, 0) == 28800, "PSTRB 0000 changes nothing")


def main():
    res = Results()
    for test in (test_float, test_float_arrays, test_cov, test_reported_beams, test_solver,
                 test_check_rule, test_dependent_columns, test_sparse_window, test_solvable,
                 test_checker_rules):
        try:
            test(res)
        except Exception:  # a crash is a failure, never a skip
            traceback.print_exc()
            res.check(False, f"{test.__name__} crashed")
    print(f"{res.passed} passed, {res.failed} failed")
    return 0 if res.failed == 0 and res.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
