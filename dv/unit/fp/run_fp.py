import argparse
import importlib.util
import pathlib
import random
import subprocess
import sys

import fp_ref as ref

REPO = pathlib.Path(__file__).resolve().parents[3]
PROJECT_MODEL = REPO / "dv" / "model" / "ayb_model" / "fparith.py"
RANDOM_COUNT = 6000
MASK32 = 0xFFFF_FFFF

# Corners that every run must reach, per operator
REQUIRED = {
    "mul": ("tie", "overflow", "underflow", "zero in", "nonfinite in"),
    "add": ("tie", "overflow", "underflow", "zero in", "nonfinite in", "cancel"),
    "cmsub": ("tie", "overflow", "zero in", "nonfinite in", "cancel"),
    "rsqrt": ("tie", "zero in", "nonfinite in", "negative in"),
    "from_fixed": ("tie", "overflow", "underflow", "zero in"),
    "to_fixed16": ("tie", "saturate", "zero in", "nonfinite in"),
}


def word(sign, exp, frac):
    assert sign in (0, 1) and 0 <= exp <= 127 and 0 <= frac < 1 << 24
    return (sign << 31) | (exp << 24) | frac


def sparse_fraction(rng):
    """Fractions with few set bits, so that products and sums often tie."""
    frac = 0
    for _ in range(rng.randint(0, 3)):
        frac |= 1 << rng.randrange(24)
    return frac


def any_fraction(rng):
    pick = rng.random()
    if pick < 0.3:
        return sparse_fraction(rng)
    if pick < 0.4:
        return rng.choice((0, 0xFFFFFF, 0x800000, 0x400000, 0xC00000, 0x000001))
    return rng.getrandbits(24)


def special(rng):
    """A zero or non-finite word with arbitrary sign and fraction."""
    return word(rng.getrandbits(1), rng.choice((0, 127)), rng.getrandbits(24) if rng.random() < 0.5 else 0)


def random_word(rng, low=1, high=126):
    return word(rng.getrandbits(1), rng.randint(low, high), any_fraction(rng))


# STIMULUS


def mul_vectors(rng):
    out = []
    for _ in range(RANDOM_COUNT):
        kind = rng.random()
        if kind < 0.05:
            out.append((special(rng), random_word(rng)))
        elif kind < 0.08:
            out.append((random_word(rng), special(rng)))
        elif kind < 0.2:
            # product exponent near the top of the range
            ea = rng.randint(64, 126)
            eb = max(1, min(126, 126 + 63 - ea + rng.randint(-2, 1)))
            out.append((word(rng.getrandbits(1), ea, any_fraction(rng)), word(rng.getrandbits(1), eb, any_fraction(rng))))
        elif kind < 0.32:
            # product exponent near the bottom of the range
            ea = rng.randint(1, 62)
            eb = max(1, min(126, 64 - ea + rng.randint(-2, 1)))
            out.append((word(rng.getrandbits(1), ea, any_fraction(rng)), word(rng.getrandbits(1), eb, any_fraction(rng))))
        elif kind < 0.38:
            # low product bits placed at a half, or one unit either side of it
            sig_b = (1 << 24) | rng.getrandbits(23) << 1 | 1
            width = rng.choice((24, 25))
            target = (1 << (width - 1)) + rng.choice((-1, 0, 1))
            sig_a = (1 << 24) | (target * pow(sig_b, -1, 1 << width)) % (1 << 24)
            out.append((word(rng.getrandbits(1), rng.randint(40, 80), sig_a & 0xFFFFFF), word(rng.getrandbits(1), rng.randint(40, 80), sig_b & 0xFFFFFF)))
        elif kind < 0.45:
            # 1.5, 1.25 and 1.75 make round and sticky bits from a single odd operand
            b = word(rng.getrandbits(1), rng.randint(40, 80), rng.choice((0x800000, 0x400000, 0xC00000)))
            out.append((random_word(rng, 40, 80), b))
        else:
            out.append((random_word(rng, 20, 100), random_word(rng, 20, 100)))
    return out


