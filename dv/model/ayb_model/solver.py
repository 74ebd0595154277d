import dataclasses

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


# STORED MATRIX


def stored_distances(t):
    return range(1, STORED_DIST + 1) if t < N // 2 else range(1, STORED_DIST)


def lower(v, p, q):
    """A[p][q] for p > q from the stored values."""
    if p - q > STORED_DIST:
        return v[p][q - p + N]
    return conj(v[q][p - q])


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
    q_rcp = [fp.ZERO] * N
    gram = [[[ZERO_C] * MAX_CONS for _ in range(MAX_CONS)] for _ in range(NUM_BEAM)]
    pivot_fault = -1
    for j in range(N):
        a = {p: lower(v, p, j) for p in range(j + 1, N)}
        z = list(b_rhs[j])
        if not good(d[j]) and pivot_fault < 0:
            pivot_fault = j
        root = shared.real(fp.rsqrt(d[j]))
        q_rcp[j] = shared.real(fp.mul(root, root))
        qc = real(q_rcp[j])
        n = {p: shared.cplx(cms(ZERO_C, a[p], qc)) for p in a}
        zq = [beam_nf[c // MAX_CONS].cplx(cms(ZERO_C, z[c], qc)) for c in range(2 * MAX_CONS)]

        for t in range(j + 1, N):
            for s in stored_distances(t):
                q = (t + s) % N
                if q <= j:
                    continue
                v[t][s] = shared.cplx(cmsc(v[t][s], n[t], neg(a[q])))
        for p in range(j + 1, N):
            d[p] = shared.real(cmsc(real(d[p]), n[p], neg(a[p]))[0])
            for c in range(2 * MAX_CONS):
                b_rhs[p][c] = beam_nf[c // MAX_CONS].cplx(cms(b_rhs[p][c], n[p], neg(z[c])))
        for b in range(NUM_BEAM):
            for k in range(MAX_CONS):
                for l in range(k, MAX_CONS):
                    gram[b][k][l] = beam_nf[b].cplx(
                        cmsc(gram[b][k][l], zq[MAX_CONS * b + l], z[MAX_CONS * b + k]))

    shared_fault = pivot_fault >= 0 or shared.hit
    results = []
    for b, cfg in enumerate(configs):
        if not taking_part[b]:
            results.append(None)
            continue
        if shared_fault:
            results.append(fallback(cfg, CAUSE_SHARED))
            continue
        results.append(beam_solve(b, cfg, gram[b], f_vec[b], b_rhs, q_rcp, v, beam_nf[b]))
    return SolveResult(shared_fault=shared_fault, pivot=max(pivot_fault, 0),
                       nonfinite=shared.hit, beams=results)


def fallback(cfg, cause):
    return BeamResult(fault=True, cause=cause, weights=list(cfg.quiescent),
                      exponent=cfg.quiescent_exp, shift=cfg.shift, ttd=cfg.ttd)


def beam_solve(b, cfg, gram, f_vec, b_rhs, q_rcp, v, nf):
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

    # T = Z g, then L'^H w = D^-1 T
    col = MAX_CONS * b
    t_vec = []
    for p in range(N):
        acc = ZERO_C
        for k in range(MAX_CONS):
            acc = nf.cplx(cms(acc, b_rhs[p][col + k], neg(g[k])))
        t_vec.append(acc)
    w = [ZERO_C] * N
    for i in range(N - 1, -1, -1):
        w[i] = nf.cplx((fp.mul(q_rcp[i], t_vec[i][0]), fp.mul(q_rcp[i], t_vec[i][1])))
        for p in range(i):
            if i - p <= STORED_DIST:
                t_vec[p] = nf.cplx(cms(t_vec[p], w[i], v[p][i - p]))
            else:
                t_vec[p] = nf.cplx(cmsc(t_vec[p], w[i], v[i][p - i + N]))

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
    return BeamResult(fault=False, cause=CAUSE_NONE, weights=weights, exponent=exponent,
                      shift=cfg.shift, ttd=cfg.ttd)


def real_weights(result):
    """Real values w_i 2^(E - 15) of a bank result, as complex floats."""
    scale = 2.0**(result.exponent - 15)
    return [complex(re, im) * scale for re, im in result.weights]
