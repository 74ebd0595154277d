#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SIDES = ("input", "output")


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
    reference = None
    slack = {}
    insertion = {}
    ports = {}
    for line in text.splitlines():
        fields = line.split()
        if fields[:1] == ["routed"] and len(fields) == 2:
            routed = fields[1]
        elif fields[:1] == ["ports_delayed"] and len(fields) == 2:
            delayed = fields[1]
        elif fields[:1] == ["reference_pin"] and len(fields) == 3:
            reference = fields[1]
        elif fields[:1] == ["slack"] and len(fields) == 5:
            slack[(fields[1], fields[2])] = float(fields[3])
        elif fields[:1] == ["insertion"] and len(fields) == 4:
            insertion[fields[1]] = (float(fields[2]), float(fields[3]))
        elif fields[:1] == ["port"] and len(fields) == 7:
            ports[(fields[1], fields[2], fields[3])] = float(fields[4])
        else:
            raise ReportError(f"unparsed line in 6_corners.rpt: {line!r}")
    if routed not in ("yes", "no"):
        raise ReportError("no routing line in 6_corners.rpt")
    if delayed != "yes":
        raise ReportError("ports without input or output delay")
    if reference in (None, "none"):
        raise ReportError("port delays without the reference pin in the final SDC")
    for corner in CORNERS:
        if corner not in insertion:
            raise ReportError(f"no insertion delay at {corner} in 6_corners.rpt")
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {check} slack at {corner} in 6_corners.rpt")
            for side in SIDES:
                if (corner, check, side) not in ports:
                    raise ReportError(
                        f"no {check} path at an {side} port at {corner} in 6_corners.rpt")
    return routed == "yes", slack, insertion, ports


def layout(folder):
    fields = read(folder / "layout.txt").split()
    if not fields:
        raise ReportError(f"empty {folder / 'layout.txt'}")
    top, params = fields[0], fields[1:]
    reports = folder / "reports" / "asap7" / top / "base"
    logs = folder / "logs" / "asap7" / top / "base"
    read(logs / "6_report.log")
    cells = synth_cells(read(reports / "synth_stat.txt"), top)
    routed, slack, insertion, ports = corners(read(reports / "6_corners.rpt"))
    metrics = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError("no DRC count in 5_2_route.json")
    drc = int(metrics["detailedroute__route__drc_errors"])
    passed = routed and drc == 0 and min(slack.values()) >= 0.0
    row = [
        top,
        " ".join(params) if params else "full",
        str(cells),
        *(f"{slack[(c, k)]:.0f}" for c in CORNERS for k in CHECKS),
        "yes" if routed else "no",
        str(drc),
        "pass" if passed else "FAIL",
    ]
    port_rows = [
        [top, corner, *(f"{value:.0f}" for value in insertion[corner]),
         *(f"{ports[(corner, k, s)]:.0f}" for k in CHECKS for s in SIDES)]
        for corner in CORNERS
    ]
    return row, port_rows


def table(rows, header):
    full = [row for row in rows if len(row) == len(header)]
    widths = [max(len(row[i]) for row in full) for i in range(len(header))]
    for row in rows:
        print("  ".join(f"{field:<{width}}" for field, width in zip(row, widths)).rstrip())


def main(folders):
    if not folders:
        print("no layout work folder given", file=sys.stderr)
        return 2
    header = ["module", "laid out", "cells"]
    header += [f"{k}_{c}" for c in CORNERS for k in CHECKS]
    header += ["routed", "drc", "result"]
    # Port paths: the clock's insertion delay at the reference pin and the
    # worst slack of paths from an input port and to an output port
    port_header = ["module", "corner", "insertion_min", "insertion_max"]
    port_header += [f"{k}_{s}" for k in CHECKS for s in SIDES]
    rows = [header]
    port_rows = [port_header]
    status = 0
    for folder in folders:
        try:
            row, ports = layout(Path(folder))
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            row = [Path(folder).name, f"error: {error}"]
            ports = []
            status = 2
        else:
            if row[-1] != "pass" and status == 0:
                status = 1
        rows.append(row)
        port_rows += ports
    table(rows, header)
    print()
    table(port_rows, port_header)
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