def add_vectors(rng):
    out = []
    for _ in range(RANDOM_COUNT):
        kind = rng.random()
        sub = rng.getrandbits(1)
        if kind < 0.05:
            out.append((special(rng), random_word(rng), sub))
        elif kind < 0.08:
            out.append((random_word(rng), special(rng), sub))
        elif kind < 0.16:
            # equal magnitudes, so one of the two signs cancels exactly
            a = random_word(rng)
            out.append((a, a ^ (rng.getrandbits(1) << 31), sub))
        elif kind < 0.3:
            # close operands with massive cancellation
            a = random_word(rng)
            delta = rng.choice((1, 2, 3, rng.getrandbits(4), rng.getrandbits(12)))
            b = (a & 0xFF00_0000) | ((a + delta) & 0xFFFFFF)
            if rng.random() < 0.5:
                b = word(b >> 31, max(1, ((b >> 24) & 0x7F) - 1), rng.getrandbits(24) | 0xFFF000)
            out.append((a, b, sub))
        elif kind < 0.4:
            # near the top of the range
            a = word(rng.getrandbits(1), rng.randint(124, 126), any_fraction(rng))
            b = word(rng.getrandbits(1), rng.randint(120, 126), any_fraction(rng))
            out.append((a, b, sub))
        elif kind < 0.5:
            # near the bottom of the range
            a = word(rng.getrandbits(1), rng.randint(1, 4), any_fraction(rng))
            b = word(rng.getrandbits(1), rng.randint(1, 4), any_fraction(rng))
            out.append((a, b, sub))
        elif kind < 0.65:
            # exponent differences that move bits across the round position
            ea = rng.randint(42, 100)
            eb = ea - rng.choice((1, 2, 23, 24, 25, 26, 27, 28, 29, 31, 32, 40))
            a = word(rng.getrandbits(1), ea, any_fraction(rng))
            b = word(rng.getrandbits(1), eb, sparse_fraction(rng))
            pair = (a, b) if rng.random() < 0.5 else (b, a)
            out.append((pair[0], pair[1], sub))
        else:
            ea = rng.randint(20, 100)
            eb = max(1, min(126, ea + rng.randint(-30, 30)))
            out.append((word(rng.getrandbits(1), ea, any_fraction(rng)), word(rng.getrandbits(1), eb, any_fraction(rng)), sub))
    return out


def complex_word(rng, low, high):
    return (random_word(rng, low, high) << 32) | random_word(rng, low, high)


