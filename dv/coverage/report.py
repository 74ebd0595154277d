#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file."""

import argparse
import os
import re
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.realpath(__file__))))
KNOWN_TYPES = {"line", "branch", "toggle", "expr", "user", "fsm_state", "fsm_arc"}
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
BLOCK_KINDS = {"block"}
CATEGORIES = {"unreachable", "out-of-scope"}
COVER_LINE = re.compile(r"^cover points hit (\d+) of (\d+)(?:, missed: (.*))?$")
RESULT_LINE = re.compile(r"^(\d+) tests passed, (\d+) failed$")


class Point:
    def __init__(self, path, line, kind, lines):
        self.path = path
        self.line = line
        self.kind = kind
        self.lines = lines
        self.count = 0


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


# COVERAGE DATA
def parse_lines(text, where):
    lines = set()
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            fail(f"{where}: cannot read line set '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def relative_path(path, where):
    full = path if os.path.isabs(path) else os.path.join(ROOT, path)
    full = os.path.normpath(os.path.realpath(full))
    if not os.path.isfile(full):
        fail(f"{where}: source file {path} not found")
    return os.path.relpath(full, ROOT)


def read_data(path):
    points = {}
    with open(path, encoding="utf-8", errors="strict") as handle:
        header = handle.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            fail(f"{path}:1: unexpected header '{header}'")
        for number, text in enumerate(handle, start=2):
            where = f"{path}:{number}"
            match = re.fullmatch(r"C '(.*)' (\d+)", text.rstrip("\n"))
            if not match:
                fail(f"{where}: cannot parse '{text.rstrip()}'")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                name, separator, value = item.partition("\x02")
                if not separator:
                    fail(f"{where}: field without value '{item}'")
                fields[name] = value
            for name in ("f", "l", "t"):
                if name not in fields:
                    fail(f"{where}: point without '{name}'")
            if fields["t"] not in KNOWN_TYPES:
                fail(f"{where}: unknown point type '{fields['t']}'")
            if fields["t"] not in ("line", "branch"):
                continue
            source = relative_path(fields["f"], where)
            if not source.startswith("rtl" + os.sep):
                continue
            line = int(fields["l"])
            kind = fields.get("o", "")
            if kind not in BRANCH_KINDS | BLOCK_KINDS:
                fail(f"{where}: unknown point kind '{kind}'")
            lines = parse_lines(fields["S"], where) if "S" in fields else set()
            key = (source, line, fields.get("n", ""), kind, fields["t"], fields.get("S", ""))
            if key not in points:
                points[key] = Point(source, line, kind, lines)
            points[key].count += int(match.group(2))
    if not points:
        fail(f"{path}: no line or branch points of the RTL")
    return list(points.values())


# EXCLUSIONS
def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            match = re.fullmatch(r'(\S+):(\d+)(?:-(\d+))?\s+(\S+)\s+"([^"]+)"\s+(\S.*)', text)
            if not match:
                fail(f"{where}: cannot parse exclusion '{text}'")
            source, first, last, category, anchor, reason = match.groups()
            if category not in CATEGORIES:
                fail(f"{where}: category '{category}' is not one of {sorted(CATEGORIES)}")
            full = os.path.join(ROOT, source)
            if not os.path.isfile(full):
                fail(f"{where}: no file {source}")
            with open(full, encoding="utf-8") as rtl:
                source_lines = rtl.read().split("\n")
            first = int(first)
            last = int(last or first)
            if last < first or last > len(source_lines):
                fail(f"{where}: lines {first} to {last} are not in {source}")
            if anchor not in source_lines[first - 1]:
                fail(f"{where}: line {first} of {source} no longer contains \"{anchor}\"")
            exclusions.append({"where": where, "path": os.path.normpath(source), "first": first,
                               "last": last, "category": category, "reason": reason, "used": 0})
    return exclusions


def excluded(path, line, exclusions, count=False):
    for exclusion in exclusions:
        if path == exclusion["path"] and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] += count
            return True
    return False


# FIGURES
def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else "."


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def measure(points, exclusions):
    line_counts = defaultdict(int)
    line_seen = set()
    branches = []
    for point in points:
        if excluded(point.path, point.line, exclusions, count=True):
            continue
        for line in point.lines:
            if excluded(point.path, line, exclusions):
                continue
            line_seen.add((point.path, line))
            line_counts[(point.path, line)] = max(line_counts[(point.path, line)], point.count)
        if point.kind in BRANCH_KINDS:
            branches.append(point)
    return line_seen, line_counts, branches


