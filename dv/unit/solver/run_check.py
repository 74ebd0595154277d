#!/usr/bin/env python3
import argparse
import pathlib
import subprocess
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))

N = 64
MAX_CONS = 4
LIMIT = 1 << 37  # |d| at the tolerance
# Terms 62 and 63 carry weights 256 and 1, so that a column can be given any P
# that the other terms reach within rounding.
FIX_ROWS = ((62, (256, 0)), (63, (1, 0)))

try:
    from ayb_model import solver as model_solver
except ImportError:
    model_solver = None


def s16(value):
    return int(np.clip(value, -32768, 32767))


def word(re, im):
    return (re & 0xFFFF) | (im & 0xFFFF) << 16


def column_for(weights, target):
    """C of one column with sum conj(C[i]) W[i] = target, or None."""
    column = [(0, 0)] * N
    rest = complex(*target)
    free = [i for i in range(N) if i not in dict(FIX_ROWS)]
    for count, i in enumerate(free):
        w = complex(*weights[i])
        if w == 0:
            continue
        share = rest / (len(free) - count)
        c = (share / w).conjugate()
        c_re, c_im = s16(round(c.real)), s16(round(c.imag))
        column[i] = (c_re, c_im)
        rest -= complex(c_re, -c_im) * w
    for i, (w_re, _) in FIX_ROWS:
        c_re = s16(round(rest.real / w_re))
        c_im = s16(round(-rest.imag / w_re))
        column[i] = (c_re, c_im)
        rest -= complex(c_re, -c_im) * w_re
    return column if rest == 0 else None


