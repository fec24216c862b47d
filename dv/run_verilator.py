#!/usr/bin/env python3
"""Run the regression list under Verilator, one build per configuration.

Runs that share a top, file lists and +define+ options share a binary, and each
run gets its test, seed and plusargs at run time. With --coverage the builds
count line and branch coverage, and the merged result is reported for the
shipped RTL by dv/coverage_report.py.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import parse_list  # noqa: E402

# randomize() goes to yices, which is about twenty times faster than the default z3
SOLVER = "yices-smt2 --incremental"

BUILD_OPTIONS = [
    "--binary",
    "--timing",
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-TIMESCALEMOD",
    "--x-assign", "unique",
    "--x-initial", "unique",
    # loops over the 64 trackers and table entries stay loops, which cuts the C++ by six
    "--unroll-count", "4",
    "-CFLAGS", "-O1",
    "dv/verilator.vlt",
]


def split_options(run):
    defines = run.get("defines")
    if defines is None:
        defines = [w for w in run["plusargs"] if w.startswith("+define+")]
    plusargs = [w for w in run["plusargs"] if not w.startswith("+define+")]
    return list(defines), plusargs


def build_key(run):
    defines, _ = split_options(run)
    return (run["top"], tuple(run["filelists"]), tuple(defines))


def build(key, args):
    top, filelists, defines = key
    digest = hashlib.sha1(repr(key).encode()).hexdigest()[:8]
    folder = os.path.join(args.out, "build", f"{top}_{digest}")
    os.makedirs(folder, exist_ok=True)
    command = ["verilator", *BUILD_OPTIONS, "--top-module", top, "-Mdir", folder, "-o", top]
    command += ["-j", str(args.build_jobs), "-Irtl", "-Idv/tb", *defines]
    if args.coverage:
        command += ["--coverage-line"]
    for filelist in filelists:
        command += ["-F", filelist]
    start = time.time()
    with open(os.path.join(folder, "build.log"), "w") as log:
        log.write(shlex.join(command) + "\n")
        log.flush()
        code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    elapsed = time.time() - start
    binary = os.path.join(folder, top)
    ok = code == 0 and os.path.exists(binary)
    print(f"{'BUILT' if ok else 'BUILD-FAIL'} {top} {' '.join(defines)} {elapsed:.0f}s ({folder})")
    sys.stdout.flush()
    return binary if ok else None


def run_one(run, binary, args):
    name = f"{run['suite']}.{run['test']}.{run['seed']}"
    workdir = os.path.join(args.out, "runs", name)
    os.makedirs(workdir, exist_ok=True)
    coverage_file = os.path.join(workdir, "coverage.dat")
    _, plusargs = split_options(run)
    seed = run["seed"]
    command = [os.path.abspath(binary), f"+TEST={run['test']}", f"+SEED={seed}", *plusargs]
    command += [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    command += [f"+verilator+coverage+file+{os.path.abspath(coverage_file)}"]
    log_path = os.path.join(workdir, "log.txt")
    start = time.time()
    reason = ""
    with open(log_path, "w") as log:
        log.write(shlex.join(command) + "\n")
        log.flush()
        try:
            code = subprocess.run(
                command,
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=args.timeout,
                env=dict(os.environ, VERILATOR_SOLVER=SOLVER),
            ).returncode
            if code:
                reason = f"exit {code}"
        except subprocess.TimeoutExpired:
            code = -1
            reason = f"wall-clock limit of {args.timeout} s"
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed_line = re.search(rf"^TEST {re.escape(run['test'])}\b.*PASSED", text, re.M)
    failed_line = re.search(r"^TEST .*FAILED|^%Error", text, re.M)
    ok = code == 0 and passed_line is not None and failed_line is None
    if not ok and not reason:
        reason = "FAILED line" if failed_line else "no PASSED line"
    if ok and args.coverage and not os.path.exists(coverage_file):
        ok, reason = False, "no coverage file"
    return name, ok, reason, elapsed, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", required=True)
    parser.add_argument("--known", default=None, help="known failures, one run name a line")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-jobs", type=int, default=0, help="0: same as --jobs")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default=None, help="regular expression on run names")
    parser.add_argument("--out", default="build/verilator")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--merge", help="merged coverage file of every run")
    args = parser.parse_args()
    if args.build_jobs <= 0:
        args.build_jobs = args.jobs

    runs = []
    for path in args.list:
        runs += parse_list(path)
    if args.only:
        runs = [r for r in runs if re.search(args.only, f"{r['suite']}.{r['test']}.{r['seed']}")]
    if not runs:
        sys.exit("no runs selected")

    known = set()
    if args.known and os.path.exists(args.known):
        with open(args.known) as handle:
            known = {w for w in (line.split("#", 1)[0].strip() for line in handle) if w}

    # a run that does not start must not leave an older coverage file behind
    for run in runs:
        stale = os.path.join(args.out, "runs", f"{run['suite']}.{run['test']}.{run['seed']}")
        for name in ("coverage.dat", "log.txt"):
            if os.path.exists(os.path.join(stale, name)):
                os.remove(os.path.join(stale, name))
    if args.merge and os.path.exists(args.merge):
        os.remove(args.merge)

    # the top builds come first in the run order
    keys = sorted({build_key(r) for r in runs}, key=lambda k: k[0] != "chc_tb_top")
    counts = dict(passed=0, failed=0, known=0)
    known_failed_names = set()
    lock = threading.Lock()

    def report(future):
        name, ok, reason, elapsed, log_path = future.result()
        with lock:
            if ok:
                counts["passed"] += 1
                print(f"PASS {name} {elapsed:.0f}s")
            elif name in known:
                counts["known"] += 1
                known_failed_names.add(name)
                print(f"KNOWN-FAIL {name} {elapsed:.0f}s: {reason} ({log_path})")
            else:
                counts["failed"] += 1
                print(f"FAIL {name} {elapsed:.0f}s: {reason} ({log_path})")
            sys.stdout.flush()

    # every build starts at once, and the runs of each start when its binary is ready
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(keys)) as builder, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        binaries = {key: builder.submit(build, key, args) for key in keys}
        for key in keys:
            binary = binaries[key].result()
            for run in (r for r in runs if build_key(r) == key):
                if binary is None:
                    with lock:
                        counts["failed"] += 1
                        print(f"FAIL {run['suite']}.{run['test']}.{run['seed']}: no build")
                    continue
                pool.submit(run_one, run, binary, args).add_done_callback(report)
    passed, failed, known_failed = counts["passed"], counts["failed"], counts["known"]
    if passed + failed + known_failed != len(runs):
        failed = len(runs) - passed - known_failed
        print(f"{failed - counts['failed']} runs ended without a result")

    print(f"known failures, listed in the README: {known_failed}")
    print(f"{passed} passed, {failed} failed")

    if args.merge:
        names = [f"{r['suite']}.{r['test']}.{r['seed']}" for r in runs]
        files = [os.path.join(args.out, "runs", n, "coverage.dat") for n in names]
        missing = [n for n, f in zip(names, files) if not os.path.exists(f)]
        for name in missing:
            print(f"coverage: no coverage file from {name}")
        # a listed known failure stops before writing its coverage, and its coverage is left out
        missing = [n for n in missing if n not in known_failed_names]
        merged = subprocess.run(
            ["verilator_coverage", "--write", args.merge, *[f for f in files if os.path.exists(f)]]
        )
        if missing or merged.returncode:
            return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
