#!/usr/bin/env python3
"""Draw the mutant lines once and write table.tsv.

Lines are drawn per unit with shuf from a fixed random source, half from
control logic and half from data paths, and each drawn line gets the first
operator of the fixed list that applies to it. Rows are only ever added:
an existing table is extended, never redrawn.
"""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# unit: (file globs, rows, test that must catch its mutants)
UNITS = {
    "prims": (["rtl/chc_fifo.sv", "rtl/chc_rr_arb.sv", "rtl/chc_ram_1r1w.sv"], 2, "prims"),
    "bank": (["rtl/chc_bank*.sv", "rtl/chc_plru.sv", "rtl/chc_data_array.sv"], 6, "bank"),
    "mshr": (["rtl/chc_mshr*.sv"], 5, "trk"),
    "wbt": (["rtl/chc_wbt*.sv"], 4, "trk"),
    "port": (["rtl/chc_port*.sv"], 4, "top"),
    "snoop": (["rtl/chc_snoop*.sv"], 3, "top"),
    "link": (["rtl/chc_link*.sv"], 3, "top"),
    "own": (["rtl/chc_own*.sv"], 3, "top"),
}

# the home agent's table, drawn on its own
HOME_UNITS = {
    "slice": (["rtl/chc_home_slice*.sv"], 14, "slice"),
    "link": (["rtl/chc_home_link*.sv"], 5, "home"),
    "host": (["rtl/chc_home_host*.sv"], 5, "home"),
    "region": (["rtl/chc_home_region*.sv"], 4, "home"),
    "regs": (["rtl/chc_home_regs*.sv"], 2, "home"),
}

TABLES = {
    "dcc": ("table.tsv", "M", UNITS),
    "home": ("home_table.tsv", "H", HOME_UNITS),
}

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
]

CONTROL = re.compile(r"\bif\s*\(|\?|valid|ready|state|busy|full|empty|grant|take|hit|wait|done|reject|stall|hold")
SKIP = re.compile(r"^\s*(//|`|logic\b|input\b|output\b|localparam\b|parameter\b|typedef\b|import\b|module\b|\w+_t\s+\w+|assert|cover)")


def candidates(files):
    rows = []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            in_check = False
            for number, text in enumerate(handle, 1):
                stripped = text.rstrip("\n")
                if "`CHC_" in stripped:
                    in_check = not stripped.rstrip().endswith(")")
                    continue
                if in_check:
                    in_check = not stripped.rstrip().endswith(")")
                    continue
                if SKIP.search(stripped) or "//" in stripped:
                    continue
                if any(re.search(p, stripped) for _, p, _ in OPERATORS):
                    rows.append(f"{path}\t{number}")
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(TABLES), default="dcc")
    args = parser.parse_args()
    name, prefix, units = TABLES[args.block]
    table = os.path.join(ROOT, "mutants", name)
    existing = []
    if os.path.exists(table):
        with open(table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    taken = {(row[2], row[3]) for row in existing}
    next_id = len(existing) + 1
    new_rows = []
    for unit, (patterns, count, test) in units.items():
        if any(row[1] == unit for row in existing):
            continue
        files = sorted({f for p in patterns for f in glob.glob(p, root_dir=ROOT)})
        if not files:
            sys.exit(f"{unit}: no files match {patterns}")
        pool = candidates(files)
        drawn = subprocess.run(
            ["bash", "-c", f"shuf --random-source=<(yes chc-mutants-{unit})"],
            input="\n".join(pool) + "\n", capture_output=True, text=True, check=True,
        ).stdout.split("\n")
        want = {"control": count - count // 2, "data": count // 2}
        for entry in filter(None, drawn):
            path, number = entry.split("\t")
            if (path, number) in taken:
                continue
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            kind = "control" if CONTROL.search(text) else "data"
            if want[kind] == 0:
                continue
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, text):
                    mutated = re.sub(pattern, replacement, text, count=1)
                    break
            want[kind] -= 1
            taken.add((path, number))
            new_rows.append([f"{prefix}{next_id:02d}", unit, path, number, kind, name,
                             text.strip(), mutated.strip(), test])
            next_id += 1
            if want["control"] == 0 and want["data"] == 0:
                break
        if want["control"] or want["data"]:
            sys.exit(f"{unit}: not enough candidate lines")
    with open(table, "a") as handle:
        if not existing:
            handle.write("# deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n")
            handle.write("# id\tunit\tfile\tline\tkind\toperator\told text\tnew text\ttest\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added")


if __name__ == "__main__":
    main()
