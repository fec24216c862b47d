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
CLOCK = re.compile(rf"^clock (\S+) period ({NUMBER}) sources((?: \S+)*)$")
PORTS = re.compile(r"^ports (\d+) lacking max (\d+) lacking min (\d+)$")
PORT = re.compile(r"^port (\S+) lacks (max|min)$")
UNCONSTRAINED = re.compile(r"^unconstrained endpoints (\d+)$")
ENDPOINT = re.compile(r"^endpoint (\S+) unconstrained$")
EXCEPTIONS = re.compile(r"^exceptions (\d+)((?: \S+ \d+)*)$")
CONGESTION_TOTAL = re.compile(r"^Total\s+\d+\s+\d+\s+[\d.]+%\s+\d+\s*/\s*\d+\s*/\s*(\d+)$")
STAGES = ("grt", "finish")

# the single clock of each block, and the virtual clock of its ports, at 333 MHz
CLOCK_NAME = "clk"
CLOCK_PORT = "clk_i"
PERIOD_PS = 3000.0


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
    layout = {"clocks": {}, "lacking": [], "endpoints": []}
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
        match = CLOCK.match(line)
        if match:
            name, period, sources = match.groups()
            layout["clocks"][name] = (float(period), sources.split())
            continue
        match = PORTS.match(line)
        if match:
            layout["ports"] = tuple(int(group) for group in match.groups())
            continue
        match = PORT.match(line)
        if match:
            layout["lacking"].append(f"{match.group(1)} ({match.group(2)})")
            continue
        match = UNCONSTRAINED.match(line)
        if match:
            layout["unconstrained"] = int(match.group(1))
            continue
        match = ENDPOINT.match(line)
        if match:
            layout["endpoints"].append(match.group(1))
            continue
        match = EXCEPTIONS.match(line)
        if match:
            words = match.group(2).split()
            kinds = dict(zip(words[0::2], (int(count) for count in words[1::2])))
            if sum(kinds.values()) != int(match.group(1)):
                raise ReportError(f"{path.name}: exception kinds do not add up in '{line}'")
            layout["exceptions"] = (int(match.group(1)), kinds)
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


def check_slacks(say, stage_name, slacks, problems, binding):
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns = slacks[(corner, check)]
            say(f"{stage_name} {corner} {check} WNS {wns:.1f} ps, TNS {tns:.1f} ps")
            if binding and (wns < 0 or tns < 0):
                problems.append(f"{stage_name} {corner} {check} slack is negative")


def check_constraints(say, layout, problems):
    clocks = layout["clocks"]
    for name, (period, sources) in clocks.items():
        place = f"on {' '.join(sources)}" if sources else "virtual"
        say(f"clock {name} period {period:.1f} ps, {place}")
        if abs(period - PERIOD_PS) > 0.05:
            problems.append(f"clock {name} has a period of {period:.1f} ps, not {PERIOD_PS:.1f} ps")
    if CLOCK_NAME not in clocks:
        problems.append(f"no clock {CLOCK_NAME}")
    elif clocks[CLOCK_NAME][1] != [CLOCK_PORT]:
        problems.append(f"clock {CLOCK_NAME} is not on the port {CLOCK_PORT} alone")

    ports, lacking_max, lacking_min = layout["ports"]
    say(f"ports {ports}, lacking a max delay {lacking_max}, lacking a min delay {lacking_min}")
    if lacking_max or lacking_min:
        listed = ", ".join(layout["lacking"])
        problems.append(
            f"{lacking_max} ports without a max delay and {lacking_min} without a min delay,"
            f" among them {listed}"
        )

    unconstrained = layout["unconstrained"]
    say(f"unconstrained endpoints {unconstrained}")
    if unconstrained:
        problems.append(
            f"{unconstrained} unconstrained endpoints, among them {', '.join(layout['endpoints'])}"
        )

    total, kinds = layout["exceptions"]
    say(f"timing exceptions {total}")
    if total:
        listed = ", ".join(f"{count} {kind}" for kind, count in kinds.items())
        problems.append(f"{total} timing exceptions ({listed})")


def check(say, flow, design, stage, problems):
    logs = flow / "logs" / design
    reports = flow / "reports" / design
    results = flow / "results" / design

    slacks, _ = read_corners(reports / "5_global_route_corners.rpt")
    # at the final stage the slack after global route is only for comparison
    check_slacks(say, "global route", slacks, problems, stage == "grt")
    overflow = read_overflow(logs / "5_1_grt.log")
    say(f"global route overflow {overflow} tracks")
    if stage == "grt" and overflow != 0:
        problems.append(f"global route overflow of {overflow} tracks")

    if stage == "grt":
        problems.append("detailed route, DRC and the final timing were not run (stage grt)")
        return

    drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    say(f"router DRC violations {drc}")
    if drc != 0:
        problems.append(f"{drc} router DRC violations")
    slacks, layout = read_corners(reports / "6_finish_corners.rpt")
    for key in ("unrouted", "macros", "cells", "die", "ports", "unconstrained", "exceptions"):
        if key not in layout:
            raise ReportError(f"6_finish_corners.rpt: no {key} line")
    if not layout["clocks"]:
        raise ReportError("6_finish_corners.rpt: no clock line")
    say(f"unrouted nets {layout['unrouted']}")
    if layout["unrouted"] != 0:
        problems.append(f"{layout['unrouted']} unrouted nets")
    macros, placed = layout["macros"]
    say(f"macros {macros}, placed {placed}")
    if macros == 0 or placed != macros:
        problems.append(f"{placed} of {macros} macros placed")
    say(f"cells {layout['cells']}, die {layout['die'][0]:.1f} x {layout['die'][1]:.1f} um")
    check_slacks(say, "final", slacks, problems, True)
    check_constraints(say, layout, problems)

    gds = results / "6_final.gds"
    if not gds.is_file() or gds.stat().st_size == 0:
        problems.append("6_final.gds: missing or empty")
    else:
        say(f"GDS {gds.stat().st_size} bytes")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", type=Path, required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--stage", choices=STAGES, required=True)
    parser.add_argument("--label", help="block name put in front of every line")
    args = parser.parse_args()
    prefix = f"pnr: {args.label}:" if args.label else "pnr:"

    def say(text):
        print(f"{prefix} {text}")

    problems = []
    try:
        check(say, args.flow, args.design, args.stage, problems)
    except (ReportError, json.JSONDecodeError) as error:
        problems.append(str(error))
    for problem in problems:
        say(f"FAILED, {problem}")
    if problems:
        return 1
    say("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