def cmsub_vectors(rng):
    out = []
    for _ in range(RANDOM_COUNT // 2):
        kind = rng.random()
        conj = rng.getrandbits(1)
        x = complex_word(rng, 40, 80)
        y = complex_word(rng, 40, 80)
        acc = complex_word(rng, 60, 100)
        if kind < 0.1:
            # the accumulator equals the product sum, so a part cancels
            full = ref.fp_cmsub(0, x, y, conj)
            acc = full ^ 0x8000_0000_8000_0000
        elif kind < 0.2:
            parts = [x & MASK32, x >> 32, y & MASK32, y >> 32]
            parts[rng.randrange(4)] = special(rng)
            x = (parts[1] << 32) | parts[0]
            y = (parts[3] << 32) | parts[2]
        elif kind < 0.25:
            acc = (special(rng) << 32) | special(rng)
        elif kind < 0.35:
            x = complex_word(rng, 90, 126)
            y = complex_word(rng, 90, 126)
        elif kind < 0.5:
            acc = complex_word(rng, 40, 80)
        out.append((acc, x, y, conj))
    return out


def rsqrt_vectors(rng):
    out = []
    for exp in (1, 2, 62, 63, 64, 125, 126):
        for frac in (0, 1, 0xFFFFFF, 0x7FFFFF, 0x800000):
            out.append(word(0, exp, frac))
    for j in range(64):
        for frac in ((j << 18), (j << 18) | 0x3FFFF):
            out.append(word(0, rng.randint(1, 126), frac))
    for _ in range(RANDOM_COUNT // 2):
        kind = rng.random()
        if kind < 0.05:
            out.append(special(rng))
        elif kind < 0.1:
            out.append(word(1, rng.randint(1, 126), rng.getrandbits(24)))
        else:
            out.append(word(0, rng.randint(1, 126), any_fraction(rng)))
    return out


def to_word(value, width):
    return value & ((1 << width) - 1)


def from_fixed_vectors(rng):
    out = [(0, 0), (1, 0), (to_word(-1, 56), 0), (1 << 55, 0), ((1 << 55) - 1, 0), (to_word(-(1 << 55) + 1, 56), 7)]
    for _ in range(RANDOM_COUNT):
        kind = rng.random()
        length = rng.randint(1, 55)
        if kind < 0.2:
            # a half after 25 significant bits, with at most the lowest bit below it
            length = rng.randint(26, 55)
            magnitude = (rng.getrandbits(24) | (1 << 24)) << (length - 25)
            magnitude |= (1 << (length - 26)) | rng.getrandbits(1)
        elif kind < 0.25:
            # a zero low half, so negation carries into the high half
            magnitude = (rng.getrandbits(27) | 1) << 28
        else:
            magnitude = rng.getrandbits(length) | (1 << (length - 1))
        signed_value = -magnitude if rng.getrandbits(1) else magnitude
        if kind < 0.45:
            scale = rng.randint(-128, 127)
        elif kind < 0.7:
            # result exponent field near 126 and 127
            scale = 126 - 63 - (magnitude.bit_length() - 1) + rng.randint(-1, 1)
        elif kind < 0.85:
            # result exponent field near 0 and 1
            scale = 1 - 63 - (magnitude.bit_length() - 1) + rng.randint(-1, 1)
        else:
            scale = rng.randint(-60, 20)
        scale = max(-128, min(127, scale))
        out.append((to_word(signed_value, 56), to_word(scale, 8)))
    out.append((0, to_word(-128, 8)))
    return out


def to_fixed16_vectors(rng):
    out = []
    for text in ("32767.5", "32767.25", "32766.5", "-32768.5", "-32767.5", "-32769.5", "0.5", "-0.5", "1.5", "-1.5", "2.5"):
        out.append((ref.encode(ref.Fraction(text)), 0))
    for _ in range(RANDOM_COUNT):
        kind = rng.random()
        shift = rng.randint(-128, 127)
        if kind < 0.05:
            out.append((special(rng), to_word(shift, 8)))
        elif kind < 0.3:
            # half-integer results with small magnitudes and near the limits
            whole = rng.choice((rng.randint(-40000, 40000), rng.randint(-8, 8), rng.randint(32760, 32770) * rng.choice((1, -1))))
            power = rng.randint(-20, 20)
            a = ref.encode(ref.Fraction(2 * whole + 1, 2) * ref.Fraction(2) ** power)
            out.append((a, to_word(-power, 8)))
        elif kind < 0.4:
            # a half with at most the lowest significand bit below it
            distance = rng.randint(9, 25)
            sig = ((1 << 24) | rng.getrandbits(24)) >> distance << distance
            sig |= (1 << (distance - 1)) | rng.getrandbits(1)
            exp = rng.randint(1, 126)
            shift = 87 - exp - distance
            if -128 <= shift <= 127:
                out.append((word(rng.getrandbits(1), exp, sig & 0xFFFFFF), to_word(shift, 8)))
            else:
                out.append((word(rng.getrandbits(1), 87 - distance, sig & 0xFFFFFF), 0))
        elif kind < 0.6:
            # results around the saturation limits
            target = rng.choice((32767, 32768, -32768, -32769)) + rng.random() * 4 - 2
            power = rng.randint(-30, 30)
            a = ref.encode(ref.Fraction(target) * ref.Fraction(2) ** power)
            out.append((a, to_word(-power, 8)))
        else:
            exp = rng.randint(1, 126)
            shift = max(-128, min(127, 87 - exp - rng.randint(0, 30)))
            out.append((random_word(rng, exp, exp), to_word(shift, 8)))
    return out


# CHECKING


def load_project_model():
    if not PROJECT_MODEL.exists():
        return None
    spec = importlib.util.spec_from_file_location("fparith", PROJECT_MODEL)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser(description="Operator test of the solver float units.")
    parser.add_argument("--sim", required=True, help="testbench executable")
    parser.add_argument("--work", required=True, help="folder for vector and result files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim-args", default="", help="extra plusargs of the simulation")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    streams = {
        "mul": mul_vectors(rng),
        "add": add_vectors(rng),
        "cmsub": cmsub_vectors(rng),
        "rsqrt": rsqrt_vectors(rng),
        "from_fixed": from_fixed_vectors(rng),
        "to_fixed16": to_fixed16_vectors(rng),
    }
    count = max(len(v) for v in streams.values())
    for name, vectors in streams.items():
        while len(vectors) < count:
            vectors.append(vectors[rng.randrange(len(vectors))])

    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    vector_path = work / "vectors.hex"
    result_path = work / "results.hex"
    result_path.unlink(missing_ok=True)
    with open(vector_path, "w") as handle:
        for n in range(count):
            a, b = streams["mul"][n]
            aa, ab, sub = streams["add"][n]
            acc, x, y, conj = streams["cmsub"][n]
            value, scale = streams["from_fixed"][n]
            ta, shift = streams["to_fixed16"][n]
            handle.write(
                f"{a:08x} {b:08x} {aa:08x} {ab:08x} {sub:x} {acc:016x} {x:016x} {y:016x} {conj:x} "
                f"{streams['rsqrt'][n]:08x} {value:014x} {scale:02x} {ta:08x} {shift:02x}\n"
            )

    run = subprocess.run([args.sim, f"+vectors={vector_path}", f"+results={result_path}", *args.sim_args.split()],
                         timeout=300)
    if run.returncode != 0 or not result_path.exists():
        print(f"testbench failed with exit code {run.returncode}")
        print("0 passed, 1 failed")
        return 1
    rows = [line.split() for line in result_path.read_text().splitlines()]
    if len(rows) != count or any(len(row) != 6 or "x" in "".join(row).lower() for row in rows):
        print(f"result file malformed: {len(rows)} rows for {count} vectors")
        print("0 passed, 1 failed")
        return 1

    def ours(name, operands):
        if name == "mul":
            return ref.fp_mul(*operands)
        if name == "add":
            return ref.fp_add(*operands)
        if name == "cmsub":
            return ref.fp_cmsub(*operands)
        if name == "rsqrt":
            return ref.fp_rsqrt(operands)
        if name == "from_fixed":
            return ref.fp_from_fixed(*operands)
        q, err = ref.fp_to_fixed16(*operands)
        return (err << 16) | q

    project = load_project_model()
    column = {"mul": 0, "add": 1, "cmsub": 2, "rsqrt": 3, "from_fixed": 4, "to_fixed16": 5}
    passed = failed = 0
    for name, vectors in streams.items():
        ref.events.clear()
        op_pass = op_fail = 0
        for n, operands in enumerate(vectors):
            got = int(rows[n][column[name]], 16)
            want = ours(name, operands)
            if got == want:
                op_pass += 1
            else:
                op_fail += 1
                if op_fail <= 5:
                    print(f"{name} vector {n}: operands {format_operands(operands)} gave {got:x}, expected {want:x}")
            note_inputs(name, operands, want)
        missing = [corner for corner in REQUIRED[name] if ref.events[corner] == 0]
        if missing:
            op_fail += 1
            print(f"{name}: corners not reached: {', '.join(missing)}")
        reached = ", ".join(f"{key} {ref.events[key]}" for key in REQUIRED[name])
        print(f"{name}: {op_pass} passed, {op_fail} failed ({reached})")
        passed += op_pass
        failed += op_fail

    if project is not None:
        p, f = compare_project(project, streams, ours)
        passed += p
        failed += f
    else:
        print("project model: not found, compared with the operator reference only")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def format_operands(operands):
    if isinstance(operands, int):
        return f"{operands:x}"
    return " ".join(f"{v:x}" for v in operands)


def note_inputs(name, operands, want):
    """Count the operand classes that the reference does not see as rounding events."""
    words = []
    if name in ("mul", "add"):
        words = list(operands[:2])
    elif name == "cmsub":
        words = [(operands[i] >> s) & MASK32 for i in range(3) for s in (0, 32)]
    elif name == "rsqrt":
        words = [operands]
        if operands >> 31:
            ref.events["negative in"] += 1
    elif name == "to_fixed16":
        words = [operands[0]]
    elif name == "from_fixed" and operands[0] == 0:
        ref.events["zero in"] += 1
    if any(ref.is_zero(w) for w in words):
        ref.events["zero in"] += 1
    if any(ref.is_nonfinite(w) for w in words):
        ref.events["nonfinite in"] += 1
    finite = not any(ref.is_zero(w) or ref.is_nonfinite(w) for w in words)
    if name == "add" and finite and want == ref.ZERO:
        a, b, sub = operands
        if ref.value(a) == (ref.value(b) if sub else -ref.value(b)):
            ref.events["cancel"] += 1
    if name == "cmsub" and finite and zero_part(want):
        ref.events["cancel"] += 1


def zero_part(z):
    return (z & MASK32) == ref.ZERO or (z >> 32) == ref.ZERO


def compare_project(project, streams, ours):
    """Compare the operator reference with the project model, operator by operator."""

    def pair(z):
        return z & MASK32, z >> 32

    def cmsub(acc, x, y, conj):
        re, im = project.cmsub(pair(acc), pair(x), pair(y), bool(conj))
        return (im << 32) | re

    def to_fixed16(a, shift):
        q, err = project.to_fixed16_err(a, ref.signed(shift, 8))
        return (int(err) << 16) | (q & 0xFFFF)

    adapters = {
        "mul": lambda a, b: project.mul(a, b),
        "add": lambda a, b, sub: project.add(a, b, bool(sub)),
        "cmsub": cmsub,
        "rsqrt": lambda a: project.rsqrt(a),
        "from_fixed": lambda value, scale: project.cvt(ref.signed(value, 56), ref.signed(scale, 8)),
        "to_fixed16": to_fixed16,
    }
    passed = failed = 0
    for name, function in adapters.items():
        agree = disagree = 0
        for operands in streams[name]:
            try:
                theirs = function(operands) if name == "rsqrt" else function(*operands)
            except Exception as error:  # a crash in the model is a disagreement too
                theirs = repr(error)
            if theirs == ours(name, operands):
                agree += 1
            else:
                disagree += 1
                if disagree <= 3:
                    print(f"project model {name}: operands {format_operands(operands)} gave {theirs}")
        print(f"project model {name}: {agree} agree, {disagree} disagree")
        passed += agree
        failed += disagree
    return passed, failed


if __name__ == "__main__":
    sys.exit(main())
