#!/usr/bin/env python3
import argparse
import dataclasses
import os
import pathlib
import subprocess
import sys

import numpy as np
import scipy.linalg

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))

N = 64
NUM_ELEM = 16
NUM_TAP = 4
SNAPS = 256
SNAP_SPACING = 128  # samples between snapshots
ACC_MASK = (1 << 48) - 1
BEAM_BASE = 0x1000
CFG_COMMIT = 0x030
CFG_K = 0x034
CFG_SCALE = 0x038
CFG_TTD_LO = 0x03C
CFG_TTD_HI = 0x040
CFG_F = 0x050
CFG_QW = 0x300
CFG_C = 0x400
# Relative weight error against the double-precision solution.
WEIGHT_TOL = 2.0**-10
# The solve must finish within the adaptation target.
CYCLE_TARGET = 14400
# SOLVE_CYCLES of the interface specification by BEAM_CTRL.ADAPTIVE of both beams
SOLVE_CYCLES = {3: 13743, 1: 13677, 2: 13679, 0: 13618}
# Window-end pulse to cov_win_ready: the estimator's fixed figure, and this testbench's
HANDOVER_ESTIMATOR = 140
HANDOVER_TB = 128
# Beam 0's slot starts in c + 13,613, and this testbench hands over earlier.
WRITE_START = 13613 - (HANDOVER_ESTIMATOR - HANDOVER_TB)
CAUSE_CONSTRAINT = 5
VERBOSE = False

try:
    from ayb_model import solver as model_solver
except ImportError:
    model_solver = None


def element_delay(e, azimuth, elevation):
    """Plane-wave delay in samples across the 4 x 4 half-wavelength tile."""
    row, col = divmod(e, 4)
    return 0.5 * (col * np.sin(azimuth) * np.cos(elevation) + row * np.sin(elevation))


def snapshots(rng, sources, noise, dead=()):
    """Integer space-time snapshots z[m][4e + k] of plane waves plus noise."""
    z = np.zeros((SNAPS, N), dtype=complex)
    times = np.arange(SNAPS) * SNAP_SPACING
    for power, azimuth, elevation, tones in sources:
        freqs = rng.uniform(-0.45, 0.45, tones)
        phases = rng.uniform(0, 2 * np.pi, (tones, SNAPS))
        amp = np.sqrt(power / tones)
        for e in range(NUM_ELEM):
            delay = element_delay(e, azimuth, elevation)
            for k in range(NUM_TAP):
                n = times - k - delay
                value = amp * np.exp(1j * (2 * np.pi * freqs[:, None] * n[None, :] + phases))
                z[:, 4 * e + k] += value.sum(axis=0)
    z += np.sqrt(noise / 2) * (rng.standard_normal(z.shape) + 1j * rng.standard_normal(z.shape))
    z_re = np.clip(np.round(z.real), -32768, 32767).astype(np.int64)
    z_im = np.clip(np.round(z.imag), -32768, 32767).astype(np.int64)
    for e in dead:
        z_re[:, 4 * e:4 * e + 4] = 0
        z_im[:, 4 * e:4 * e + 4] = 0
    return z_re, z_im


def covariance(z_re, z_im):
    """Exact R = sum z z^H in integers."""
    r_re = z_re.T @ z_re + z_im.T @ z_im
    r_im = z_im.T @ z_re - z_re.T @ z_im
    return r_re, r_im


def cov_rows(r_re, r_im):
    """Rows of the estimator read-out as hex words."""
    lines = []
    for t in range(N):
        word = 0
        for s in range(33):
            if s == 32 and t >= 32:
                continue
            q = (t + s) % N
            re = int(r_re[t, q]) & ACC_MASK
            im = int(r_im[t, q]) & ACC_MASK
            word |= (re | im << 48) << (96 * s)
        lines.append(f"{word:0792x}")
    return lines


def steering(azimuth, elevation, tap):
    c = np.zeros(N, dtype=complex)
    for e in range(NUM_ELEM):
        c[4 * e + tap] = np.exp(-2j * np.pi * 0.1 * element_delay(e, azimuth, elevation))
    return c


