#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants"
SNAPSHOT = ROOT
BUILD_JOBS = 2
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "note"]
OPERATORS = ["invert_condition", "and_or", "add_sub", "relation", "swap_branches",
             "flip_constant_bit", "drop_inversion", "drop_term", "off_by_one"]
SEED = b"ayacucho-abf mutants"
MAX_WAIVED = 2

# Names whose words mark control logic: valids, enables, handshakes, state, counters, selects.
CONTROL_WORDS = set("""valid vld en enable ready busy done start end state st cnt count counter
    sel select req ack hold phase step idx index addr ptr row col slot we wr rd re arm armed swap
    tag pending last first active go load fire live evt commit abort run err fault mode late
    bvalid open take zero fresh wait stall issue grant own owner write read next pass sweep
    seq kick stage flag clear set code op cmd beat pc cycle pipe""".split())

# Simulation binary of each test target, used to tell a build error from a failing run.
BINARIES = {"test-cov": "cov/obj/ayb_cov_tb", "test-fp": "fp/obj/tb_fp",
            "test-solver": "solver/obj_dir/tb_solver", "test-top": "tb/obj/ayb_tb"}
# Make variable that passes simulator arguments to each test target's runs.
RUN_ARGS = {"test-solver": "SOLVER_RUN_ARGS", "test-top": "TB_RUN_ARGS"}
ERROR_LIMIT = 0
ASSERTION_FAILED = re.compile(r"^\[([^\]]*)\] %Error: .*Assertion failed in (\S+?):")
KILL_PATTERNS = re.compile(r"%Error|Assertion failed|\$fatal|watchdog|MISMATCH|\bFAIL|\bERROR|Traceback|"
                           r"\b[1-9]\d* (failed|disagree)")


# CANDIDATE LINES
def unit_of(path):
    name = path.name
    if name.startswith("ayb_fp_"):
        return "fp"
    return path.parent.name


def rtl_files(root):
    files = []
    for path in sorted((root / "rtl").rglob("ayb_*.v")):
        if path.parent.name not in ("top", "common"):
            files.append(path)
    return files


def strip_comment(text):
    return re.sub(r"//.*$", "", text).rstrip()


def split_index_free(text):
    """Mask of characters that sit outside [] and outside replication counts."""
    mask = [True] * len(text)
    depth = 0
    for pos, char in enumerate(text):
        if char == "[":
            depth += 1
        if depth:
            mask[pos] = False
        if char == "]":
            depth = max(depth - 1, 0)
    for match in re.finditer(r"\{\s*(\([^{}]*?\))\s*\{", text):
        for pos in range(match.start(1), match.end(1)):
            mask[pos] = False
    return mask


def region_of(text):
    """Start of the mutable part of a logic line, and its kind, or None."""
    # Reset branches and generate blocks are left out: they are not logic faults.
    if "rst_n" in text or re.search(r"begin\s*:", text):
        return None
    if re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", text):
        return text.index("("), "condition"
    if re.match(r"\s*(localparam|parameter|input|output|inout|integer|genvar|for|function"
                r"|`include|module|case|casez)\b", text):
        return None
    if re.match(r"\s*\.\w+\s*\(", text):
        return None
    depth = 0
    for pos in range(len(text) - 1):
        char = text[pos]
        depth += char in "[({"
        depth -= char in "])}"
        if depth == 0 and (text.startswith(" <= ", pos) or text.startswith(" = ", pos)):
            rhs = pos + (4 if text[pos + 1] == "<" else 3)
            rhs_text = text[rhs:].strip().rstrip(";")
            # Bare constants are reset values and defaults, left out to avoid equivalents.
            if re.fullmatch(r"(\{\s*[\w()+\-* ]+\s*\{)?\s*\d*'?[bdh]?[0-9a-fA-F_]+\s*(\}\})?|'0|'1",
                            rhs_text):
                return None
            return rhs, "assignment"
    return None


def one_bit_names(source):
    names = set()
    pattern = r"^\s*(?:input|output)?\s*(?:wire|reg)\s+(?:signed\s+)?(\[[^\]]*\]\s*)?(\w+)"
    for match in re.finditer(pattern, source, re.MULTILINE):
        if not match.group(1):
            names.add(match.group(2))
    return names


