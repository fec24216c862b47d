#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL from a merged Verilator coverage file.

A source line counts once, however many instances and coverage points hold it,
and is hit when any of them ran. A branch is a coverage point other than a plain
block (if, else, case item, either arm of ?:), merged over instances. Every
exclusion must match a point, quote a fragment of each of its source lines as
that line now reads, and give a reason.
"""

import argparse
import collections
import os
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")


def parse_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage record")
            fields = dict(
                item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item
            )
            if not {"f", "l", "t"} <= fields.keys():
                sys.exit(f"{path}:{number}: coverage record without file, line or type")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def source_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def shipped(path, root):
    path = os.path.relpath(os.path.normpath(os.path.join(root, path)), root)
    keep = path.startswith("rtl/") and not path.startswith("rtl/macro_models/")
    return path if keep else None


EXCLUSION_FORM = 'rtl/FILE:LINE[-LINE][:KIND] "TEXT"... reason'
EXCLUSION = re.compile(r'^(rtl/\S+):(\d+)(?:-(\d+))?(?::(\w+))?\s+((?:"[^"]*"\s+)+)(\S.*)$')


def read_exclusions(path):
    exclusions = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = EXCLUSION.match(text)
            if not match:
                sys.exit(f"{path}:{number}: expected '{EXCLUSION_FORM}'")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            fragments = re.findall(r'"([^"]*)"', match.group(5))
            if last < first or len(fragments) != last - first + 1 or not all(fragments):
                sys.exit(f"{path}:{number}: one non-empty fragment is needed for each line")
            entry = dict(
                reason=match.group(6),
                where=f"{path}:{number}",
                number=number,
                used=False,
                file=match.group(1),
                text=dict(zip(range(first, last + 1), fragments)),
            )
            for line in range(first, last + 1):
                exclusions[match.group(1), line, match.group(4)] = entry
    return exclusions


def moved_exclusions(exclusions, root):
    """Exclusions whose lines no longer hold the quoted text, as messages."""
    messages = []
    entries = {id(e): e for e in exclusions.values()}.values()
    for entry in sorted(entries, key=lambda e: e["number"]):
        path = os.path.join(root, entry["file"])
        try:
            with open(path, errors="replace") as handle:
                source = handle.read().split("\n")
        except OSError as error:
            messages.append(f"coverage: cannot read {entry['file']} ({entry['where']}): {error}")
            continue
        for line, fragment in entry["text"].items():
            held = source[line - 1] if line <= len(source) else ""
            if fragment not in held:
                messages.append(
                    f"coverage: {entry['file']}:{line} no longer holds \"{fragment}\" "
                    f"({entry['where']}), it reads \"{held.strip()}\""
                )
    return messages


def excluded(exclusions, path, line, kind):
    for key in ((path, line, None), (path, line, kind)):
        if key in exclusions:
            exclusions[key]["used"] = True
            return True
    return False


def ranges(numbers):
    numbers = sorted(numbers)
    text = []
    start = previous = numbers[0]
    for n in numbers[1:] + [None]:
        if n is not None and n == previous + 1:
            previous = n
            continue
        text.append(str(start) if start == previous else f"{start}-{previous}")
        if n is not None:
            start = previous = n
    return ",".join(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage", help="merged coverage.dat")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the list of missed lines and branches")
    args = parser.parse_args()

    points = parse_points(args.coverage)
    exclusions = read_exclusions(args.exclusions)

    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    for point in points:
        if point["t"] not in ("line", "branch"):
            continue
        path = shipped(point["f"], args.root)
        if path is None:
            continue
        kind = point.get("o", "block")
        for line in source_lines(point.get("S", "")):
            if not excluded(exclusions, path, line, None):
                lines[path, line] = max(lines[path, line], point["count"])
        if kind != "block" and not excluded(exclusions, path, int(point["l"]), kind):
            key = (path, int(point["l"]), point.get("n", ""), kind)
            branches[key] = max(branches[key], point["count"])

    if not lines or not branches:
        sys.exit("coverage: no line or branch points of the shipped RTL")
    stale = sorted({e["where"] for e in exclusions.values() if not e["used"]})
    for where in stale:
        print(f"coverage: exclusion matches no coverage point ({where})")
    moved = moved_exclusions(exclusions, args.root)
    for message in moved:
        print(message)

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0, [], []])
    for (path, line), count in lines.items():
        row = per_file[path]
        row[1] += 1
        row[0] += count > 0
        if count == 0:
            row[4].append(line)
    for (path, line, _, kind), count in branches.items():
        row = per_file[path]
        row[3] += 1
        row[2] += count > 0
        if count == 0:
            row[5].append(f"{line}:{kind}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':<22} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    totals = [0, 0, 0, 0]
    for path in sorted(per_file):
        row = per_file[path]
        for i in range(4):
            totals[i] += row[i]
        print(
            f"{os.path.basename(path):<22} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):6.1f}"
            f" {row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):6.1f}"
        )
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(
        f"{'total':<22} {totals[0]:>6}/{totals[1]:<6} {line_pct:6.1f}"
        f" {totals[2]:>6}/{totals[3]:<6} {branch_pct:6.1f}"
    )

    if args.missed:
        with open(args.missed, "w") as out:
            for path in sorted(per_file):
                row = per_file[path]
                if row[4]:
                    out.write(f"{path} lines {ranges(row[4])}\n")
                if row[5]:
                    ordered = sorted(row[5], key=lambda b: int(b.split(":")[0]))
                    out.write(f"{path} branches {' '.join(ordered)}\n")
        print(f"missed lines and branches: {args.missed}")

    ok = line_pct >= args.min_line and branch_pct >= args.min_branch and not stale and not moved
    print(
        f"coverage: line {line_pct:.1f}% (target {args.min_line:.0f}%), "
        f"branch {branch_pct:.1f}% (target {args.min_branch:.0f}%): {'passed' if ok else 'FAILED'}"
    )
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