class Beam:
    def __init__(self, rng, num_cons, shift, look):
        self.num_cons = num_cons
        self.shift = shift
        self.look = look
        cols = []
        for k in range(4):
            vec = steering(look[0] + 0.05 * k, look[1], k % NUM_TAP) * 0.25
            cols.append(vec)
        self.c = [[(int(round(v.real * 32768)), int(round(v.imag * 32768))) for v in col]
                  for col in cols]
        self.f = [(16384, 0)] + [(int(rng.integers(-4000, 4000)), 0) for _ in range(3)]
        self.quiescent = [(int(rng.integers(-30000, 30000)), int(rng.integers(-30000, 30000)))
                          for _ in range(N)]
        self.quiescent_exp = int(rng.integers(-8, 8))
        self.ttd = int(rng.integers(0, 16))

    def writes(self, b):
        base = BEAM_BASE * (b + 1)
        out = [(base + CFG_K, self.num_cons),
               (base + CFG_SCALE, (self.quiescent_exp & 0x3F) | self.shift << 8),
               (base + CFG_TTD_LO, self.ttd * 0x11111111),
               (base + CFG_TTD_HI, self.ttd * 0x11111111)]
        for k in range(4):
            re, im = self.f[k]
            out.append((base + CFG_F + 4 * k, (re & 0xFFFF) | (im & 0xFFFF) << 16))
        for i in range(N):
            re, im = self.quiescent[i]
            out.append((base + CFG_QW + 4 * i, (re & 0xFFFF) | (im & 0xFFFF) << 16))
        for k in range(4):
            for i in range(N):
                re, im = self.c[k][i]
                out.append((base + CFG_C + 0x100 * k + 4 * i, (re & 0xFFFF) | (im & 0xFFFF) << 16))
        out.append((base + CFG_COMMIT, 1))
        return out

    def model_config(self):
        return model_solver.BeamConfig(num_cons=self.num_cons, c=self.c, f=self.f,
                                       shift=self.shift, quiescent=self.quiescent,
                                       quiescent_exp=self.quiescent_exp, ttd=self.ttd)

    def matrices(self):
        k = self.num_cons
        c = np.array([[complex(re, im) / 32768 for re, im in col] for col in self.c[:k]]).T
        f = np.array([complex(re, im) / 16384 for re, im in self.f[:k]])
        return c, f


def constraint_misses(beam, weights, exponent):
    """Constraints k < K for which |c_k^H w - f_k| > 2^(E - 8) on the 16-bit weights.

    In integers, with P = sum conj(C) W, the test is
    |P 2^15 - f 2^(31 - E)|^2 > 2^74.
    """
    missed = []
    for k in range(beam.num_cons):
        p_re = sum(c_re * w_re + c_im * w_im for (c_re, c_im), (w_re, w_im) in
                   zip(beam.c[k], weights))
        p_im = sum(c_re * w_im - c_im * w_re for (c_re, c_im), (w_re, w_im) in
                   zip(beam.c[k], weights))
        d_re = p_re * 2**15 - beam.f[k][0] * 2**(31 - exponent)
        d_im = p_im * 2**15 - beam.f[k][1] * 2**(31 - exponent)
        if d_re * d_re + d_im * d_im > 2**74:
            missed.append(k)
    return missed


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def signed6(value):
    value &= 0x3F
    return value - 0x40 if value & 0x20 else value


# BANK PORT
# The write sequence as the port protocol states it: each beam's slot puts
# weight 0 to 63 and then the scale on the port, a word stays there while the
# hold of its beam is high and is taken in the first cycle with the hold low,
# and the next slot starts two cycles after the scale is taken. A beam that
# does not take part has a slot of two cycles. A beam made manual in cycle t of
# its slot keeps the writes up to t, and the next slot starts in t + 3.


def port_schedule(adaptive, windows, leave=None):
    """Take cycle of every write, held cycles and first cycle of each word on the port."""
    held = set()
    for b, start, end in windows:
        held.update((b, x) for x in range(start, end))
    cycle = WRITE_START
    takes = [[], []]
    stalls = 0
    first = {}
    for b in range(2):
        if not adaptive >> b & 1:
            cycle += 2
            continue
        left = False
        for word in range(N + 1):
            first[b, word] = cycle
            while (b, cycle) in held:
                cycle += 1
                stalls += 1
            if leave is not None and leave[0] == b and cycle > leave[1]:
                left = True
                break
            takes[b].append(cycle)
            cycle += 1
        cycle = leave[1] + 3 if left else cycle + 1
    return takes, stalls, first


def hold_windows(pattern, adaptive, rng):
    """Hold windows (beam, first cycle, end cycle) of a named pattern.

    sweep0 and sweep1 raise the hold of that beam in the first cycle of each of
    its 65 words on the port, for one to three cycles, so the hold rises and
    falls at every word. Around the change of beam, the hold of the other beam
    rises during the scale write of beam 0 and falls on beam 1's first word, and
    the hold of beam 1 rises two cycles before its first word. edges puts the
    holds at the first word, the last weight, the scale and across the change of
    beam only. random and random1 hold both beams, or beam 1, in a quarter of the
    cycles of the write phase.
    """
    windows = []
    if pattern is None:
        return windows
    if pattern.startswith("random"):
        beams = (1,) if pattern == "random1" else (0, 1)
        for b in beams:
            for x in range(WRITE_START - 8, WRITE_START + 200):
                if rng.random() < 0.25:
                    windows.append((b, x, x + 1))
        return windows

    def at(b, word, offset, length, other=None):
        # the window starts offset cycles from the first cycle of the word on
        # the port, with the windows so far in place
        first = port_schedule(adaptive, windows)[2]
        if (b, word) in first:
            start = first[b, word] + offset
            windows.append((b if other is None else other, start, start + length))

    if pattern in ("sweep0", "sweep1"):
        b = int(pattern[-1])
        if b == 1:
            at(0, N, 0, 2)
            at(1, 0, -2, 3)
        for word in range(1 if b == 1 else 0, N + 1):
            at(b, word, 0, 1 + word % 3)
        if b == 0:
            first = port_schedule(adaptive, windows)[2]
            if (0, N) in first and (1, 0) in first:
                windows.append((1, first[0, N], first[1, 0] + 1))
        else:
            at(1, 10, 0, 12, other=0)
    elif pattern == "edges":
        at(0, 0, -4, 6)
        at(0, 1, 0, 1)
        at(0, N - 1, 0, 1)
        at(0, N, 0, 3)
        at(1, 0, -3, 4)
        at(1, N - 1, 0, 2)
        at(1, N, 0, 1)
        at(1, N, 0, 3, other=0)
    else:
        raise ValueError(f"unknown hold pattern {pattern}")
    return windows


