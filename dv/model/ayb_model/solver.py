import dataclasses

import numpy as np

from . import fparith as fp

N = 64
MAX_CONS = 4
NUM_BEAM = 2
STORED_DIST = 32

# Beam fault causes
CAUSE_NONE = 0
CAUSE_SHARED = 1
CAUSE_GRAM_PIVOT = 2
CAUSE_NONFINITE = 3
CAUSE_RANGE = 4
CAUSE_CONSTRAINT = 5

# Constraint check: a miss when |d|^2 exceeds this, d = (c^H w - f) 2^(45 - E)
CHECK_LIMIT = 1 << 74

ZERO_C = (fp.ZERO, fp.ZERO)


@dataclasses.dataclass
class BeamConfig:
    """Committed configuration of one beam, integers as in the registers."""
    num_cons: int
    c: list  # c[k][i] = (re, im), Q1.15, columns k >= num_cons ignored
    f: list  # f[k] = (re, im), Q2.14
    shift: int  # SH, 0..63
    quiescent: list  # 64 x (re, im), 16 bits
    quiescent_exp: int  # Eq, -32..31
    ttd: int  # common TTD


@dataclasses.dataclass
class BeamResult:
    fault: bool
    cause: int
    weights: list  # 64 x (re, im) as written to the shadow
    exponent: int
    shift: int
    ttd: int
    gram_fault_index: int = -1
    missed: list = dataclasses.field(default_factory=list)  # constraints k that the check missed
    solved: tuple = None  # (weights, exponent) that the constraint check refused


@dataclasses.dataclass
class SolveResult:
    shared_fault: bool
    pivot: int
    nonfinite: bool
    beams: list  # BeamResult or None for a beam that does not take part

    def status_word(self):
        word = int(self.shared_fault) | int(self.nonfinite) << 3 | (self.pivot & 0x3F) << 8
        for b, result in enumerate(self.beams):
            if result is None:
                continue
            if result.fault and result.cause != CAUSE_SHARED:
                word |= 1 << (1 + b)
            word |= (result.cause & 0xF) << (16 + 4 * b)
        return word


# COMPLEX HELPERS


def neg(x):
    return (x[0] ^ 0x8000_0000, x[1] ^ 0x8000_0000)


def conj(x):
    return (x[0], x[1] ^ 0x8000_0000)


def real(d):
    return (d, fp.ZERO)


def cms(acc, x, y):
    return fp.cmsub(acc, x, y, conj_y=False)


def cmsc(acc, x, y):
    return fp.cmsub(acc, x, y, conj_y=True)


def good(d):
    sign, exp, _ = fp.fields(d)
    return exp != fp.EXP_NONFINITE and exp != 0 and sign == 0


class Tracker:
    """Non-finite results of one owner."""

    def __init__(self):
        self.hit = False

    def real(self, value):
        if fp.is_nonfinite(value):
            self.hit = True
        return value

    def cplx(self, value):
        if fp.is_nonfinite(value[0]) or fp.is_nonfinite(value[1]):
            self.hit = True
        return value

    def arrays(self, *values):
        for value in values:
            if np.any(value >> fp.FRAC_W & fp.EXP_NONFINITE == fp.EXP_NONFINITE):
                self.hit = True
        return values


# STORED MATRIX


def stored_distances(t):
    return range(1, STORED_DIST + 1) if t < N // 2 else range(1, STORED_DIST)


def stored_index():
    """Row t, distance s and column (t + s) mod 64 of every stored off-diagonal entry."""
    pairs = [(t, s) for t in range(N) for s in stored_distances(t)]
    rows = np.array([t for t, _ in pairs], dtype=np.int64)
    dists = np.array([s for _, s in pairs], dtype=np.int64)
    return rows, dists, (rows + dists) % N


STORED_ROW, STORED_DIST_INDEX, STORED_COL = stored_index()


# SOLVE


