#!/usr/bin/env python3
"""One top-level test with the synthesized netlist in place of the RTL top in its testbench."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time

# per synthesized top: the parameter that sizes it, the define that passes it to the testbench,
# the testbench and the number of netlist instances in it
DESIGNS = {
    "chc_dcc": {"parameter": "Sets", "define": "CHC_SETS", "tb": "chc_tb_top", "instances": 4},
    "chc_home": {
        "parameter": "SfSets",
        "define": "CHC_HOME_SF_SETS",
        "tb": "chc_hport_tb_top",
        "instances": 1,
    },
}


def fail(message):
    print(f"gls: {message}")
    sys.exit(1)


def read_design(path):
    if not os.path.isfile(path):
        fail(f"synthesis report {path} is missing")
    with open(path) as handle:
        text = handle.read()
    top = re.search(r"^top (\S+)$", text, re.M)
    if not top:
        fail(f"{path} names no top")
    if top.group(1) not in DESIGNS:
        fail(f"{path} names top {top.group(1)}, which has no gate-level testbench")
    design = DESIGNS[top.group(1)]
    size = re.search(rf"^parameter {design['parameter']}=(\d+)$", text, re.M)
    macros = dict(re.findall(r"^macro (\S+) (\d+)$", text, re.M))
    if not size:
        fail(f"{path} names no {design['parameter']} parameter")
    return top.group(1), int(size.group(1)), {name: int(count) for name, count in macros.items()}


def rename_top(netlist, top, copy, new_name):
    """Copy the netlist with its top module renamed; fail unless the top is found once."""
    if not os.path.isfile(netlist) or os.path.getsize(netlist) == 0:
        fail(f"netlist {netlist} is missing or empty")
    header = re.compile(rf"^module {re.escape(top)}\s*\(")
    found = 0
    macros = {}
    instance = re.compile(r"^\s*(fakeregfile_\w+)\s")
    with open(netlist) as source, open(copy + ".tmp", "w") as target:
        for line in source:
            if header.match(line):
                found += 1
                line = header.sub(f"module {new_name}(", line, count=1)
            match = instance.match(line)
            if match:
                macros[match.group(1)] = macros.get(match.group(1), 0) + 1
            target.write(line)
    if found != 1:
        fail(f"{netlist} holds module {top} {found} times, expected once")
    os.replace(copy + ".tmp", copy)
    return macros


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="command template of the run")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--design", required=True, help="design report of the synthesis run")
    parser.add_argument("--cells", nargs="+", default=[], help="cell models")
    parser.add_argument("--files", nargs="+", required=True, help="other sources and .f lists")
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit in seconds")
    parser.add_argument("--out", default="build/gls")
    parser.add_argument("--tb", help="testbench top, if not the design's own")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    top, size, expected_macros = read_design(args.design)
    design = DESIGNS[top]
    instances = design["instances"]

    # the cell and macro models must all be there; a missing one would leave a black box
    if not args.cells:
        fail("no cell models given")
    for path in args.cells + args.files:
        if not os.path.isfile(path):
            fail(f"model or source {path} is missing")

    copy = os.path.join(args.out, f"{top}_netlist.v")
    macros = rename_top(args.netlist, top, copy, f"{top}_netlist")
    if macros != expected_macros:
        fail(f"netlist macros {macros} differ from the synthesis report {expected_macros}")

    sources = []
    for path in args.cells + [copy] + args.files:
        sources.append(f"-F {path}" if path.endswith(".f") else path)
    command = args.sim.format(
        files=" ".join(sources),
        top=args.tb or design["tb"],
        seed=args.seed,
        threads=args.threads,
        defines=f"+define+{design['define']}={size} +define+CHC_GLS",
        plusargs=f"+TEST={args.test} +SEED={args.seed} {args.plusargs}".strip(),
    )

    log_path = os.path.join(args.out, f"{args.test}.{args.seed}.log")
    print(f"gls: {top} at {design['parameter']}={size}, {sum(macros.values())} macros, "
          f"test {args.test} seed {args.seed}, log {log_path}")
    start = time.time()
    with open(log_path, "w") as log:
        log.write(command + "\n")
        log.flush()
        try:
            code = subprocess.run(shlex.split(command), stdout=log, stderr=subprocess.STDOUT,
                                  timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            code = None
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()

    problems = []
    if code is None:
        problems.append(f"wall-clock limit of {args.timeout} s reached")
    elif code != 0:
        problems.append(f"simulator exit {code}")
    if not re.search(rf"^TEST {re.escape(args.test)} SEED {args.seed} PASSED", text, re.M):
        problems.append("no PASSED line")
    for line in re.findall(r"^TEST .*FAILED.*$", text, re.M):
        problems.append(line)

    # check A: one clean summary per instance, and a start from X
    unknown = re.findall(r"GLS UNKNOWN .*$", text, re.M)
    problems += unknown[:10]
    summaries = re.findall(
        r"^GLS KNOWN (\S+): (\d+) control outputs over (\d+) cycles \((\d+) in reset\), (\d+) unknown",
        text, re.M)
    starts = re.findall(r"^GLS START (\S+): (\d+) unknown payload bits", text, re.M)
    if len(summaries) != instances:
        problems.append(f"{len(summaries)} control-output summaries, expected {instances}")
    for scope, controls, cycles, in_reset, wrong in summaries:
        if int(wrong) or int(cycles) == 0 or int(in_reset) == 0:
            problems.append(f"{scope}: {cycles} cycles checked ({in_reset} in reset), {wrong} wrong")
    if len(starts) != instances:
        problems.append(f"{len(starts)} start lines, expected {instances}")
    for scope, bits in starts:
        if int(bits) == 0:
            problems.append(f"{scope}: no unknown payload bit at the first edge, so not a run from X")

    cycles = max((int(s[2]) for s in summaries), default=0)
    print(f"gls: {cycles} cycles in {elapsed:.0f} s")
    for scope, controls, checked, in_reset, wrong in summaries:
        print(f"gls: {scope}: {controls} control outputs checked over {checked} cycles "
              f"({in_reset} in reset), {wrong} unknown or wrong")
    if problems:
        for problem in problems:
            print(f"gls: {problem}")
        fail(f"failed ({log_path})")
    print(f"gls: test {args.test} seed {args.seed} passed on the netlist")


if __name__ == "__main__":
    main()