def config_lines(beam, b):
    return [f"write {a:04x} {d & 0xFFFFFFFF:08x}" for a, d in beam.writes(b)]


class CaseList:
    """Cases of one simulation and the script that runs them in order."""

    def __init__(self, beams, seed=0):
        self.beams = list(beams)
        self.cases = []
        self.script = []
        # holds draw from their own source, so that they leave the cases' data alone
        self.hold_rng = np.random.default_rng(seed + 1000)
        for b in range(2):
            self.script.extend(config_lines(self.beams[b], b))

    def add(self, name, matrix, loading, adaptive, hold=None, abort=0, reconfigure=(), reset=0,
            expect=None, leave=None):
        for b, beam in reconfigure:
            self.beams[b] = beam
            self.script.extend(config_lines(beam, b))
        r_re, r_im = matrix
        index = len(self.cases)
        windows = hold_windows(hold, adaptive, self.hold_rng)
        # a leave is given as (beam, word) and made in the first cycle of that
        # word on the port
        if leave is not None:
            leave = (leave[0], port_schedule(adaptive, windows)[2][leave])
        self.cases.append(dict(name=name, r_re=r_re, r_im=r_im, loading=loading,
                               adaptive=adaptive, beams=list(self.beams), abort=abort or reset,
                               hold=hold, windows=windows, leave=leave, expect=expect))
        self.script.append(f"adaptive {adaptive}")
        self.script.append(f"loading {loading:08x}")
        self.script.append(" ".join([f"hold {len(windows)}"] +
                                    [f"{b} {start} {end}" for b, start, end in windows]))
        self.script.append("leave -1 -1" if leave is None else f"leave {leave[0]} {leave[1]}")
        if reset:
            # the configuration store is reset too, so the host writes it again
            self.script.append(f"reset {index} {reset}")
            for b in range(2):
                self.script.extend(config_lines(self.beams[b], b))
        elif abort:
            self.script.append(f"abort {index} {abort}")
        else:
            self.script.append(f"solve {index}")