def solve(r_re, r_im, loading, configs, taking_part):
    """Bit-accurate solve of one window.

    r_re, r_im: exact window sums, full 64 x 64 (only stored entries are read).
    loading: LOADING register. configs: committed BeamConfig of both beams.
    taking_part: per beam, adaptive at the window end.
    """
    shared = Tracker()
    beam_nf = [Tracker(), Tracker()]

    # Conversion and loading
    v = [dict() for _ in range(N)]
    for t in range(N):
        for s in stored_distances(t):
            q = (t + s) % N
            v[t][s] = shared.cplx((fp.cvt(int(r_re[t][q]), -32), fp.cvt(int(r_im[t][q]), -32)))
    r0 = [shared.real(fp.cvt(int(r_re[p][p]), -32)) for p in range(N)]
    total = sum(int(r_re[p][p]) for p in range(N))
    mean = shared.real(fp.cvt(total, -38))
    rho = shared.real(fp.cvt(loading & 0xFFFF_FFFF, -24))
    lam = shared.real(fp.mul(rho, mean))
    d = [shared.real(fp.add(r0[p], lam)) for p in range(N)]

    b_rhs = [[ZERO_C] * (MAX_CONS * NUM_BEAM) for _ in range(N)]
    f_vec = []
    for b, cfg in enumerate(configs):
        for k in range(cfg.num_cons):
            for i in range(N):
                re, im = cfg.c[k][i]
                b_rhs[i][MAX_CONS * b + k] = beam_nf[b].cplx((fp.cvt(re, -15), fp.cvt(im, -15)))
        f_vec.append([beam_nf[b].cplx((fp.cvt(cfg.f[k][0], -14), fp.cvt(cfg.f[k][1], -14)))
                      if k < cfg.num_cons else ZERO_C for k in range(MAX_CONS)])

    # Factorization
    # Every update of step j is elementwise once column j is known, so each step
    # runs as two calls of the array operators, which give the scalar bits.
    v_re = np.zeros((N, STORED_DIST + 1), dtype=np.int64)
    v_im = np.zeros((N, STORED_DIST + 1), dtype=np.int64)
    for t, s, _ in zip(STORED_ROW.tolist(), STORED_DIST_INDEX.tolist(), STORED_COL.tolist()):
        v_re[t, s], v_im[t, s] = v[t][s]
    d = np.array(d, dtype=np.int64)
    rhs_re = np.array([[z[0] for z in row] for row in b_rhs], dtype=np.int64)
    rhs_im = np.array([[z[1] for z in row] for row in b_rhs], dtype=np.int64)
    gram_re = np.zeros((NUM_BEAM, MAX_CONS, MAX_CONS), dtype=np.int64)
    gram_im = np.zeros((NUM_BEAM, MAX_CONS, MAX_CONS), dtype=np.int64)
    upper_b, upper_k, upper_l = np.nonzero(np.triu(np.ones((NUM_BEAM, MAX_CONS, MAX_CONS),
                                                           dtype=bool)))
    gram_x = MAX_CONS * upper_b + upper_l
    gram_y = MAX_CONS * upper_b + upper_k
    num_rhs = MAX_CONS * NUM_BEAM
    rhs_beam = np.arange(num_rhs) // MAX_CONS
    q_rcp = [fp.ZERO] * N
    pivot_fault = -1
    for j in range(N):
        # column j below the diagonal, A[p][j] = conj(v[j][p - j]) or v[p][j - p + 64]
        rows = np.arange(j + 1, N)
        count = len(rows)
        near = rows - j <= STORED_DIST
        near_dist = np.minimum(rows - j, STORED_DIST)
        far_dist = np.clip(j - rows + N, 0, STORED_DIST)
        a_re = np.where(near, v_re[j, near_dist], v_re[rows, far_dist])
        a_im = np.where(near, v_im[j, near_dist] ^ fp.SIGN, v_im[rows, far_dist])
        z_re = rhs_re[j].copy()
        z_im = rhs_im[j].copy()

        pivot = int(d[j])
        if not good(pivot) and pivot_fault < 0:
            pivot_fault = j
        root = shared.real(fp.rsqrt(pivot))
        q_rcp[j] = shared.real(fp.mul(root, root))

        # n = a q and zq = z q
        size = count + num_rhs
        scaled_re, scaled_im = fp.cmsub_array(
            (np.zeros(size, dtype=np.int64), np.zeros(size, dtype=np.int64)),
            (np.concatenate([a_re, z_re]), np.concatenate([a_im, z_im])),
            (np.full(size, q_rcp[j], dtype=np.int64), np.zeros(size, dtype=np.int64)))
        n_re, n_im = shared.arrays(scaled_re[:count], scaled_im[:count])
        zq_re = scaled_re[count:]
        zq_im = scaled_im[count:]
        for b in range(NUM_BEAM):
            beam_nf[b].arrays(zq_re[rhs_beam == b], zq_im[rhs_beam == b])

        # trailing stored entries, diagonal, right-hand sides and Gram matrices
        sel = (STORED_ROW > j) & (STORED_COL > j)
        t = STORED_ROW[sel]
        s = STORED_DIST_INDEX[sel]
        q = STORED_COL[sel] - j - 1
        rhs_x = np.repeat(np.arange(count), num_rhs)
        rhs_y = np.tile(np.arange(num_rhs), count)
        parts = [
            # (acc, x, y, conj)
            ((v_re[t, s], v_im[t, s]), (n_re[t - j - 1], n_im[t - j - 1]),
             (a_re[q] ^ fp.SIGN, a_im[q] ^ fp.SIGN), True),
            ((d[rows], np.zeros(count, dtype=np.int64)), (n_re, n_im),
             (a_re ^ fp.SIGN, a_im ^ fp.SIGN), True),
            ((rhs_re[rows].ravel(), rhs_im[rows].ravel()), (n_re[rhs_x], n_im[rhs_x]),
             (z_re[rhs_y] ^ fp.SIGN, z_im[rhs_y] ^ fp.SIGN), False),
            ((gram_re[upper_b, upper_k, upper_l], gram_im[upper_b, upper_k, upper_l]),
             (zq_re[gram_x], zq_im[gram_x]), (z_re[gram_y], z_im[gram_y]), True),
        ]
        conj = np.concatenate([np.full(len(p[0][0]), p[3]) for p in parts])
        new_re, new_im = fp.cmsub_array(
            *[(np.concatenate([p[i][0] for p in parts]), np.concatenate([p[i][1] for p in parts]))
              for i in range(3)], conj_y=conj)
        ends = np.cumsum([len(p[0][0]) for p in parts])
        v_new, d_new, rhs_new, gram_new = zip(np.split(new_re, ends[:-1]),
                                              np.split(new_im, ends[:-1]))

        v_re[t, s], v_im[t, s] = shared.arrays(*v_new)
        d[rows] = shared.arrays(d_new[0])[0]
        rhs_new = (rhs_new[0].reshape(count, num_rhs), rhs_new[1].reshape(count, num_rhs))
        for b in range(NUM_BEAM):
            beam_nf[b].arrays(rhs_new[0][:, rhs_beam == b], rhs_new[1][:, rhs_beam == b])
            beam_nf[b].arrays(gram_new[0][upper_b == b], gram_new[1][upper_b == b])
        rhs_re[rows], rhs_im[rows] = rhs_new
        gram_re[upper_b, upper_k, upper_l], gram_im[upper_b, upper_k, upper_l] = gram_new

    gram = [[list(zip(re, im)) for re, im in zip(gram_re[b].tolist(), gram_im[b].tolist())]
            for b in range(NUM_BEAM)]

    shared_fault = pivot_fault >= 0 or shared.hit
    results = []
    for b, cfg in enumerate(configs):
        if not taking_part[b]:
            results.append(None)
            continue
        if shared_fault:
            results.append(fallback(cfg, CAUSE_SHARED))
            continue
        results.append(beam_solve(b, cfg, gram[b], f_vec[b], (rhs_re, rhs_im), q_rcp,
                                  (v_re, v_im), beam_nf[b]))
    return SolveResult(shared_fault=shared_fault, pivot=max(pivot_fault, 0),
                       nonfinite=shared.hit, beams=results)


