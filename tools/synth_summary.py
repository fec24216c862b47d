#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

GROUPS = ("reg2reg", "in2reg", "reg2out", "in2out")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
ENDPOINT = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")
NO_PATH = "no path is found"
BIT = re.compile(r"\[\d+\]")
ESTIMATE = re.compile(
    rf"^Path from (\S+) to (\S+): starts at {NUMBER}, arrives at {NUMBER}, "
    rf"is needed at {NUMBER}, slack ({NUMBER})$"
)


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path.name}: missing")
    lines = [
        line.strip()
        for line in path.read_text().splitlines()
        if line.strip() and not line.startswith("#")
    ]
    if not lines:
        raise ReportError(f"{path.name}: empty")
    return lines


def read_pairs(path, keys):
    values = {}
    for line in read_lines(path):
        for key in keys:
            match = re.fullmatch(rf"{key} ({NUMBER}|none)", line)
            if match:
                values[key] = None if match.group(1) == "none" else float(match.group(1))
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path.name}: no {', '.join(missing)}")
    return values


def read_endpoints(path, limit):
    lines = read_lines(path)
    if lines == [NO_PATH]:
        return []
    paths = []
    for line in lines:
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
        end, slack, start = match.groups()
        paths.append((float(slack), start, end))
    if limit is not None and len(paths) > limit:
        raise ReportError(f"{path.name}: {len(paths)} paths, at most {limit} expected")
    return paths


def read_estimate(path):
    worst = {group: None for group in GROUPS}
    found = False
    for line in read_lines(path):
        if not line.startswith("Path from"):
            continue
        match = ESTIMATE.match(line)
        if not match:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
        found = True
        start, end, slack = match.group(1), match.group(2), float(match.group(3))
        # ports have no pin separator, register and macro pins do
        group = ("reg" if "/" in start else "in") + "2" + ("reg" if "/" in end else "out")
        if worst[group] is None or slack < worst[group]:
            worst[group] = slack
    if not found:
        raise ReportError(f"{path.name}: no path")
    return worst


def worst_buses(paths, count):
    buses = {}
    for slack, start, end in sorted(paths):
        key = (BIT.sub("[*]", start), BIT.sub("[*]", end))
        if key in buses:
            buses[key][3] += 1
        else:
            buses[key] = [slack, start, end, 1]
    return list(buses.values())[:count]


def worst_of(slacks):
    timed = [slack for slack in slacks if slack is not None]
    return min(timed) if timed else None


def read_design(path):
    design = {"top": None, "parameters": [], "clocks": [], "macros": {}}
    for line in read_lines(path):
        words = line.split()
        if words[0] == "top" and len(words) == 2:
            design["top"] = words[1]
        elif words[0] == "parameter" and len(words) == 2:
            design["parameters"].append(words[1])
        elif words[0] == "clock" and len(words) == 3:
            design["clocks"].append((words[1], float(words[2])))
        elif words[0] == "macro" and len(words) == 3 and words[2].isdigit():
            design["macros"][words[1]] = int(words[2])
        else:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
    if design["top"] is None:
        raise ReportError(f"{path.name}: no top")
    if not design["clocks"]:
        raise ReportError(f"{path.name}: no clock")
    return design


def parse_expected(words):
    expected = {}
    for word in words:
        name, _, count = word.partition("=")
        if not name or not count.isdigit():
            raise ReportError(f"expected macro count '{word}' is not NAME=COUNT")
        expected[name] = int(count)
    return expected


def parse_clocks(words):
    clocks = {}
    for word in words:
        name, _, period = word.partition("=")
        if not name or not re.fullmatch(NUMBER, period):
            raise ReportError(f"expected clock '{word}' is not NAME=PERIOD")
        clocks[name] = float(period)
    return clocks


def slack_text(slack):
    return "none" if slack is None else f"{slack:.1f}"


def clock_problems(design, clocks):
    problems = []
    found = dict(design["clocks"])
    for name, period in sorted(clocks.items()):
        if name not in found:
            problems.append(f"clock {name}: missing")
        elif abs(found[name] - period) > 0.05:
            problems.append(f"clock {name}: period {found[name]:.1f}, {period:.1f} expected")
    return problems