def build_cases(rng):
    """Scenarios and the script that runs them."""
    plan = CaseList([Beam(rng, 1, 15, (0.3, 0.1)), Beam(rng, 4, 15, (-0.4, 0.2))])

    def scenario(name, sources, noise, loading, adaptive, dead=(), hold=None, abort=0,
                 reconfigure=None, reset=0, expect=None, leave=None):
        if reconfigure is not None:
            b, beam = reconfigure
            plan.beams[b] = beam
            plan.script.extend(config_lines(beam, b))
        matrix = covariance(*snapshots(rng, sources, noise, dead))
        plan.add(name, matrix, loading, adaptive, hold=hold, abort=abort, reset=reset,
                 expect=expect, leave=leave)

    interferers = [(1000.0 * 1000, 0.9, -0.2, 6), (1000.0 * 1000, -1.0, 0.4, 6)]
    signal = [(100.0, 0.3, 0.1, 4)]
    scenario("two interferers, K 1 and 4", signal + interferers, 1000.0, 1 << 20, 3)
    scenario("three interferers, random holds on both beams",
             signal + interferers + [(1e6, 0.2, -0.6, 6)], 1000.0, 1 << 18, 3, hold="random")
    scenario("K 2 on beam 1 after K 4", interferers, 1000.0, 1 << 20, 3,
             reconfigure=(1, Beam(rng, 2, 14, (-0.4, 0.2))))
    scenario("K 3 on beam 0, zero loading", interferers, 2000.0, 0, 3,
             reconfigure=(0, Beam(rng, 3, 15, (0.3, 0.1))))
    scenario("abort during the factorization", interferers, 1000.0, 1 << 20, 3, abort=3000)
    scenario("solve after the abort", interferers, 1000.0, 1 << 20, 3)
    scenario("dead element, zero loading", interferers, 1000.0, 0, 3, dead=(5,),
             expect=dict(pivot=20, causes=(1, 1)))
    scenario("full-scale interferer", [(3e8, 0.5, 0.0, 8)], 1000.0, 1 << 16, 3)
    scenario("beam 1 manual", interferers, 1000.0, 1 << 20, 1)
    scenario("shift out of range on beam 1", interferers, 1000.0, 1 << 20, 3,
             reconfigure=(1, Beam(rng, 2, 63, (-0.4, 0.2))))
    scenario("K 4 on both beams", signal + interferers, 1000.0, 1 << 20, 3,
             reconfigure=(1, Beam(rng, 4, 15, (-0.4, 0.2))))
    scenario("K 4 on beam 0", signal + interferers, 1000.0, 1 << 20, 3,
             reconfigure=(0, Beam(rng, 4, 15, (0.3, 0.1))))
    scenario("K 1 on beam 0 after K 4", interferers, 1000.0, 1 << 20, 3,
             reconfigure=(0, Beam(rng, 1, 15, (0.3, 0.1))))
    scenario("K 3 on beam 1 after K 4", interferers, 1000.0, 1 << 20, 3,
             reconfigure=(1, Beam(rng, 3, 15, (-0.4, 0.2))))
    scenario("reset during the back substitution", interferers, 1000.0, 1 << 20, 3,
             reset=11500)
    scenario("first solve after the reset", interferers, 1000.0, 1 << 20, 3)
    scenario("no beam adaptive", interferers, 1000.0, 1 << 20, 0)
    scenario("beam 0 manual", interferers, 1000.0, 1 << 20, 2)
    scenario("hold at every word of beam 0", signal + interferers, 1000.0, 1 << 20, 3,
             hold="sweep0")
    scenario("hold at every word of beam 1", signal + interferers, 1000.0, 1 << 20, 3,
             hold="sweep1")
    scenario("holds at the first and last words, beam 1 alone", interferers, 1000.0, 1 << 20, 2,
             hold="edges")
    scenario("beam 0 made manual at its weight 19", signal + interferers, 1000.0, 1 << 20, 3,
             leave=(0, 19))
    scenario("beam 0 made manual at its last weight", interferers, 1000.0, 1 << 20, 3,
             leave=(0, N - 1))
    scenario("beam 1 made manual at its first weight", interferers, 1000.0, 1 << 20, 3,
             leave=(1, 0))
    scenario("beam 1 made manual at its weight 40", signal + interferers, 1000.0, 1 << 20, 3,
             leave=(1, 40))

    # constraint check: equal columns with different responses cannot both be met
    scenario("equal columns 0 and 1 on beam 0", signal + interferers, 1000.0, 1 << 20, 3,
             reconfigure=(0, equal_columns(Beam(rng, 2, 15, (0.3, 0.1)))),
             expect=dict(pivot=None, causes=(5, 0)))
    scenario("equal columns on beam 0, made manual at its weight 19", signal + interferers,
             1000.0, 1 << 20, 3, leave=(0, 19), expect=dict(pivot=None, causes=(5, 0)))
    plan.add("equal columns 0 and 1 on beam 1, random holds",
             covariance(*snapshots(rng, signal + interferers, 1000.0)), 1 << 20, 3, hold="random",
             reconfigure=[(0, Beam(rng, 2, 15, (0.3, 0.1))),
                          (1, equal_columns(Beam(rng, 3, 15, (-0.4, 0.2))))],
             expect=dict(pivot=None, causes=(0, 5)))
    for index in range(4):
        beams = [random_beam(rng), random_beam(rng)]
        sources = [(100.0, beams[0].look[0], beams[0].look[1], 4)]
        for _ in range(int(rng.integers(1, 4))):
            sources.append((float(10.0**rng.uniform(4, 6)), float(rng.uniform(-1.2, 1.2)),
                            float(rng.uniform(-0.6, 0.6)), 6))
        plan.add(f"random solve {index} with K {beams[0].num_cons} and {beams[1].num_cons}",
                 covariance(*snapshots(rng, sources, 1000.0)), 1 << int(rng.integers(16, 21)), 3,
                 reconfigure=list(enumerate(beams)), expect=dict(pivot=None, causes=(0, 0)))
    return plan.cases, plan.script


def equal_columns(beam):
    """Column 1 repeats column 0, while f[1] differs from f[0]."""
    beam.c[1] = list(beam.c[0])
    return beam


def random_beam(rng):
    look = (float(rng.uniform(-0.6, 0.6)), float(rng.uniform(-0.3, 0.3)))
    return Beam(rng, int(rng.integers(1, 5)), 15, look)


# CORNER CASES
# Each fault case is built to fail at a chosen index or in one beam.
# Rows 7, 15, ..., 63 (p mod 8 = 7) are the last of their group of eight, and
# row 63 is the last sweep.


def dead_taps(rng, sources, noise, taps):
    z_re, z_im = snapshots(rng, sources, noise)
    z_re[:, list(taps)] = 0
    z_im[:, list(taps)] = 0
    return covariance(z_re, z_im)


def zero_diagonal(rng, sources, noise, rows):
    """A covariance whose diagonal is cleared at rows, so those pivots go negative."""
    r_re, r_im = covariance(*snapshots(rng, sources, noise))
    for p in rows:
        r_re[p, p] = 0
    return r_re, r_im