def fallback(cfg, cause):
    return BeamResult(fault=True, cause=cause, weights=list(cfg.quiescent),
                      exponent=cfg.quiescent_exp, shift=cfg.shift, ttd=cfg.ttd)


def beam_solve(b, cfg, gram, f_vec, rhs, q_rcp, v, nf):
    big_k = cfg.num_cons

    # Padded Gram matrix, lower triangle
    h = [[ZERO_C] * MAX_CONS for _ in range(MAX_CONS)]
    for l in range(MAX_CONS):
        h[l][l] = real(gram[l][l][0]) if l < big_k else real(fp.ONE)
        for k in range(l):
            h[l][k] = conj(gram[k][l]) if l < big_k else ZERO_C
    z = list(f_vec)

    gram_fault = -1
    p_rcp = [fp.ZERO] * MAX_CONS
    for k in range(MAX_CONS):
        if not good(h[k][k][0]) and gram_fault < 0:
            gram_fault = k
        root = nf.real(fp.rsqrt(h[k][k][0]))
        p_rcp[k] = nf.real(fp.mul(root, root))
        m = {l: nf.cplx(cms(ZERO_C, h[l][k], real(p_rcp[k]))) for l in range(k + 1, MAX_CONS)}
        for l in range(k + 1, MAX_CONS):
            for i in range(l, MAX_CONS):
                value = nf.cplx(cmsc(h[i][l], m[i], neg(h[l][k])))
                h[i][l] = real(value[0]) if i == l else value
        for l in range(k + 1, MAX_CONS):
            z[l] = nf.cplx(cms(z[l], m[l], neg(z[k])))

    g = [ZERO_C] * MAX_CONS
    for k in range(MAX_CONS - 1, -1, -1):
        s = z[k]
        for l in range(MAX_CONS - 1, k, -1):
            s = nf.cplx(cmsc(s, g[l], h[l][k]))
        g[k] = nf.cplx((fp.mul(p_rcp[k], s[0]), fp.mul(p_rcp[k], s[1])))

    # T = Z g, then L'^H w = D^-1 T, each step elementwise over the rows
    rhs_re, rhs_im = rhs
    v_re, v_im = v
    col = MAX_CONS * b
    t_re = np.zeros(N, dtype=np.int64)
    t_im = np.zeros(N, dtype=np.int64)
    for k in range(MAX_CONS):
        g_re = np.full(N, g[k][0] ^ fp.SIGN, dtype=np.int64)
        g_im = np.full(N, g[k][1] ^ fp.SIGN, dtype=np.int64)
        t_re, t_im = nf.arrays(*fp.cmsub_array((t_re, t_im), (rhs_re[:, col + k],
                                                               rhs_im[:, col + k]), (g_re, g_im)))
    w = [ZERO_C] * N
    for i in range(N - 1, 0, -1):
        w[i] = nf.cplx((fp.mul(q_rcp[i], int(t_re[i])), fp.mul(q_rcp[i], int(t_im[i]))))
        # rows within the stored distance take v[p][i - p], the others conj(v[i][p - i + 64])
        rows = np.arange(i)
        far = i - rows > STORED_DIST
        far_dist = np.clip(rows - i + N, 0, STORED_DIST)
        near_dist = np.minimum(i - rows, STORED_DIST)
        y_re = np.where(far, v_re[i, far_dist], v_re[rows, near_dist])
        y_im = np.where(far, v_im[i, far_dist], v_im[rows, near_dist])
        t_re[:i], t_im[:i] = nf.arrays(*fp.cmsub_array(
            (t_re[:i], t_im[:i]), (np.full(i, w[i][0], dtype=np.int64),
                                   np.full(i, w[i][1], dtype=np.int64)),
            (y_re, y_im), conj_y=far))
    w[0] = nf.cplx((fp.mul(q_rcp[0], int(t_re[0])), fp.mul(q_rcp[0], int(t_im[0]))))

    # Normalization
    exps = [fp.fields(part)[1] for wi in w for part in wi if not fp.is_zero(part)]
    if exps:
        top = max(exps)
        exponent = top - 62
        weights = [(fp.to_fixed16(wi[0], 77 - top), fp.to_fixed16(wi[1], 77 - top)) for wi in w]
    else:
        exponent = 0
        weights = [(0, 0)] * N
    range_fault = exponent < -32 or exponent > 31 or not 0 <= cfg.shift - exponent <= 47

    if gram_fault >= 0:
        result = fallback(cfg, CAUSE_GRAM_PIVOT)
        result.gram_fault_index = gram_fault
        return result
    if nf.hit:
        return fallback(cfg, CAUSE_NONFINITE)
    if range_fault:
        return fallback(cfg, CAUSE_RANGE)
    missed = constraint_misses(cfg, weights, exponent)
    if missed:
        result = fallback(cfg, CAUSE_CONSTRAINT)
        result.missed = missed
        result.solved = (weights, exponent)
        return result
    return BeamResult(fault=False, cause=CAUSE_NONE, weights=weights, exponent=exponent,
                      shift=cfg.shift, ttd=cfg.ttd)