def classify(text, kind, flags):
    """Conditions, case items, counters, names with a control word and one-bit flags are control."""
    if kind == "condition" or re.match(r"\s*[\w']+\s*:", text):
        return "control"
    lhs = re.sub(r"^\s*[\w']+\s*:\s*", "", text)
    lhs = re.sub(r"^\s*(assign|wire|reg)\s+(signed\s+)?(\[[^\]]*\]\s*)?", "", lhs)
    name = re.match(r"\s*\{?\s*(\w+)", lhs)
    words = set(name.group(1).lower().split("_")) if name else set()
    counter = name and re.search(rf"(<=|=)\s*{name.group(1)} [+-] ", text)
    if words & CONTROL_WORDS or counter or (name and name.group(1) in flags):
        return "control"
    return "datapath"


# OPERATORS
def first_free(text, start, pattern):
    mask = split_index_free(text)
    for match in re.finditer(pattern, text[start:]):
        pos = start + match.start()
        if all(mask[pos:start + match.end()]):
            return pos, start + match.end(), match
    return None


def apply_operator(op, text, start):
    """New text of the line with op applied in its mutable part, or None."""
    code = strip_comment(text)
    tail = text[len(code):]
    if op == "invert_condition":
        if not re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", code):
            return None
        depth = 0
        for pos in range(start, len(code)):
            depth += code[pos] == "("
            depth -= code[pos] == ")"
            if depth == 0:
                return code[:start] + "(!" + code[start:pos + 1] + ")" + code[pos + 1:] + tail
        return None
    swaps = {"and_or": (r" (&&|\|\||&|\|) ", {"&&": "||", "||": "&&", "&": "|", "|": "&"}),
             "add_sub": (r" (\+|-) ", {"+": "-", "-": "+"}),
             "relation": (r" (<=|>=|==|!=|<|>) ", {"<": "<=", "<=": "<", ">": ">=", ">=": ">",
                                                  "==": "!=", "!=": "=="})}
    if op in swaps:
        pattern, table = swaps[op]
        hit = first_free(code, start, pattern)
        if not hit:
            return None
        begin, end, match = hit
        return code[:begin] + " " + table[match.group(1)] + " " + code[end:] + tail
    if op == "swap_branches":
        body = code[start:]
        if body.count("?") != 1 or not body.endswith(";"):
            return None
        match = re.fullmatch(r"(.*?) \? (.*?) : (.*?);", body)
        if not match or ":" in match.group(2) or ":" in match.group(3).replace("[", "").split("]")[-1]:
            return None
        if match.group(2) == match.group(3):
            return None
        return code[:start] + f"{match.group(1)} ? {match.group(3)} : {match.group(2)};" + tail
    if op == "flip_constant_bit":
        hit = first_free(code, start, r"\d+'[bh]([0-9a-fA-F_]+)")
        if not hit:
            return None
        begin, end, match = hit
        digits = match.group(1)
        base = 2 if "'b" in match.group(0) else 16
        last = int(digits[-1], base) ^ 1
        flipped = digits[:-1] + format(last, "x" if base == 16 else "b")
        return code[:begin] + match.group(0)[:-len(digits)] + flipped + code[end:] + tail
    if op == "drop_inversion":
        hit = first_free(code, start, r"(?<![!=<>])[!~](?=[\w(])")
        if not hit:
            return None
        begin, end, _ = hit
        return code[:begin] + code[end:] + tail
    if op == "drop_term":
        hit = first_free(code, start, r" (&&|\|\||&|\||\+) !?\w+(\[[^\]]*\])?(?=\s*[;)])")
        if not hit:
            return None
        begin, end, _ = hit
        return code[:begin] + code[end:] + tail
    if op == "off_by_one":
        hit = first_free(code, start, r"(?<![\w'])(\d+'d)?(\d+)(?![\w'])")
        if not hit:
            return None
        begin, end, match = hit
        value = int(match.group(2)) + 1
        if match.group(1):
            width = int(match.group(1)[:-2])
            if value >= 1 << width:
                value -= 2
        return code[:begin] + (match.group(1) or "") + str(value) + code[end:] + tail
    raise ValueError(op)