def growth_matrix(rng, sources, noise, span=32, factor=8, pivot=1 << 20):
    """Rows 0..span-1 hold L' D L'^H with -factor below the diagonal of L'.

    The factorization of that block is exact and well inside the float range,
    but L'^-1 and L'^-H have entries up to factor^(span - 1), so a constraint on
    those rows overflows its own substitution. The other rows hold a window
    covariance and do not couple to the block.
    """
    r_re, r_im = covariance(*snapshots(rng, sources, noise))
    r_re[:span, :] = 0
    r_re[:, :span] = 0
    r_im[:span, :] = 0
    r_im[:, :span] = 0
    lower = np.eye(span, dtype=np.int64)
    for p in range(1, span):
        lower[p, p - 1] = -factor
    r_re[:span, :span] = pivot * (lower @ lower.T)
    return r_re, r_im


def restrict(beam, rows):
    """Clear every constraint entry outside rows."""
    keep = set(rows)
    for col in beam.c:
        for i in range(N):
            if i not in keep:
                col[i] = (0, 0)
    return beam


def single_entries(beam, entries):
    """Constraint column k holds only entries[k] = (row, (re, im))."""
    for k, (row, value) in enumerate(entries):
        beam.c[k] = [(0, 0)] * N
        beam.c[k][row] = value
    return beam