def response_for(d, shift, rng):
    """f and P of one part with P 2^15 - f 2^shift = d exactly, or None.

    d must be a multiple of 2^min(shift, 15). f is drawn so that |P| stays
    below 2^33, which the columns reach.
    """
    grain = 1 << min(shift, 15)
    if d % grain:
        return None
    step = (1 << 15) // grain  # f moves P by 1 in steps of this size
    base = (-(d // grain)) % step
    f_limit = min(1 << 15, max(step, 1 << max(0, 48 - shift)))
    for _ in range(64):
        f = base + step * int(rng.integers(-(f_limit // step), f_limit // step + 1))
        if not -32768 <= f < 32768:
            continue
        p, rest = divmod(d + (f << shift), 1 << 15)
        if rest == 0 and abs(p) < 1 << 33:
            return f, p
    return None


def grained(d, exp):
    grain = 1 << min(31 - exp, 15)
    return tuple(int(round(part / grain)) * grain for part in d)


class Beam:
    def __init__(self, rng):
        self.k = int(rng.integers(1, MAX_CONS + 1))
        self.exp = int(rng.integers(-32, 32))
        self.w = [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
                  for _ in range(N)]
        self.c = [[(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
                   for _ in range(N)] for _ in range(MAX_CONS)]
        self.f = [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
                  for _ in range(MAX_CONS)]

    def place(self, rng, targets):
        """Give every column the difference d of targets[k], keeping E."""
        for i, value in FIX_ROWS:
            self.w[i] = value
        shift = 31 - self.exp
        for k, (d_re, d_im) in enumerate(targets):
            for _ in range(16):
                parts = [response_for(d_re, shift, rng), response_for(d_im, shift, rng)]
                if None in parts:
                    return False
                (f_re, p_re), (f_im, p_im) = parts
                column = column_for(self.w, (p_re, p_im))
                if column is not None:
                    self.c[k] = column
                    self.f[k] = (f_re, f_im)
                    break
            else:
                return False
        return True

    def expected(self):
        cfg = model_solver.BeamConfig(num_cons=self.k, c=self.c, f=self.f, shift=0,
                                      quiescent=[(0, 0)] * N, quiescent_exp=0, ttd=0)
        return bool(model_solver.constraint_misses(cfg, self.w, self.exp))


def near_target(rng):
    """A difference d close to |d| = 2^37 on a random angle."""
    angle = rng.uniform(0, 2 * np.pi)
    radius = LIMIT * (1 + rng.choice([-1, 1]) * 10.0**rng.uniform(-12, -5))
    return int(round(radius * np.cos(angle))), int(round(radius * np.sin(angle)))


def small_target(rng):
    return int(rng.integers(-1 << 34, 1 << 34)), int(rng.integers(-1 << 34, 1 << 34))


# Differences on and next to the tolerance, where the carries and the low limbs
# of the squares decide: 2^74 exactly passes, anything above fails.
EDGES = [
    (LIMIT, 0), (LIMIT + 1, 0), (LIMIT - 1, 0), (-LIMIT, 0), (-LIMIT - 1, 0), (0, LIMIT),
    (0, -LIMIT), (0, -LIMIT - 1), (LIMIT, 1), (LIMIT, -1), (LIMIT - 1, 1 << 19),
    (LIMIT - 1, (1 << 19) - 1), (-LIMIT + 1, -(1 << 19)), (1 - LIMIT, 1 - (1 << 19)),
    (LIMIT - (1 << 15), 1 << 26), (LIMIT - (1 << 15), (1 << 26) + (1 << 15)),
    (1 << 36, 1 << 36), (-(1 << 36) - (1 << 35), 1 << 36),
    (0, 0), (LIMIT << 2, 0), (LIMIT + (1 << 15), 0), (-LIMIT - (1 << 15), 0),
]


def build(rng):
    tests = []

    def add(beams, flush_at=0):
        tests.append((beams, flush_at))

    # random data, mostly far from the tolerance
    for _ in range(40):
        add([Beam(rng), Beam(rng)])
    # zero weights, so d = -f 2^(31 - E)
    for _ in range(10):
        beams = [Beam(rng), Beam(rng)]
        for beam in beams:
            beam.w = [(0, 0)] * N
            beam.f = [(int(rng.integers(-64, 64)), int(rng.integers(-64, 64)))] * MAX_CONS
        add(beams)
    # one column near the tolerance, the others well inside it
    while len(tests) < 200:
        beams = []
        for _ in range(2):
            beam = Beam(rng)
            beam.exp = int(rng.integers(-5, 32))
            hot = int(rng.integers(0, MAX_CONS))
            targets = [grained(near_target(rng) if k == hot else small_target(rng), beam.exp)
                       for k in range(MAX_CONS)]
            if beam.place(rng, targets):
                beams.append(beam)
        if len(beams) == 2:
            add(beams)
    # the edges, in every column and at a few exponents
    for index, edge in enumerate(EDGES):
        for exp in (31, 24, 16, -4):
            if grained(edge, exp) != edge:
                continue
            beams = []
            while len(beams) < 2:
                beam = Beam(rng)
                beam.exp = exp
                hot = (index + len(beams)) % MAX_CONS
                beam.k = MAX_CONS if len(beams) else hot + 1
                targets = [edge if k == hot else grained(small_target(rng), exp)
                           for k in range(MAX_CONS)]
                if beam.place(rng, targets):
                    beams.append(beam)
            add(beams)
    # responses too large for the width of P, near the shift limit
    for exp in (-32, -22, -21):
        for f_value in (0, 1, -1):
            beams = [Beam(rng), Beam(rng)]
            for beam in beams:
                beam.exp = exp
                beam.w = [(0, 0)] * N
                beam.f = [(f_value, 0)] * MAX_CONS
            add(beams)
    # flushes of beam 0's pass, before and during the squares of a column
    for flush_at in (3, 66, 70, 80, 200):
        add([Beam(rng), Beam(rng)], flush_at)
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--sim-args", default="", help="extra plusargs of the simulation")
    args = parser.parse_args()
    if model_solver is None:
        print("0 passed, 1 failed")
        print("FAIL: bit-exact model: ayb_model.solver not found")
        return 1
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    tests = build(np.random.default_rng(args.seed))
    lines = [str(len(tests))]
    for beams, flush_at in tests:
        lines.append(f"{beams[0].k} {beams[0].exp} {beams[1].k} {beams[1].exp} {flush_at}")
        lines.extend(f"{word(*f):08x}" for beam in beams for f in beam.f)
        for beam in beams:
            for k in range(MAX_CONS):
                lines.extend(f"{word(*c):08x} {word(*w):08x}" for c, w in zip(beam.c[k], beam.w))
    vectors = work / "vectors.txt"
    vectors.write_text("\n".join(lines) + "\n")
    out = work / "out.txt"
    if out.exists():
        out.unlink()
    run = subprocess.run([args.sim, f"+vectors={vectors}", f"+out={out}", *args.sim_args.split()],
                         timeout=600, check=False)
    if run.returncode != 0 or not out.exists():
        print("0 passed, 1 failed")
        print(f"FAIL: simulation exited with {run.returncode}")
        return 1
    seen = {}
    for line in out.read_text().splitlines():
        parts = line.split()
        if parts[0] == "result":
            seen[int(parts[1])] = (int(parts[2]), int(parts[3]))
    passed = 0
    failed = []
    misses = 0
    for index, (beams, flush_at) in enumerate(tests):
        want = [0 if flush_at and b == 0 else int(beam.expected()) for b, beam in enumerate(beams)]
        misses += sum(want)
        got = seen.get(index)
        if got is not None and list(got) == want:
            passed += 1
        else:
            failed.append(f"test {index}: faults {got}, model {tuple(want)} (K {beams[0].k} and "
                          f"{beams[1].k}, E {beams[0].exp} and {beams[1].exp}, flush {flush_at})")
    print(f"constraint check: {2 * len(tests)} beam passes, {misses} with a miss")
    for line in failed:
        print(f"FAIL: {line}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