def candidates(root):
    rows = []
    for path in rtl_files(root):
        in_block = False
        source = path.read_text()
        flags = one_bit_names(source)
        for number, raw in enumerate(source.splitlines(), 1):
            text = strip_comment(raw)
            if "/*" in text:
                in_block = "*/" not in text
                continue
            if in_block:
                in_block = "*/" not in text
                continue
            region = region_of(text)
            if not region:
                continue
            ops = [op for op in OPERATORS if apply_operator(op, raw, region[0])]
            if ops:
                rows.append((path, number, raw, classify(text, region[1], flags), region[0], ops))
    return rows


# TABLE
def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        row = dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields))))
        if row["id"] != "id":
            rows.append(row)
    return rows


def random_source(unit=""):
    # A draw within one unit reads its own stream, so it does not depend on other units' lines.
    WORK.mkdir(parents=True, exist_ok=True)
    seed = SEED + (f" {unit}".encode() if unit else b"")
    path = WORK / (f"random_source_{unit}.bin" if unit else "random_source.bin")
    stream = b"".join(hashlib.sha256(seed + count.to_bytes(4, "big")).digest() for count in range(32768))
    path.write_bytes(stream)
    return path


def shuf(items, source, extra=()):
    result = subprocess.run(["shuf", f"--random-source={source}", *extra], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def default_test(unit):
    return {"cov": "test-cov", "fp": "test-fp", "solver": "test-solver",
            "wbank": "test-top TB_TESTS=swap_manual:1",
            "regs": "test-top TB_TESTS=regs_basic:1"}.get(unit, "test-top TB_TESTS=random_config:1")


def draw(counts, unit=""):
    """Add counts[class] rows of each class, from one unit or from all, never touching rows
    already in the table."""
    source = random_source(unit)
    existing = read_table() if TABLE.exists() else []
    used = {(row["file"], row["old"].strip()) for row in existing}
    pool = {}
    for path, number, raw, cls, start, ops in candidates(ROOT):
        if unit and unit_of(path) != unit:
            continue
        key = f"{path.relative_to(ROOT)}:{number}"
        pool[key] = (path, number, raw, cls, start, ops)
    if not pool:
        sys.exit(f"no candidate lines in unit {unit}")
    picks = shuf([str(value) for value in range(1000)], source, ["-n", str(2 * sum(counts.values()))])
    new_rows = []
    next_id = max([int(row["id"][1:]) for row in existing], default=0) + 1
    for cls in ("control", "datapath"):
        order = shuf(sorted(key for key, value in pool.items() if value[3] == cls), source)
        taken = 0
        for key in order:
            path, number, raw, _, start, ops = pool[key]
            rel = str(path.relative_to(ROOT))
            if taken == counts[cls] or (rel, raw.strip()) in used:
                continue
            op = ops[int(picks[len(new_rows)]) % len(ops)]
            new = apply_operator(op, raw, start)
            new_rows.append({"id": f"M{next_id:02d}", "unit": unit_of(path), "class": cls, "file": rel,
                             "line": str(number), "operator": op, "old": raw.strip(),
                             "new": new.strip(), "test": default_test(unit_of(path)), "note": ""})
            used.add((rel, raw.strip()))
            next_id += 1
            taken += 1
        if taken < counts[cls]:
            sys.exit(f"only {taken} new {cls} lines in unit {unit or 'any'}, {counts[cls]} asked")
    with TABLE.open("a") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: each row is a fault planted on purpose in a copy of the RTL.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"added {len(new_rows)} rows to {TABLE.relative_to(ROOT)}")


# RUNNER
def make_snapshot():
    """Freeze the work tree once, so the baseline and every row see the same tests."""
    snapshot = WORK / "snapshot"
    shutil.rmtree(snapshot, ignore_errors=True)
    shutil.copytree(ROOT, snapshot, symlinks=True, ignore=lambda folder, names: [
        name for name in names if Path(folder) == ROOT and name in ("build", ".git")])
    return snapshot


