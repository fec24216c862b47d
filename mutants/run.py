#!/usr/bin/env python3
"""Apply each enabled mutant of table.tsv to a copy of the project and run its test.

A mutant is killed when one of its test's runs fails at run time (a FAILED
line, a failed assertion or the cycle watchdog). A build error, a crash or a
wall-clock limit is no kill, and a line that no longer holds the old text is
reported so that its row can leave the table.
"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# runs of dv/regress.txt that each table's test column stands for
TESTS = {
    "prims": r"^prims\.",
    "bank": r"^bank\.",
    "trk": r"^trk\.",
    "top": r"^top\.(smoke|hot_set)\.1$",
    "slice": r"^slice\.(smoke|hot_set|hr2_reserved_entry|hr4_end_meets_chain|claim_walk|device_walk|mem_errors)\.1$",
    "home": r"^home\.(smoke|hot_set|port_rules|port_credits|port_regs|port_every_slverr|port_claim_release|port_device_reset)\.1$",
}

# top-level units, each with the runs that reach its less travelled paths
UNIT_TESTS = {
    ("port", "top"): r"^top\.(smoke|hot_set|own_inflight_flip|own_replay_flip)\.1$",
    ("snoop", "top"): r"^top\.(smoke\.1|hot_set\.1|own_snoops\.[12])$",
    ("own", "top"): r"^top\.(region_flip|reset_region_owner|own_regs|own_hbm_errors|own_inflight_flip)\.1$",
    ("link", "home"): r"^home\.(port_credits\.1|port_unexpected_\w+\.1|credit_overflow\.[123]|hr7_fdat_credits\.[12]|smoke\.1)$",
    ("host", "home"): r"^home\.(port_every_slverr\.1|host_read_fairness\.1|port_rules\.1|smoke\.1)$",
}


def load(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "unit", "file", "line", "kind", "operator", "old", "new",
                                  "test"], fields)))
    return rows


def run_one(row, work):
    copy = os.path.join(work, row["id"])
    for folder in ["rtl", "dv", "formal", "tools"]:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder))
    shutil.copy(os.path.join(ROOT, "Makefile"), copy)
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved; it is still the same line if its text is unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"])
    pattern = UNIT_TESTS.get((row["unit"], row["test"]), TESTS[row["test"]])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    # runs one at a time in list order, stopping at the first that fails, so that a killed
    # mutant costs only its cheapest failing run
    built = False
    for name in list_runs(pattern):
        result = subprocess.run(
            ["make", "-C", copy, "test", f"ONLY=^{re.escape(name)}$", "JOBS=1", "BUILD=build"],
            capture_output=True, text=True,
        )
        log = os.path.join(copy, "build", "test", name, "log.txt")
        text = ""
        if os.path.exists(log):
            with open(log, errors="replace") as handle:
                text = handle.read()
        if re.search(r"^TEST \S+", text, re.M) or re.search(r"Time: \d+", text):
            built = True
        if re.search(r"^TEST .*FAILED", text, re.M) or re.search(r"ERROR: .*\n\s+Time: \d+", text):
            return row, "killed"
        if result.returncode != 0:
            # a crash or a wall-clock limit is no kill
            return row, "no build" if not built else "no verdict"
    return row, "survived" if built else "no build"


def list_runs(pattern):
    names = []
    for listed in ["regress.txt", "regress_home.txt"]:
        with open(os.path.join(ROOT, "dv", listed)) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) >= 5:
                    name = f"{words[0]}.{words[3]}.{words[4]}"
                    if re.search(pattern, name):
                        names.append(name)
    if not names:
        sys.exit(f"no runs of the list match {pattern}")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "mutants", "table.tsv"))
    parser.add_argument("--enabled", default=os.path.join(ROOT, "mutants", "enabled.txt"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--units", help="comma-separated units to run, enabled or not")
    parser.add_argument("--ids", help="comma-separated row ids to run, enabled or not")
    args = parser.parse_args()

    with open(args.enabled) as handle:
        enabled = {line.split("#", 1)[0].strip() for line in handle} - {""}
    waived = {}
    waiver_path = os.path.join(ROOT, "mutants", "waivers.txt")
    if os.path.exists(waiver_path):
        with open(waiver_path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, reason = line.split(None, 1)
                    waived[ident] = reason.strip()
    rows = [row for row in load(args.table) if row["unit"] in enabled]
    if args.units or args.ids:
        units = set(filter(None, (args.units or "").split(",")))
        ids = set(filter(None, (args.ids or "").split(",")))
        rows = [row for row in load(args.table) if row["unit"] in units or row["id"] in ids]
    if not rows:
        sys.exit("no mutants selected")

    bad = 0
    with tempfile.TemporaryDirectory(prefix="chc-mutants-") as work:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for row, verdict in pool.map(lambda r: run_one(r, work), rows):
                note = ""
                if verdict != "killed":
                    if row["id"] in waived and verdict == "survived":
                        note = f" (waived: {waived[row['id']]})"
                    else:
                        bad += 1
                print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}{note}")
                sys.stdout.flush()
    # at most two waivers per table, each table's rows sharing the first letter of their ids
    table_ids = {row["id"][0] for row in load(args.table)}
    if len([ident for ident in waived if ident[0] in table_ids]) > 2:
        print("more than two waivers for this table")
        bad += 1
    print(f"{len(rows) - bad} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
