#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"-?\d+(?:\.\d+)?"
SLACK = re.compile(rf"^(\S+) (setup|hold) wns ({NUMBER}) tns ({NUMBER})$")
UNROUTED = re.compile(r"^unrouted (\d+)$")
MACROS = re.compile(r"^macros (\d+) placed (\d+)$")
CELLS = re.compile(r"^cells (\d+)$")
DIE = re.compile(rf"^die ({NUMBER}) ({NUMBER})$")
CONGESTION_TOTAL = re.compile(r"^Total\s+\d+\s+\d+\s+[\d.]+%\s+\d+\s*/\s*\d+\s*/\s*(\d+)$")
STAGES = ("grt", "finish")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path.name}: missing")
    lines = [line.strip() for line in path.read_text().splitlines() if line.strip()]
    if not lines:
        raise ReportError(f"{path.name}: empty")
    return lines


def read_corners(path):
    slacks = {}
    layout = {}
    for line in read_lines(path):
        match = SLACK.match(line)
        if match:
            corner, check, wns, tns = match.groups()
            slacks[(corner, check)] = (float(wns), float(tns))
            continue
        match = UNROUTED.match(line)
        if match:
            layout["unrouted"] = int(match.group(1))
            continue
        match = MACROS.match(line)
        if match:
            layout["macros"] = (int(match.group(1)), int(match.group(2)))
            continue
        match = CELLS.match(line)
        if match:
            layout["cells"] = int(match.group(1))
            continue
        match = DIE.match(line)
        if match:
            layout["die"] = (float(match.group(1)), float(match.group(2)))
            continue
        raise ReportError(f"{path.name}: cannot parse '{line}'")
    missing = [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in slacks]
    if missing:
        raise ReportError(f"{path.name}: no slack for {', '.join(missing)}")
    return slacks, layout


def read_metric(path, key):
    if not path.is_file():
        raise ReportError(f"{path.name}: missing")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"{path.name}: no {key}")
    return metrics[key]


def read_overflow(path):
    # the last congestion table of the log belongs to the final route
    if not path.is_file():
        raise ReportError(f"{path.name}: missing")
    totals = [
        int(match.group(1))
        for line in path.read_text().splitlines()
        if (match := CONGESTION_TOTAL.match(line.strip()))
    ]
    if not totals:
        raise ReportError(f"{path.name}: no congestion table")
    return totals[-1]


def check_slacks(label, slacks, problems, binding):
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns = slacks[(corner, check)]
            print(f"pnr: {label} {corner} {check} WNS {wns:.1f} ps, TNS {tns:.1f} ps")
            if binding and (wns < 0 or tns < 0):
                problems.append(f"{label} {corner} {check} slack is negative")


def check(flow, design, stage, problems):
    logs = flow / "logs" / design
    reports = flow / "reports" / design
    results = flow / "results" / design

    slacks, _ = read_corners(reports / "5_global_route_corners.rpt")
    # at the final stage the slack after global route is only for comparison
    check_slacks("global route", slacks, problems, stage == "grt")
    overflow = read_overflow(logs / "5_1_grt.log")
    print(f"pnr: global route overflow {overflow} tracks")
    if stage == "grt" and overflow != 0:
        problems.append(f"global route overflow of {overflow} tracks")

    if stage == "grt":
        problems.append("detailed route, DRC and the final timing were not run (stage grt)")
        return

    drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    print(f"pnr: router DRC violations {drc}")
    if drc != 0:
        problems.append(f"{drc} router DRC violations")
    slacks, layout = read_corners(reports / "6_finish_corners.rpt")
    for key in ("unrouted", "macros", "cells", "die"):
        if key not in layout:
            raise ReportError(f"6_finish_corners.rpt: no {key} line")
    print(f"pnr: unrouted nets {layout['unrouted']}")
    if layout["unrouted"] != 0:
        problems.append(f"{layout['unrouted']} unrouted nets")
    macros, placed = layout["macros"]
    print(f"pnr: macros {macros}, placed {placed}")
    if macros == 0 or placed != macros:
        problems.append(f"{placed} of {macros} macros placed")
    print(f"pnr: cells {layout['cells']}, die {layout['die'][0]:.1f} x {layout['die'][1]:.1f} um")
    check_slacks("final", slacks, problems, True)

    gds = results / "6_final.gds"
    if not gds.is_file() or gds.stat().st_size == 0:
        problems.append("6_final.gds: missing or empty")
    else:
        print(f"pnr: GDS {gds.stat().st_size} bytes")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", type=Path, required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--stage", choices=STAGES, required=True)
    args = parser.parse_args()
    problems = []
    try:
        check(args.flow, args.design, args.stage, problems)
    except (ReportError, json.JSONDecodeError) as error:
        problems.append(str(error))
    for problem in problems:
        print(f"pnr: FAILED, {problem}")
    if problems:
        return 1
    print("pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