def build_corner_cases(rng):
    plan = CaseList([Beam(rng, 4, 15, (0.3, 0.1)), Beam(rng, 4, 15, (-0.4, 0.2))], seed=1)
    interferers = [(1000.0 * 1000, 0.9, -0.2, 6), (1000.0 * 1000, -1.0, 0.4, 6)]
    signal = [(100.0, 0.3, 0.1, 4)]
    both = signal + interferers

    def good():
        return dict(pivot=None, causes=(0, 0))

    def shared(pivot, adaptive=3):
        return dict(pivot=pivot, causes=tuple(1 if adaptive >> b & 1 else 0 for b in range(2)))

    # smaller K on both beams at once
    plan.add("K 4 on both beams", covariance(*snapshots(rng, both, 1000.0)), 1 << 20, 3,
             expect=good())
    plan.add("K 2 on beam 0 and K 1 on beam 1 after K 4",
             covariance(*snapshots(rng, interferers, 1000.0)), 1 << 20, 3,
             reconfigure=[(0, Beam(rng, 2, 15, (0.3, 0.1))), (1, Beam(rng, 1, 15, (-0.4, 0.2)))],
             expect=good())

    # shared pivot faults at the first, a middle and the last index
    plan.add("dead tap 0, zero loading", dead_taps(rng, interferers, 1000.0, [0]), 0, 3,
             expect=shared(0))
    plan.add("dead tap 63, zero loading", dead_taps(rng, interferers, 1000.0, [63]), 0, 3,
             hold="edges", expect=shared(63))
    plan.add("K 4 on both beams after the fault at 63",
             covariance(*snapshots(rng, both, 1000.0)), 1 << 20, 3,
             reconfigure=[(0, Beam(rng, 4, 15, (0.3, 0.1))), (1, Beam(rng, 4, 15, (-0.4, 0.2)))],
             expect=good())
    plan.add("dead tap 31, zero loading", dead_taps(rng, interferers, 1000.0, [31]), 0, 3,
             expect=shared(31))
    plan.add("negative pivot 31 from the updates, small loading",
             zero_diagonal(rng, interferers, 1000.0, [31]), 1 << 10, 3, expect=shared(31))
    plan.add("negative pivot 63 from the updates, zero loading",
             zero_diagonal(rng, interferers, 1000.0, [63]), 0, 3, expect=shared(63))
    plan.add("negative pivots 39 and 63, the first reported",
             zero_diagonal(rng, interferers, 1000.0, [63, 39]), 1 << 8, 3, expect=shared(39))
    plan.add("dead tap 63 with beam 1 alone", dead_taps(rng, interferers, 1000.0, [63]), 0, 2,
             expect=shared(63, adaptive=2))
    plan.add("dead tap 7 with beam 0 alone", dead_taps(rng, interferers, 1000.0, [7]), 0, 1,
             expect=shared(7, adaptive=1))

    # faults of one beam's own solve
    plan.add("non-finite back substitution in beam 0 only",
             growth_matrix(rng, interferers, 1000.0), 0, 3,
             reconfigure=[(0, single_entries(Beam(rng, 1, 15, (0.3, 0.1)), [(31, (16384, 0))])),
                          (1, restrict(Beam(rng, 2, 15, (-0.4, 0.2)), range(32, N)))],
             expect=dict(pivot=None, causes=(3, 0)))
    plan.add("non-finite back substitution in beam 1 only",
             growth_matrix(rng, interferers, 1000.0), 0, 3, hold="random1",
             reconfigure=[(0, restrict(Beam(rng, 3, 15, (0.3, 0.1)), range(32, N))),
                          (1, single_entries(Beam(rng, 2, 15, (-0.4, 0.2)),
                                             [(31, (16384, 0)), (30, (0, 12000))]))],
             expect=dict(pivot=None, causes=(0, 3)))
    plan.add("overflow in beam 1's forward substitution",
             growth_matrix(rng, interferers, 1000.0), 0, 3,
             reconfigure=[(1, single_entries(Beam(rng, 2, 15, (-0.4, 0.2)),
                                             [(0, (16384, 0)), (40, (0, 12000))]))],
             expect=dict(pivot=None, causes=(0, 2)))
    plan.add("K 1 on beam 1 after its overflow", covariance(*snapshots(rng, both, 1000.0)),
             1 << 20, 3, reconfigure=[(1, Beam(rng, 1, 15, (-0.4, 0.2)))], expect=good())
    zero_column = Beam(rng, 3, 15, (-0.4, 0.2))
    zero_column.c[1] = [(0, 0)] * N
    plan.add("Gram pivot fault in beam 1 only", covariance(*snapshots(rng, interferers, 1000.0)),
             1 << 20, 3, reconfigure=[(0, Beam(rng, 4, 15, (0.3, 0.1))), (1, zero_column)],
             expect=dict(pivot=None, causes=(0, 2), gram=(-1, 1)))
    last_zero = Beam(rng, 4, 15, (0.3, 0.1))
    last_zero.c[3] = [(0, 0)] * N
    plan.add("last Gram pivot fault in beam 0 only",
             covariance(*snapshots(rng, interferers, 1000.0)), 1 << 20, 3,
             reconfigure=[(0, last_zero), (1, Beam(rng, 4, 15, (-0.4, 0.2)))],
             expect=dict(pivot=None, causes=(2, 0), gram=(3, -1)))

    # interrupted solves followed by smaller K
    plan.add("abort in the bank writes", covariance(*snapshots(rng, both, 1000.0)), 1 << 20, 3,
             reconfigure=[(1, Beam(rng, 4, 15, (-0.4, 0.2)))], abort=13502)
    plan.add("K 1 on both beams after the abort",
             covariance(*snapshots(rng, interferers, 1000.0)), 1 << 20, 3,
             reconfigure=[(0, Beam(rng, 1, 15, (0.3, 0.1))), (1, Beam(rng, 1, 15, (-0.4, 0.2)))],
             expect=good())
    plan.add("reset in the last sweeps", covariance(*snapshots(rng, both, 1000.0)), 1 << 20, 3,
             reconfigure=[(0, Beam(rng, 4, 15, (0.3, 0.1))), (1, Beam(rng, 4, 15, (-0.4, 0.2)))],
             reset=10000)
    plan.add("K 2 and 3 right after the reset",
             covariance(*snapshots(rng, interferers, 1000.0)), 1 << 20, 3,
             reconfigure=[(0, Beam(rng, 2, 15, (0.3, 0.1))), (1, Beam(rng, 3, 15, (-0.4, 0.2)))],
             expect=good())

    # one beam alone right after the other beam's substitution overflowed
    plan.add("non-finite back substitution in beam 0, beam 0 alone",
             growth_matrix(rng, interferers, 1000.0), 0, 1,
             reconfigure=[(0, single_entries(Beam(rng, 2, 15, (0.3, 0.1)),
                                             [(31, (16384, 0)), (29, (-9000, 9000))]))],
             expect=dict(pivot=None, causes=(3, 0)))
    plan.add("beam 1 alone after it", covariance(*snapshots(rng, both, 1000.0)), 1 << 20, 2,
             reconfigure=[(1, Beam(rng, 4, 15, (-0.4, 0.2)))], expect=good())
    plan.add("non-finite back substitution in beam 1, beam 1 alone",
             growth_matrix(rng, interferers, 1000.0), 0, 2, hold="sweep1",
             reconfigure=[(1, single_entries(Beam(rng, 1, 15, (-0.4, 0.2)),
                                             [(31, (0, 16384))]))],
             expect=dict(pivot=None, causes=(0, 3)))
    plan.add("beam 0 alone after it", covariance(*snapshots(rng, interferers, 1000.0)),
             1 << 20, 1, reconfigure=[(0, Beam(rng, 3, 15, (0.3, 0.1)))], expect=good())
    plan.add("hold at every word of beam 0, beam 0 alone", covariance(*snapshots(rng, both, 1000.0)),
             1 << 20, 1, hold="sweep0", expect=good())

    # aborts in the constraint check, while beam 0 reads C and while beam 1
    # reads its quiescent words
    plan.add("abort in beam 0's constraint reads", covariance(*snapshots(rng, both, 1000.0)),
             1 << 20, 3, reconfigure=[(0, equal_columns(Beam(rng, 2, 15, (0.3, 0.1))))],
             abort=12990)
    plan.add("abort in beam 1's quiescent reads", covariance(*snapshots(rng, both, 1000.0)),
             1 << 20, 3, abort=13430)
    plan.add("K 4 on both beams after the aborts", covariance(*snapshots(rng, both, 1000.0)),
             1 << 20, 3,
             reconfigure=[(0, Beam(rng, 4, 15, (0.3, 0.1))), (1, Beam(rng, 4, 15, (-0.4, 0.2)))],
             expect=good())
    return plan.cases, plan.script


