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
    unrouted = None
    for line in read_lines(path):
        match = SLACK.match(line)
        if match:
            corner, check, wns, tns = match.groups()
            slacks[(corner, check)] = (float(wns), float(tns))
            continue
        match = UNROUTED.match(line)
        if match:
            unrouted = int(match.group(1))
            continue
        raise ReportError(f"{path.name}: cannot parse '{line}'")
    missing = [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in slacks]
    if missing:
        raise ReportError(f"{path.name}: no slack for {', '.join(missing)}")
    return slacks, unrouted


def read_metric(path, key):
    if not path.is_file():
        raise ReportError(f"{path.name}: missing")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"{path.name}: no {key}")
    return metrics[key]


def check_slacks(label, slacks, problems):
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns = slacks[(corner, check)]
            print(f"pnr: {label} {corner} {check} WNS {wns:.1f} ps, TNS {tns:.1f} ps")
            if wns < 0 or tns < 0:
                problems.append(f"{label} {corner} {check} slack is negative")


def check(flow, design, stage):
    logs = flow / "logs" / design
    reports = flow / "reports" / design
    problems = []

    slacks, _ = read_corners(reports / "5_global_route_corners.rpt")
    check_slacks("global route", slacks, problems)
    overflow = read_metric(logs / "5_1_grt.json", "globalroute__route__overflow")
    print(f"pnr: global route overflow {overflow}")
    if overflow != 0:
        problems.append(f"global route overflow is {overflow}")

    if stage == "grt":
        problems.append("detailed route, DRC and the final timing were not run (stage grt)")
        return problems

    drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    print(f"pnr: router DRC violations {drc}")
    if drc != 0:
        problems.append(f"{drc} router DRC violations")
    slacks, unrouted = read_corners(reports / "6_finish_corners.rpt")
    if unrouted is None:
        raise ReportError("6_finish_corners.rpt: no unrouted count")
    print(f"pnr: unrouted nets {unrouted}")
    if unrouted != 0:
        problems.append(f"{unrouted} unrouted nets")
    check_slacks("final", slacks, problems)
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", type=Path, required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--stage", choices=STAGES, required=True)
    args = parser.parse_args()
    try:
        problems = check(args.flow, args.design, args.stage)
    except (ReportError, json.JSONDecodeError) as error:
        print(f"pnr: FAILED, {error}")
        return 1
    for problem in problems:
        print(f"pnr: FAILED, {problem}")
    if problems:
        return 1
    print("pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
