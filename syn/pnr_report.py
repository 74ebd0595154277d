#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def synth_cells(text, top):
    # A hierarchical netlist has a design hierarchy section with the total.
    marker = "=== design hierarchy ==="
    section = text.split(marker, 1)[1] if marker in text else None
    if section is None:
        head = f"=== {top} ==="
        if head not in text:
            raise ReportError(f"no section for {top} in synth_stat.txt")
        section = text.split(head, 1)[1]
    match = re.search(r"^\s*(\d+)\s+[\d.Ee+-]+\s+cells$", section, re.MULTILINE)
    if not match:
        raise ReportError("no cell count in synth_stat.txt")
    return int(match.group(1))


def corners(text):
    routed = None
    delayed = None
    slack = {}
    for line in text.splitlines():
        fields = line.split()
        if fields[:1] == ["routed"] and len(fields) == 2:
            routed = fields[1]
        elif fields[:1] == ["ports_delayed"] and len(fields) == 2:
            delayed = fields[1]
        elif fields[:1] == ["slack"] and len(fields) == 5:
            slack[(fields[1], fields[2])] = float(fields[3])
        else:
            raise ReportError(f"unparsed line in 6_corners.rpt: {line!r}")
    if routed not in ("yes", "no"):
        raise ReportError("no routing line in 6_corners.rpt")
    if delayed != "yes":
        raise ReportError("ports without input or output delay")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {check} slack at {corner} in 6_corners.rpt")
    return routed == "yes", slack


def layout(folder):
    fields = read(folder / "layout.txt").split()
    if not fields:
        raise ReportError(f"empty {folder / 'layout.txt'}")
    top, params = fields[0], fields[1:]
    reports = folder / "reports" / "asap7" / top / "base"
    logs = folder / "logs" / "asap7" / top / "base"
    read(logs / "6_report.log")
    cells = synth_cells(read(reports / "synth_stat.txt"), top)
    routed, slack = corners(read(reports / "6_corners.rpt"))
    metrics = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError("no DRC count in 5_2_route.json")
    drc = int(metrics["detailedroute__route__drc_errors"])
    passed = routed and drc == 0 and min(slack.values()) >= 0.0
    return [
        top,
        " ".join(params) if params else "full",
        str(cells),
        *(f"{slack[(c, k)]:.0f}" for c in CORNERS for k in CHECKS),
        "yes" if routed else "no",
        str(drc),
        "pass" if passed else "FAIL",
    ]


def main(folders):
    if not folders:
        print("no layout work folder given", file=sys.stderr)
        return 2
    header = ["module", "laid out", "cells"]
    header += [f"{k}_{c}" for c in CORNERS for k in CHECKS]
    header += ["routed", "drc", "result"]
    rows = [header]
    status = 0
    for folder in folders:
        try:
            row = layout(Path(folder))
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            row = [Path(folder).name, f"error: {error}"]
            status = 2
        else:
            if row[-1] != "pass" and status == 0:
                status = 1
        rows.append(row)
    full = [row for row in rows if len(row) == len(header)]
    widths = [max(len(row[i]) for row in full) for i in range(len(header))]
    for row in rows:
        print("  ".join(f"{field:<{width}}" for field, width in zip(row, widths)).rstrip())
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