CASE_SETS = {"main": build_cases, "corner": build_corner_cases}


def parse_output(path):
    solves = {}
    aborts = set()
    errors = None
    current = None
    for line in path.read_text().splitlines():
        parts = line.split()
        if parts[0] == "solve":
            index = int(parts[1])
            current = dict(status=int(parts[2], 16), cycles=int(parts[3]),
                           writes=[int(parts[4]), int(parts[5])],
                           done=[int(parts[6]), int(parts[7])],
                           scale=[int(parts[8], 16), int(parts[9], 16)],
                           ttd=[int(parts[10], 16), int(parts[11], 16)],
                           held=int(parts[12]),
                           w=[[0] * N, [0] * N])
            solves[index] = current
        elif parts[0] == "w":
            current["w"][int(parts[1])][int(parts[2])] = int(parts[3], 16)
        elif parts[0] == "abort":
            aborts.add(int(parts[1]))
        elif parts[0] == "errors":
            errors = int(parts[1])
    return solves, aborts, errors


def check(cases, solves, aborts, tb_errors):
    passed = 0
    failed = []

    def verdict(name, ok, detail=""):
        nonlocal passed
        if ok:
            passed += 1
            if VERBOSE:
                print(f"pass: {name}")
        else:
            failed.append(f"{name}: {detail}")

    verdict("testbench checks", tb_errors == 0, f"{tb_errors} testbench errors")
    cycles_seen = set()
    for index, case in enumerate(cases):
        name = f"case {index} ({case['name']})"
        if case["abort"]:
            verdict(name + " abort", index in aborts, "abort not completed")
            continue
        if index not in solves:
            verdict(name, False, "no result")
            continue
        out = solves[index]
        verdict(name + " cycles", 0 < out["cycles"] <= CYCLE_TARGET,
                f"SOLVE_CYCLES {out['cycles']} over {CYCLE_TARGET}")
        # the testbench hands the sums over earlier than the estimator does, and
        # every cycle in which a write is held moves the last write
        leave = case["leave"]
        takes, stalls, _ = port_schedule(case["adaptive"], case["windows"], leave)
        expected_cycles = SOLVE_CYCLES[case["adaptive"]] - (HANDOVER_ESTIMATOR - HANDOVER_TB) + \
            stalls
        if leave is not None:
            # the interface specification's leave rules, as port_schedule applies them
            expected_cycles = max(t[-1] for t in takes if t)
        verdict(name + " SOLVE_CYCLES", out["cycles"] == expected_cycles,
                f"SOLVE_CYCLES {out['cycles']}, expected {expected_cycles} "
                f"({stalls} held cycles)")
        last_take = max((t[-1] for t in takes if t), default=None)
        verdict(name + " last write", last_take is None or last_take == expected_cycles,
                f"port schedule ends in {last_take}, SOLVE_CYCLES {expected_cycles}")
        verdict(name + " held cycles", out["held"] == stalls,
                f"{out['held']} cycles with a held write on the port, expected {stalls}")
        cycles_seen.add((case["adaptive"], out["held"], out["cycles"]))
        r = case["r_re"] + 1j * case["r_im"]
        rho = case["loading"] / 2.0**24
        r_loaded = r + rho * np.trace(r).real / N * np.eye(N)
        part = [bool(case["adaptive"] >> b & 1) for b in range(2)]

        expected = None
        if model_solver is not None:
            configs = [beam.model_config() for beam in case["beams"]]
            try:
                expected = model_solver.solve(case["r_re"].tolist(), case["r_im"].tolist(),
                                              case["loading"], configs, part)
            except Exception as error:  # a model that cannot run is a failure, not a skip
                verdict(name + " bit-exact model", False, f"model raised {error!r}")
                expected = None
            if expected is not None:
                # a beam that left is not reported
                reported = expected
                if leave is not None:
                    beams = list(expected.beams)
                    beams[leave[0]] = None
                    reported = dataclasses.replace(expected, beams=beams)
                verdict(name + " status", out["status"] == reported.status_word(),
                        f"status {out['status']:08x}, model {reported.status_word():08x}")
            if expected is not None and case["expect"] is not None:
                # the scenario must still provoke the outcome it was built for
                want = case["expect"]
                causes = tuple(r.cause if r else 0 for r in expected.beams)
                pivot = expected.pivot if expected.shared_fault else None
                gram = tuple(r.gram_fault_index if r else -1 for r in expected.beams)
                verdict(name + " model outcome as built",
                        pivot == want["pivot"] and causes == want["causes"] and
                        gram == want.get("gram", gram),
                        f"model gives pivot {pivot}, causes {causes} and Gram pivots {gram}, the "
                        f"case was built for pivot {want['pivot']}, causes {want['causes']} "
                        f"and Gram pivots {want.get('gram', 'any')}")

        for b in range(2):
            bname = f"{name} beam {b}"
            if not part[b]:
                verdict(bname + " untouched", out["writes"][b] == 0 and out["done"][b] == 0,
                        f"{out['writes'][b]} writes to a manual beam")
                continue
            beam = case["beams"][b]
            words = out["w"][b]
            w_int = [(signed16(x), signed16(x >> 16)) for x in words]
            if expected is not None and expected.beams[b].cause == CAUSE_CONSTRAINT:
                # the result that the check refused, tested here on its own
                result = expected.beams[b]
                missed = constraint_misses(beam, *result.solved) if result.solved else None
                verdict(bname + " refused result misses", bool(missed) and missed == result.missed,
                        f"constraints {missed} missed by the refused result, model {result.missed}")
            if leave is not None and leave[0] == b:
                kept = len(takes[b])
                verdict(bname + " writes up to the leave",
                        out["writes"][b] == kept and out["done"][b] == 0 and kept < N + 1,
                        f"{out['writes'][b]} writes and {out['done'][b]} done pulses, "
                        f"expected {kept} writes and none")
                if expected is not None:
                    model_words = [tuple(x) for x in expected.beams[b].weights]
                    verdict(bname + " words kept", w_int[:kept] == model_words[:kept] and
                            all(x == 0xDEADBEEF for x in words[kept:]),
                            f"{kept} words expected from the model and the rest untouched")
                continue
            verdict(bname + " writes", out["writes"][b] == 65 and out["done"][b] == 1,
                    f"{out['writes'][b]} writes, {out['done'][b]} done pulses")
            exponent = signed6(out["scale"][b])
            shift = (out["scale"][b] >> 6) & 0x3F
            verdict(bname + " shift and ttd", shift == beam.shift and
                    out["ttd"][b] == beam.ttd * 0x1111111111111111,
                    f"shift {shift}, ttd {out['ttd'][b]:016x}")
            if expected is not None:
                result = expected.beams[b]
                verdict(bname + " bit-exact weights", w_int == [tuple(x) for x in result.weights]
                        and exponent == result.exponent,
                        f"exponent {exponent} vs {result.exponent}, "
                        f"{sum(1 for a, m in zip(w_int, result.weights) if a != tuple(m))} "
                        "weights differ")
            fault = (out["status"] >> (16 + 4 * b)) & 0xF
            if fault:
                verdict(bname + " fallback", w_int == beam.quiescent and
                        exponent == beam.quiescent_exp,
                        f"cause {fault}, fallback weights or Eq differ from the quiescent set")
                continue
            missed = constraint_misses(beam, w_int, exponent)
            verdict(bname + " exact constraint test", not missed,
                    f"written weights miss constraints {missed} of the exact test")
            c, f = beam.matrices()
            w_ref = scipy.linalg.cho_solve(scipy.linalg.cho_factor(r_loaded), c)
            w_ref = w_ref @ np.linalg.solve(c.conj().T @ w_ref, f)
            w_hw = np.array([complex(re, im) for re, im in w_int]) * 2.0**(exponent - 15)
            error = np.linalg.norm(w_hw - w_ref) / np.linalg.norm(w_ref)
            verdict(bname + " weights against SciPy", error <= WEIGHT_TOL,
                    f"relative error {error:.3g} over {WEIGHT_TOL:.3g}")
            miss = np.abs(c.conj().T @ w_hw - f)
            limit = 2.0**(exponent - 8)
            verdict(bname + " constraints", np.all(miss <= limit),
                    f"constraint miss {miss.max():.3g} over {limit:.3g}")

    for adaptive, held, cycles in sorted(cycles_seen):
        print(f"SOLVE_CYCLES {cycles} with ADAPTIVE {adaptive:02b} and {held} held cycles "
              f"(target {CYCLE_TARGET})")
    if model_solver is None:
        failed.append("bit-exact model: ayb_model.solver not found")
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--set", default="main", choices=sorted(CASE_SETS),
                        help="list of cases to run")
    parser.add_argument("--verbose", action="store_true")
    parser.add_argument("--sim-args", default="", help="extra plusargs of the simulation")
    args = parser.parse_args()
    global VERBOSE
    VERBOSE = args.verbose
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    cases, script = CASE_SETS[args.set](rng)
    cov_lines = []
    for case in cases:
        cov_lines.extend(cov_rows(case["r_re"], case["r_im"]))
    (work / "cov.hex").write_text("\n".join(cov_lines) + "\n")
    (work / "script.txt").write_text("\n".join(script) + "\n")
    out = work / "out.txt"
    if out.exists():
        out.unlink()
    run = subprocess.run([args.sim, f"+script={work / 'script.txt'}", f"+cov={work / 'cov.hex'}",
                          f"+out={out}", *args.sim_args.split()], timeout=900, check=False)
    if run.returncode != 0 or not out.exists():
        print("0 passed, 1 failed")
        print(f"FAIL: simulation exited with {run.returncode}")
        return 1
    solves, aborts, tb_errors = parse_output(out)
    passed, failed = check(cases, solves, aborts, tb_errors if tb_errors is not None else -1)
    for line in failed:
        print(f"FAIL: {line}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