def make_tree(name, row=None):
    tree = WORK / name
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for entry in SNAPSHOT.iterdir():
        if entry.name != "rtl":
            (tree / entry.name).symlink_to(entry)
    shutil.copytree(SNAPSHOT / "rtl", tree / "rtl")
    if row is None:
        return tree, ""
    path = tree / row["file"]
    if not path.exists():
        return None, "line gone: file missing"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None, f"line gone: old text found {len(matches)} times"
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return tree, f"applied at line {number + 1}"


def run_make(tree, test, timeout, log_name="run.log", extra=()):
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MAKELEVEL", "MFLAGS")}
    # Every tree compiles into one cache, so a row recompiles only what its fault changed.
    env.setdefault("CCACHE_DIR", str(WORK.parent / "ccache"))
    # The test makefiles take their job counts from nproc, which obeys OMP_NUM_THREADS,
    # so that each row builds with its own share of the cores.
    env["OMP_NUM_THREADS"] = str(BUILD_JOBS)
    log = tree / log_name
    start = time.time()
    with log.open("w") as handle:
        try:
            result = subprocess.run(["make", "-C", str(tree), "BUILD=build", f"TB_JOBS={BUILD_JOBS}", "TB_PAR=1",
                                     *test.split(), *extra], stdout=handle, stderr=subprocess.STDOUT, env=env,
                                    timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, time.time() - start, log


def run_texts(tree, test, log):
    """Outputs of the simulations of a run, each top-level test on its own, then the make log."""
    texts = []
    if test.startswith("test-top"):
        texts = [path.read_text(errors="replace") for path in sorted((tree / "build/tb").glob("*.out"))]
    return texts + [log.read_text(errors="replace")]


def judge(tree, test, code, log):
    text = log.read_text(errors="replace")
    binary = tree / "build" / BINARIES[test.split()[0]]
    if code is None:
        return "time-out", "wall-clock limit reached"
    if code == 0:
        return "survived", "test passed"
    if not binary.exists():
        lines = [line for line in text.splitlines() if "%Error" in line] or text.splitlines()[-3:]
        return "build-error", lines[0].strip() if lines else "no output"
    if "TimeoutExpired" in text or "still running after" in text:
        return "time-out", "simulator run hit the script's wall-clock limit"
    if test.startswith("test-top"):
        outs = "".join(path.read_text(errors="replace") for path in (tree / "build/tb").glob("*.out"))
        if "still running after" in outs:
            return "time-out", "simulator run hit the script's wall-clock limit"
        if "$finish" not in outs and not KILL_PATTERNS.search(outs):
            return "time-out", "simulation ended without an error or a finish"
        text = outs + text
    lines = [line.strip() for line in text.splitlines() if KILL_PATTERNS.search(line) and "make" not in line]
    return "killed", lines[0][:160] if lines else f"exit code {code}"


def prove(name, timeout):
    """Run an eqy proof of equivalence kept beside the table."""
    config = TABLE.parent / name
    if not config.exists():
        return False, f"{name} not found"
    try:
        result = subprocess.run(["eqy", "-f", "-d", str(WORK / "proofs" / config.stem), str(config.relative_to(ROOT))],
                                cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    except (OSError, subprocess.TimeoutExpired) as error:
        return False, f"{name} did not run: {error}"
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return True, f"{name} proved"
    return False, f"{name} failed"


def fired(assertion, log):
    """The first line that reports the named assertion as failed, or None."""
    for line in log.read_text(errors="replace").splitlines():
        if "Assertion failed" in line and re.search(rf"\b{re.escape(assertion)}\b", line):
            return line.strip()
    return None


def first_failing_cycle(text):
    """Time stamp and names of the assertions that failed at the first failing time of a run,
    and whether the run went on past that time."""
    stamp, names, lines = None, [], text.splitlines()
    for number, line in enumerate(lines):
        match = ASSERTION_FAILED.match(line.strip())
        if not match:
            continue
        if stamp is None:
            stamp = match.group(1)
        elif match.group(1) != stamp:
            return stamp, names, True
        names.append(match.group(2).split(".")[-1])
        last = number
    if stamp is None:
        return None, [], False
    return stamp, names, any("Verilog $finish" in line for line in lines[last + 1:])


def judge_first_cycle(assertion, texts):
    """Judge a row by every assertion that failed in the first failing cycle of the first
    simulation that has one, or None if none failed."""
    for text in texts:
        stamp, names, closed = first_failing_cycle(text)
        if stamp is not None:
            break
    else:
        return None
    listing = " ".join(sorted(set(names)))
    if not closed:
        return "undecided", f"run ended at the first failing time [{stamp}] ({listing})"
    if assertion in names:
        return "killed", f"{assertion} failed at the first failing time [{stamp}] ({listing})"
    return "other-kill", f"{assertion} did not fail at the first failing time [{stamp}] ({listing})"


def run_row(row, timeout):
    tree, applied = make_tree(row["id"], row)
    if tree is None:
        return row, "line-gone", applied, 0.0
    target = row["test"].split()[0]
    extra = []
    if ERROR_LIMIT:
        if target not in RUN_ARGS:
            return row, "not-run", f"{target} takes no simulator arguments, so it cannot run past an assertion", 0.0
        extra = [f"{RUN_ARGS[target]}=+verilator+error+limit+{ERROR_LIMIT}"]
    code, seconds, log = run_make(tree, row["test"], timeout, extra=extra)
    (tree / "exit_code").write_text(f"{code}\n")
    status, evidence = judge(tree, row["test"], code, log)
    expected = re.match(r"fires (\w+)", row["note"])
    # A run that goes on past an assertion failure is judged by every assertion that
    # failed in its first failing cycle, because several can fail together.
    if expected and ERROR_LIMIT and status in ("killed", "survived"):
        first = judge_first_cycle(expected.group(1), run_texts(tree, row["test"], log))
        if first:
            status, evidence = first
        elif status == "killed":
            status, evidence = "other-kill", f"no assertion failed: {evidence}"
        return row, status, evidence, seconds
    # A row that names an assertion counts as killed only when that assertion failed.
    if expected and status == "killed":
        line = fired(expected.group(1), log)
        if line:
            evidence = line[:160]
        else:
            status = "other-kill"
            evidence = f"{expected.group(1)} did not fire: {evidence}"
    return row, status, evidence, seconds


def run_baseline(target, tests, timeout):
    """Run the named tests of one make target on the unchanged RTL, in one tree so it builds once."""
    tree, _ = make_tree(f"baseline-{target}")
    results = {}
    for number, test in enumerate(tests, 1):
        code, _, log = run_make(tree, test, timeout, f"run_{number}.log")
        results[test] = judge(tree, test, code, log)
    return results


def run(units, ids, jobs, timeout):
    rows = [row for row in read_table() if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not rows:
        print("no rows selected")
        return 1
    # Longest first: the proofs and the top-level builds, then the unit rows.
    rows.sort(key=lambda row: (not row["test"].startswith("test-top"), row["test"] != "test-solver", row["id"]))
    targets = {}
    for row in rows:
        targets.setdefault(row["test"].split()[0], set()).add(row["test"])
    names = sorted({name.group(1) for name in (re.search(r"proof (\S+\.eqy)", row["note"]) for row in rows
                                                if row["note"].startswith("equivalent:")) if name})
    global SNAPSHOT
    SNAPSHOT = make_snapshot()
    outcome = {}
    print(f"{len(rows)} rows, {jobs} at a time, {BUILD_JOBS} build jobs each", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        # A proof runs whatever its rows do, so that it never waits for the last row.
        proving = {name: pool.submit(prove, name, timeout) for name in names}
        baselines = [pool.submit(run_baseline, target, sorted(tests), timeout)
                     for target, tests in sorted(targets.items(), key=lambda item: item[0] != "test-top")]
        futures = [pool.submit(run_row, row, timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, status, evidence, seconds = future.result()
            outcome[row["id"]] = (status, evidence, seconds)
            print(f"{row['id']} {status} ({seconds:.0f} s): {evidence}", flush=True)
        base = {}
        for baseline in baselines:
            base.update(baseline.result())
        proofs = {name: future.result() for name, future in proving.items()}
    # A survivor counts as equivalent only when the proof named in its note passes.
    for row in rows:
        name = re.search(r"proof (\S+\.eqy)", row["note"])
        if outcome[row["id"]][0] == "survived" and row["note"].startswith("equivalent:") and name:
            proved, evidence = proofs[name.group(1)]
            outcome[row["id"]] = ("equivalent" if proved else "survived", f"test passed, {evidence}",
                                  outcome[row["id"]][2])
    failed = 0
    report = ["\t".join(["id", "unit", "class", "test", "result", "seconds", "evidence"])]
    for test, (status, evidence) in base.items():
        if status != "survived":
            print(f"BASELINE {test}: {status}, {evidence}")
    for row in rows:
        status, evidence, seconds = outcome[row["id"]]
        if status == "killed" and base[row["test"]][0] != "survived":
            status, evidence = "not-judged", f"unmutated RTL fails this test ({base[row['test']][0]})"
        waived = status == "survived" and row["note"].startswith("waived:")
        if status not in ("killed", "equivalent") and not waived:
            failed += 1
        report.append("\t".join([row["id"], row["unit"], row["class"], row["test"], status,
                                 f"{seconds:.0f}", evidence]))
    results = WORK / "results.tsv"
    earlier = results.read_text().splitlines()[1:] if results.exists() else []
    fresh = {line.split("\t")[0] for line in report[1:]}
    merged = [line for line in earlier if line.split("\t")[0] not in fresh] + report[1:]
    results.write_text("\n".join([report[0]] + sorted(merged)) + "\n")
    counts = {}
    for line in report[1:]:
        counts[line.split("\t")[4]] = counts.get(line.split("\t")[4], 0) + 1
    print("results: " + ", ".join(f"{value} {key}" for key, value in sorted(counts.items())))
    waivers = [row["id"] for row in read_table() if row["note"].startswith("waived:")]
    if len(waivers) > MAX_WAIVED:
        print(f"{len(waivers)} rows waived ({' '.join(waivers)}), at most {MAX_WAIVED} allowed")
        failed += 1
    print(f"{failed} of {len(rows)} rows neither killed nor explained; details in {WORK / 'results.tsv'}")
    return 1 if failed else 0


def main():
    global WORK, BUILD_JOBS, TABLE, ERROR_LIMIT
    parser = argparse.ArgumentParser(description="Draw and run the RTL mutants of dv/mutants/mutants.tsv.")
    sub = parser.add_subparsers(dest="command", required=True)
    add = sub.add_parser("draw")
    add.add_argument("--per-class", type=int, default=15)
    add.add_argument("--unit", default="", help="draw from this unit only, with its own random stream")
    add.add_argument("--control", type=int, help="control rows, in place of --per-class")
    add.add_argument("--datapath", type=int, help="datapath rows, in place of --per-class")
    go = sub.add_parser("run")
    go.add_argument("--units", default="")
    go.add_argument("--jobs", type=int, default=0, help="rows at a time, 0 for one a core")
    go.add_argument("--build-jobs", type=int, default=2, help="compile jobs of one row")
    go.add_argument("--timeout", type=int, default=2400)
    go.add_argument("--error-limit", type=int, default=0,
                    help="assertion failures at which a row's simulation stops, 0 for the first, "
                         "and the row is judged by its first failing cycle")
    go.add_argument("--table", default=str(TABLE), help="table of rows, relative to the work tree")
    go.add_argument("ids", nargs="*")
    for command in (add, go):
        command.add_argument("--build", default=str(ROOT / "build"), help="build folder")
    args = parser.parse_args()
    WORK = Path(args.build).resolve() / "mutants"
    if args.command == "run" and (ROOT / args.table).resolve() != TABLE:
        TABLE = (ROOT / args.table).resolve()
        WORK = WORK / TABLE.stem
    if args.command == "draw":
        counts = {"control": args.per_class if args.control is None else args.control,
                  "datapath": args.per_class if args.datapath is None else args.datapath}
        draw(counts, args.unit)
        return 0
    BUILD_JOBS = args.build_jobs
    ERROR_LIMIT = args.error_limit
    # Most rows recompile a few files and spend the rest of their time in one
    # verilation or simulation thread, so one row runs on each core. A fault that
    # changes a model header recompiles every file, and the compile jobs then
    # exceed the cores for a while.
    jobs = args.jobs or len(os.sched_getaffinity(0))
    return run(args.units.split(), args.ids, jobs, args.timeout)


if __name__ == "__main__":
    sys.exit(main())
