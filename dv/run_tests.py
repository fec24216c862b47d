#!/usr/bin/env python3
"""Run the regression list in parallel and print one line per run.

Each line of a list file is: suite top filelists test seed [options...]
where filelists is a comma-separated list of .f files (paths inside a .f
are relative to the .f). An option +define+NAME=VALUE defines a macro for
the whole build, and any other option is a plusarg of the run. Run names
(suite.test.seed) must be unique, so runs of another build get a suite of
their own. A run passes only when the simulator exits 0 and the log holds
"TEST <test> ... PASSED" and no FAILED line.

Top-level runs print one "EVENT <name> <count>" line per event point. The
counts of all runs are summed into a table, and --require-events fails the
list when any point stays at zero.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time


def parse_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 5:
                sys.exit(f"{path}:{number}: expected suite top filelists test seed")
            suite, top, filelists, test, seed = words[:5]
            defines = [w for w in words[5:] if w.startswith("+define+")]
            for word in defines:
                if not re.fullmatch(r"\+define\+[A-Za-z_]\w*(=\S+)?", word):
                    sys.exit(f"{path}:{number}: malformed define {word}")
            runs.append(
                dict(
                    suite=suite,
                    top=top,
                    filelists=filelists.split(","),
                    test=test,
                    seed=int(seed),
                    defines=defines,
                    plusargs=[w for w in words[5:] if not w.startswith("+define+")],
                    where=f"{path}:{number}",
                )
            )
    return runs


def check_names(runs):
    seen = {}
    for run in runs:
        name = f"{run['suite']}.{run['test']}.{run['seed']}"
        if name in seen:
            sys.exit(f"{run['where']}: run {name} also at {seen[name]}")
        seen[name] = run["where"]


def run_one(run, args):
    name = f"{run['suite']}.{run['test']}.{run['seed']}"
    workdir = os.path.join(args.out, name)
    os.makedirs(workdir, exist_ok=True)
    files = " ".join(f"-F {os.path.abspath(f)}" for f in run["filelists"])
    plusargs = " ".join([f"+TEST={run['test']}", f"+SEED={run['seed']}"] + run["plusargs"])
    command = args.sim.format(
        files=files,
        top=run["top"],
        seed=run["seed"],
        plusargs=plusargs,
        defines=" ".join(run["defines"]),
        workdir=workdir,
    )
    if run["suite"] in args.random_init_suites:
        module = args.random_init_suites[run["suite"]]
        command += " " + args.random_init.format(seed=run["seed"], module=module)
    log_path = os.path.join(workdir, "log.txt")
    start = time.time()
    with open(log_path, "w") as log:
        log.write(command + "\n")
        log.flush()
        try:
            result = subprocess.run(
                shlex.split(command),
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=args.timeout,
                cwd=args.root,
            )
            code = result.returncode
            reason = f"exit {code}" if code else ""
        except subprocess.TimeoutExpired:
            code = -1
            reason = f"wall-clock limit of {args.timeout} s"
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed_line = re.search(rf"^TEST {re.escape(run['test'])}\b.*PASSED", text, re.M)
    failed_line = re.search(r"^TEST .*FAILED", text, re.M)
    measures = re.findall(r"^MEASURE .*$", text, re.M)
    events = {}
    for event, count in re.findall(r"^EVENT (\S+) (\d+)$", text, re.M):
        events[event] = events.get(event, 0) + int(count)
    ok = code == 0 and passed_line is not None and failed_line is None
    if not ok and not reason:
        reason = "FAILED line" if failed_line else "no PASSED line"
    return name, ok, reason, elapsed, log_path, measures, events


def report_events(per_run, require):
    """Print the summed event table; return the names that no run reached."""
    totals = {}
    reached = {}
    for events in per_run.values():
        for event, count in events.items():
            totals[event] = totals.get(event, 0) + count
            reached[event] = reached.get(event, 0) + (1 if count else 0)
    if not per_run:
        if require:
            print("events: no run reported EVENT lines")
            return ["(none reported)"]
        return []
    width = max(len(event) for event in totals)
    print(f"event counts over {len(per_run)} runs")
    print(f"  {'event':<{width}} {'total':>10} {'runs':>5}")
    for event in totals:
        print(f"  {event:<{width}} {totals[event]:>10} {reached[event]:>5}")
    missing = [event for event in totals if totals[event] == 0]
    if missing:
        print(f"events at zero over the whole list: {' '.join(missing)}")
    return missing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="command template of one run")
    parser.add_argument("--random-init", default="", help="extra options for a random start")
    parser.add_argument(
        "--random-init-suites", default="", help="comma-separated suite:module pairs"
    )
    parser.add_argument("--list", action="append", required=True)
    parser.add_argument("--known", default=None, help="known failures, one run name a line")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default=None, help="regular expression on run names")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--root", default=".")
    parser.add_argument(
        "--times",
        default=None,
        help="run times of an earlier list run (name seconds), so that the longest start first",
    )
    parser.add_argument(
        "--require-events",
        action="store_true",
        help="fail when an event point is zero over all runs",
    )
    args = parser.parse_args()
    args.random_init_suites = dict(
        pair.split(":", 1) for pair in filter(None, args.random_init_suites.split(","))
    )

    runs = []
    for path in args.list:
        runs += parse_list(path)
    check_names(runs)
    if args.only:
        runs = [r for r in runs if re.search(args.only, f"{r['suite']}.{r['test']}.{r['seed']}")]
    if not runs:
        sys.exit("no runs selected")

    known = set()
    if args.known and os.path.exists(args.known):
        with open(args.known) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    known.add(line)

    # longest first, from the times of an earlier run; a run not in the file counts as short
    if args.times and os.path.exists(args.times):
        times = {}
        with open(args.times) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) == 2:
                    times[words[0]] = float(words[1])
        runs.sort(
            key=lambda r: -times.get(f"{r['suite']}.{r['test']}.{r['seed']}", 0.0)
        )

    passed = failed = known_failed = 0
    events_per_run = {}
    elapsed_per_run = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, run, args) for run in runs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, reason, elapsed, log_path, measures, events = future.result()
            elapsed_per_run[name] = elapsed
            if events:
                events_per_run[name] = events
            for measure in measures:
                print(f"  {name}: {measure}")
            if ok:
                passed += 1
                note = "  (listed as a known failure, now passes)" if name in known else ""
                print(f"PASS {name} {elapsed:.0f}s{note}")
            elif name in known:
                known_failed += 1
                print(f"KNOWN-FAIL {name} {elapsed:.0f}s: {reason} ({log_path})")
            else:
                failed += 1
                print(f"FAIL {name} {elapsed:.0f}s: {reason} ({log_path})")
            sys.stdout.flush()

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "times.txt"), "w") as handle:
        handle.write("# written by dv/run_tests.py: wall seconds of each run of the last list run\n")
        for name in sorted(elapsed_per_run):
            handle.write(f"{name} {elapsed_per_run[name]:.0f}\n")

    missing = report_events(events_per_run, args.require_events)
    print(f"known failures, listed in the README: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    if args.require_events and missing:
        print(f"FAIL events: {len(missing)} event points never reached")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