def constraint_misses(cfg, weights, exponent):
    """Constraints k < K that the 16-bit result misses, in exact integers.

    weights are the 64 (W_re, W_im) as the bank receives them and exponent is
    E, which must be in range. The test |d|^2 > 2^74 with
    d = P 2^15 - f 2^(31 - E) is |c_k^H w - f_k| > 2^(E - 8) on the real values.
    """
    misses = []
    for k in range(cfg.num_cons):
        p_re = 0
        p_im = 0
        for (c_re, c_im), (w_re, w_im) in zip(cfg.c[k], weights):
            c_re, c_im, w_re, w_im = int(c_re), int(c_im), int(w_re), int(w_im)
            p_re += c_re * w_re + c_im * w_im
            p_im += c_re * w_im - c_im * w_re
        f_re, f_im = (int(part) for part in cfg.f[k])
        d_re = (p_re << 15) - (f_re << (31 - exponent))
        d_im = (p_im << 15) - (f_im << (31 - exponent))
        if d_re * d_re + d_im * d_im > CHECK_LIMIT:
            misses.append(k)
    return misses


def real_weights(result):
    """Real values w_i 2^(E - 15) of a bank result, as complex floats."""
    scale = 2.0**(result.exponent - 15)
    return [complex(re, im) * scale for re, im in result.weights]