def source_text(path, line, cache={}):
    if path not in cache:
        with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
            cache[path] = handle.read().split("\n")
    lines = cache[path]
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


# RUNS AND COVER POINTS
def check_runs(path, problems):
    if not os.path.isfile(path):
        problems.append(f"run list {path} missing")
        return
    entries = 0
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            fields = text.split()
            if not fields:
                continue
            entries += 1
            if fields[-1] != "ok":
                problems.append("run " + " ".join(fields))
    if entries == 0:
        problems.append(f"run list {path} is empty")


def check_cover_log(path, problems):
    if not os.path.isfile(path):
        problems.append(f"checker output {path} missing")
        return
    covers = []
    results = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.rstrip("\n")
            if COVER_LINE.match(text):
                covers.append(COVER_LINE.match(text))
            if RESULT_LINE.match(text):
                results.append(RESULT_LINE.match(text))
    if not results:
        problems.append(f"{path}: no test result line")
    for result in results:
        if int(result.group(2)):
            problems.append(f"{path}: {result.group(2)} of "
                            f"{int(result.group(1)) + int(result.group(2))} checked runs failed")
    if not covers:
        problems.append(f"{path}: no cover point line")
    for cover in covers:
        print(f"cover points: {cover.group(1)} of {cover.group(2)} hit")
        if cover.group(3):
            problems.append(f"cover points missed: {cover.group(3)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--cover-log", action="append", required=True)
    parser.add_argument("--uncovered")
    args = parser.parse_args()

    points = read_data(args.data)
    exclusions = read_exclusions(args.exclusions)
    line_seen, line_counts, branches = measure(points, exclusions)
    problems = []
    measured = {point.path for point in points}
    for folder, _, names in sorted(os.walk(os.path.join(ROOT, "rtl"))):
        for name in sorted(names):
            full = os.path.join(folder, name)
            if not name.endswith(".v"):
                continue
            with open(full, encoding="utf-8") as handle:
                procedural = re.search(r"\balways\b", handle.read())
            if procedural and os.path.relpath(full, ROOT) not in measured:
                problems.append(f"no coverage data for {os.path.relpath(full, ROOT)}")
    for exclusion in exclusions:
        if not exclusion["used"]:
            problems.append(f"{exclusion['where']}: exclusion matches no coverage point")

    # per unit table
    table = defaultdict(lambda: [0, 0, 0, 0])
    for key in line_seen:
        row = table[unit_of(key[0])]
        row[1] += 1
        row[0] += line_counts[key] > 0
    for point in branches:
        row = table[unit_of(point.path)]
        row[3] += 1
        row[2] += point.count > 0
    total = [sum(row[index] for row in table.values()) for index in range(4)]
    print(f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for unit in sorted(table):
        row = table[unit]
        print(f"{unit:<10} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):6.1f} "
              f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):6.1f}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':<10} {total[0]:>7}/{total[1]:<7} {line_percent:6.1f} "
          f"{total[2]:>7}/{total[3]:<7} {branch_percent:6.1f}")
    print(f"exclusions: {len(exclusions)} entries, "
          f"{sum(exclusion['used'] for exclusion in exclusions)} points")

    # uncovered list
    missed_lines = sorted(key for key in line_seen if line_counts[key] == 0)
    missed_branches = sorted({(point.path, point.line, point.kind)
                              for point in branches if point.count == 0})
    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as handle:
            for path, line in missed_lines:
                handle.write(f"line   {path}:{line}: {source_text(path, line)}\n")
            for path, line, kind in missed_branches:
                handle.write(f"branch {path}:{line} {kind}: {source_text(path, line)}\n")
        print(f"uncovered: {len(missed_lines)} lines and {len(missed_branches)} branch arms "
              f"listed in {args.uncovered}")

    if line_percent < args.min:
        problems.append(f"line coverage {line_percent:.1f}% is below {args.min:g}%")
    if branch_percent < args.min:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {args.min:g}%")
    check_runs(args.runs, problems)
    for path in args.cover_log:
        check_cover_log(path, problems)
    for problem in problems:
        print(f"FAIL {problem}")
    print("coverage " + ("FAILED" if problems else "PASSED"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