def slack_problems(worst, failing_count):
    problems = []
    for label, slack in zip(("by the estimate", "in the netlist"), worst):
        if slack is None:
            problems.append(f"no timed path {label}")
        elif slack < 0:
            problems.append(f"negative slack {label}: {slack:.1f} ps")
    if failing_count:
        problems.append(f"{failing_count} failing endpoints in failing.rpt")
    return problems


def summarize(reports, expected):
    design = read_design(reports / "design.rpt")
    results = read_pairs(
        reports / "results.rpt",
        ["cells", "registers", "area", "worst slack", "total negative slack"],
    )
    group_slack = {}
    for group in GROUPS:
        paths = read_endpoints(reports / f"group_{group}.rpt", 1)
        group_slack[group] = paths[0][0] if paths else None
    failing_paths = read_endpoints(reports / "failing.rpt", None)
    failing_count = len(failing_paths)
    failing = worst_buses(failing_paths, 10)
    estimate = read_estimate(reports / "estimate.rpt")

    # the overall figure also covers checks that fall in no group
    worst = worst_of(list(group_slack.values()) + [results["worst slack"]])
    estimate_worst = worst_of(estimate.values())

    lines = [f"top {design['top']}"]
    lines += [f"parameter {param}" for param in design["parameters"]]
    lines += [f"clock {name} {period:.1f}" for name, period in design["clocks"]]
    lines += [f"estimate {group} {slack_text(estimate[group])}" for group in GROUPS]
    lines.append(f"estimate_worst {slack_text(estimate_worst)}")
    lines += [f"slack {group} {slack_text(group_slack[group])}" for group in GROUPS]
    lines.append(f"worst_slack {slack_text(worst)}")
    lines.append(f"total_negative_slack {slack_text(results['total negative slack'])}")
    lines.append(f"area {results['area']:.1f}")
    lines.append(f"cells {int(results['cells'])}")
    lines.append(f"registers {int(results['registers'])}")
    lines.append(f"macros {sum(design['macros'].values())}")
    lines += [f"macro {name} {count}" for name, count in sorted(design["macros"].items())]
    lines.append(f"failing_endpoints {failing_count}")
    lines += [
        f"failing {slack:.1f} {start} {end} {endpoints}"
        for slack, start, end, endpoints in failing
    ]

    problems = []
    total = sum(design["macros"].values())
    if total == 0:
        problems.append("no macro in the netlist")
    for name in sorted(set(expected) | set(design["macros"])):
        found = design["macros"].get(name, 0)
        if found != expected.get(name, 0):
            problems.append(f"{name}: {found} macros, {expected.get(name, 0)} expected")
    timing = {"estimate": estimate, "netlist": group_slack}
    return lines, design, (estimate_worst, worst), timing, (failing_count, failing), problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--summary", type=Path, required=True)
    parser.add_argument("--expect", nargs="+", required=True, metavar="MACRO=COUNT")
    parser.add_argument("--clock", nargs="+", default=[], metavar="CLOCK=PERIOD")
    parser.add_argument("--met", action="store_true",
                        help="fail on a negative slack or a failing endpoint")
    args = parser.parse_args()

    args.summary.unlink(missing_ok=True)
    try:
        expected = parse_expected(args.expect)
        clocks = parse_clocks(args.clock)
        lines, design, worst, timing, failing, problems = summarize(args.reports, expected)
    except ReportError as error:
        print(f"synth: report error: {error}", file=sys.stderr)
        return 1
    failing_count, failing = failing
    problems += clock_problems(design, clocks)
    if args.met:
        problems += slack_problems(worst, failing_count)

    args.summary.write_text("\n".join(lines) + "\n")

    print(f"synth: worst slack (ps)   {'estimate':>10s} {'netlist':>10s}")
    for group in GROUPS:
        estimate = slack_text(timing["estimate"][group])
        netlist = slack_text(timing["netlist"][group])
        print(f"synth:   {group:16s} {estimate:>10s} {netlist:>10s}")
    if failing:
        print(f"synth: worst netlist path {failing[0][0]:.1f} ps from {failing[0][1]} to {failing[0][2]}")
    print(f"synth: WORST SLACK {slack_text(worst[0])} ps by the layout estimate, "
          f"{slack_text(worst[1])} ps in the netlist before repair")

    for problem in problems:
        print(f"synth: error: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
