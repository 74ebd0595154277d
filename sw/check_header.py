#!/usr/bin/env python3
import argparse
import ast
import operator
import re
import shutil
import subprocess
import sys
from pathlib import Path

LOCALPARAM = re.compile(
    r"^localparam\s+(?:integer\s+|\[(\d+):(\d+)\]\s+)?(AYB_\w+)\s*=\s*([^;]+);\s*(//.*)?$"
)
SIZED = re.compile(r"(\d+)'([hHdDbBoO])([0-9a-fA-F_]+)")
IGNORED = re.compile(r"^(//.*|`ifndef\s+\w+|`define\s+\w+|`endif)?$")
BASES = {"h": 16, "d": 10, "b": 2, "o": 8}
# Code lists that the header copies whole from the register map, so a code
# defined in the header alone would go unchecked
MAP_FAMILIES = ("AYB_CAUSE_",)
OPERATORS = {
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
    ast.FloorDiv: operator.floordiv,
    ast.LShift: operator.lshift,
}


def evaluate(text, known):
    """Value of a constant expression of literals and earlier localparams."""

    def sized(match):
        return str(int(match.group(3).replace("_", ""), BASES[match.group(2).lower()]))

    expr = SIZED.sub(sized, text).replace("/", "//")

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in known:
            return known[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](walk(node.left), walk(node.right))
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -walk(node.operand)
        raise ValueError(f"unsupported expression '{text}'")

    return walk(ast.parse(expr, mode="eval"))


def parse_include(path, known):
    """Every line is a localparam, a comment, a guard or blank; anything else fails."""
    names = {}
    errors = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if IGNORED.match(line):
            continue
        match = LOCALPARAM.match(line)
        if not match:
            errors.append(f"{path}:{number}: unparsed line: {raw}")
            continue
        msb, lsb, name, expr = match.group(1), match.group(2), match.group(3), match.group(4)
        try:
            value = evaluate(expr.strip(), known)
        except (ValueError, SyntaxError) as exc:
            errors.append(f"{path}:{number}: {exc}")
            continue
        if msb is not None:
            width = int(msb) - int(lsb) + 1
            if not 0 <= value < (1 << width):
                errors.append(f"{path}:{number}: {name} = {value} does not fit in {width} bits")
                continue
        known[name] = value
        names[name] = value
    return names, errors


def helper_cases(regmap):
    """Address helper calls of the header and their values from the register map."""
    cases = []
    elem_base, stride = regmap["AYB_REG_ELEM_BASE"], regmap["AYB_ELEM_STRIDE"]
    for elem in range(16):
        for reg in ("AYB_ELEM_CAL", "AYB_ELEM_ALIGN"):
            cases.append((f"AYB_ELEM_ADDR({elem}, {reg})", elem_base + stride * elem + regmap[reg]))
    beam_base = regmap["AYB_REG_BEAM_BASE"]
    for beam in range(2):
        block = beam_base * (beam + 1)
        cases.append((f"AYB_BEAM_ADDR({beam}, AYB_BEAM_CFG_K)", block + regmap["AYB_BEAM_CFG_K"]))
        for window, count in (("AYB_BEAM_SHADOW_W", 64), ("AYB_BEAM_CFG_QW", 64), ("AYB_BEAM_CFG_F", 4)):
            for index in (0, 1, count - 1):
                cases.append(
                    (f"AYB_BEAM_WORD_ADDR({beam}, {window}, {index})", block + regmap[window] + 4 * index)
                )
        for col in range(4):
            for index in (0, 63):
                cases.append(
                    (
                        f"AYB_BEAM_CFG_C_ADDR({beam}, {col}, {index})",
                        block + regmap["AYB_BEAM_CFG_C"] + 0x100 * col + 4 * index,
                    )
                )
    return cases


def c_program(header, names, cases):
    lines = ["#include <stdio.h>", f'#include "{header.name}"', "", "int main(void) {"]
    for name in names:
        lines += [
            f"#ifdef {name}",
            f'  printf("%s %lld\\n", "{name}", (long long)({name}));',
            "#else",
            f'  printf("%s missing\\n", "{name}");',
            "#endif",
        ]
    for call, _ in cases:
        lines.append(f'  printf("%s %lld\\n", "{call}", (long long)({call}));')
    lines += ["  return 0;", "}", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="Compare the C register header with the RTL register map.")
    parser.add_argument("--header", type=Path, required=True)
    parser.add_argument("--regmap", type=Path, required=True)
    parser.add_argument("--params", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--cc", default="gcc")
    args = parser.parse_args()

    known = {}
    params, errors = parse_include(args.params, known)
    regmap, regmap_errors = parse_include(args.regmap, known)
    errors += regmap_errors
    if not regmap:
        errors.append(f"{args.regmap}: no localparam found")

    # Header macros named like a shared parameter must agree with it too
    defined = set(re.findall(r"^\s*#\s*define\s+(AYB_\w+)\b", args.header.read_text(), re.M))
    expected = dict(regmap)
    expected.update({name: value for name, value in params.items() if name in defined})

    if errors:
        for line in errors:
            print(line)
        print(f"header check FAILED: {len(errors)} unparsed or invalid lines")
        return 1

    compiler = shutil.which(args.cc)
    if compiler is None:
        print(f"header check FAILED: compiler '{args.cc}' not found")
        return 1

    args.build.mkdir(parents=True, exist_ok=True)
    cases = helper_cases(regmap)
    source = args.build / "check_header.c"
    binary = args.build / "check_header"
    source.write_text(c_program(args.header, sorted(expected), cases))
    build = subprocess.run(
        [compiler, "-std=c99", "-Wall", "-Werror", "-O0", f"-I{args.header.parent.resolve()}",
         "-o", str(binary), str(source)],
        capture_output=True,
        text=True,
    )
    if build.returncode != 0:
        print(build.stdout + build.stderr)
        print("header check FAILED: the header program does not compile")
        return 1
    run = subprocess.run([str(binary)], capture_output=True, text=True, timeout=60)
    if run.returncode != 0:
        print("header check FAILED: the header program did not run")
        return 1

    reported = {}
    for line in run.stdout.splitlines():
        key, _, value = line.rpartition(" ")
        reported[key] = value

    failures = []
    for name in sorted(defined - set(regmap)):
        if name.startswith(MAP_FAMILIES):
            failures.append(f"{name}: in {args.header.name} but not in the register map")
    for name in sorted(expected):
        value = reported.get(name)
        if value is None or value == "missing":
            failures.append(f"{name}: missing from {args.header.name}")
        elif int(value) != expected[name]:
            failures.append(f"{name}: header {int(value):#x}, register map {expected[name]:#x}")
    for call, value in cases:
        got = reported.get(call)
        if got is None or int(got) != value:
            failures.append(f"{call}: header {got}, register map {value:#x}")

    checked = len(expected) + len(cases)
    for line in failures:
        print(line)
    if failures:
        print(f"header check FAILED: {len(failures)} of {checked} values differ or are missing")
        return 1
    print(f"header check passed: {len(expected)} names and {len(cases)} address helpers")
    return 0


if __name__ == "__main__":
    sys.exit(main())
