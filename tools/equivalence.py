#!/usr/bin/env python3
import argparse
import json
import re
import subprocess
import sys
import time
from pathlib import Path

# findings of a reference after which an x of the RTL may take any value
X_FINDINGS = ("x", "undriven", "full_case", "parallel_case")

CELL = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "reg", "endmodule"}
CLOCK_PORT = re.compile(r"\bcreate_clock\b.*\[get_ports\s+\{?([\w\[\]]+)\}?\s*\]")
MODULE = re.compile(r"^module\s+([\w$]+)")
BOX_NOTE = re.compile(r"^//\s*([\w$]+):\s*(\w+)\s*#\((.*)\)\s*$")


class CheckError(Exception):
    pass


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def below(folder, path):
    """Path of an input relative to the working folder, which must hold it one level down."""
    full = (folder / path).resolve()
    if full != (folder / path).absolute():
        raise CheckError(f"{path}: the path runs through a symbolic link")
    relative = full.relative_to(folder)
    if len(relative.parts) < 2:
        raise CheckError(f"{path}: inputs must lie in a folder below {folder}")
    if not full.exists():
        raise CheckError(f"{path}: missing")
    return str(relative)


def read_clocks(path):
    clocks = []
    for line in path.read_text().splitlines():
        if line.lstrip().startswith("#") or "create_clock" not in line:
            continue
        # a virtual clock has no port and no register of the design
        if "get_ports" not in line and "[" not in line:
            continue
        match = CLOCK_PORT.search(line)
        if not match:
            raise CheckError(f"{path}: cannot read the clock port of '{line.strip()}'")
        clocks.append(match.group(1))
    if not clocks:
        raise CheckError(f"{path}: no clock")
    return clocks


def read_findings(path):
    kinds = {}
    for line in path.read_text().splitlines():
        words = line.split(None, 1)
        if words:
            kinds.setdefault(words[0], []).append(words[1] if len(words) > 1 else "")
    if "stop" in kinds:
        raise CheckError(f"{path.name}: the reference was not written: {kinds['stop'][0]}")
    return kinds


def golden_x(path, label):
    kinds = read_findings(path)
    open_values = [kind for kind in X_FINDINGS if kind in kinds]
    for kind in open_values:
        print(f"equivalence: {label}: the RTL leaves values open ({kind}: {'; '.join(kinds[kind])})")
    return "dont_care" if open_values else "free"


def count_cells(lines, ignored):
    """Instances in a netlist, and how many of them the job leaves out."""
    patterns = [re.compile(pattern.replace("*", ".*") + "$") for pattern in ignored]
    total = 0
    left_out = 0
    for line in lines:
        match = CELL.match(line)
        if not match or match.group(1) in KEYWORDS:
            continue
        total += 1
        if any(pattern.match(match.group(1)) for pattern in patterns):
            left_out += 1
    return total, left_out


def split_modules(path):
    modules = {}
    name = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                modules[name] = []
            if name is not None:
                modules[name].append(line)
            if line.startswith("endmodule"):
                name = None
    return modules


def read_boxes(path):
    """Black boxes of a reference, each with its module and the parameters that made it."""
    boxes = {}
    for line in path.read_text().splitlines():
        note = BOX_NOTE.match(line)
        if note:
            box, module, text = note.groups()
            parameters = []
            for item in re.findall(r"\.\w+\([^)]*\)", text):
                match = re.fullmatch(r"\.(\w+)\((?:\d+)'[sS]?([hdbo])([0-9a-fA-F_]+)\)", item)
                if not match:
                    raise CheckError(f"{path.name}: cannot read the parameter {item} of {box}")
                base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
                parameters.append(f"{match.group(1)}={int(match.group(3).replace('_', ''), base)}")
            boxes[box] = (module, parameters)
            continue
        match = MODULE.match(line)
        if match and match.group(1) not in boxes:
            boxes[match.group(1)] = (match.group(1), [])
    return boxes


def rtl_settings(args, folder, x_rule, hints):
    """Job lines of a check against a reference of the RTL."""
    lines = ["mode: replace", f"golden_x: {x_rule}", "coarse_cells: true"]
    if hints:
        lines.append(f"hints: {quoted([below(folder, hints)])}")
    if args.reset:
        resets = ", ".join(f"{port}: {value}" for port, value in
                           (item.split("=", 1) for item in args.reset))
        lines.append(f"reset: {{{resets}}}")
        lines.append(f"reset_cycles: {args.reset_cycles}")
    return lines


def run_job(args, folder, name, golden, candidate, tops, boxes, settings):
    lines = [
        "input_paths:",
        f"  - {quoted([below(folder, golden)] + ([below(folder, boxes)] if boxes else []))}",
        f"  - {quoted([below(folder, candidate)] + ([below(folder, boxes)] if boxes else []))}",
        f"verilog_design1_top: '{tops[0]}'",
        f"verilog_design2_top: '{tops[1]}'",
        f"liberty_files: {quoted(args.lib)}",
        *settings,
        f"clock: {quoted(read_clocks(Path(args.sdc)))}",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.budget}",
        f"report_json: {name}.report.json",
        f"log_file: {name}.log",
    ]
    if args.budget_rss:
        lines.append(f"budget_rss_gb: {args.budget_rss}")
    if args.ignore:
        lines.append(f"ignored_cells: {quoted(args.ignore)}")
    job = folder / f"{name}.yaml"
    job.write_text("\n".join(lines) + "\n")
    report = folder / f"{name}.report.json"
    report.unlink(missing_ok=True)

    # the tool keeps its own budget, so this limit only stops a run that hangs past it
    limit = args.budget + 600
    start = time.monotonic()
    with open(folder / f"{name}.out", "w") as output:
        try:
            status = subprocess.run(
                ["eqcheck", "--config", job.name],
                cwd=folder,
                stdout=output,
                stderr=subprocess.STDOUT,
                timeout=limit,
            ).returncode
        except subprocess.TimeoutExpired:
            print(f"equivalence: {name}: no end within {limit} s")
            return False
    seconds = time.monotonic() - start

    if not report.is_file():
        print(f"equivalence: {name}: {report.name} is missing (exit {status})")
        return False
    result = json.loads(report.read_text())
    compared = result.get("comparison", {}).get("compare_points_compared", "no")
    memory = result.get("resources", {}).get("peak_rss_mb", "?")
    paired = result.get("registers", {}).get("paired")
    print(f"equivalence: {name}: {result.get('verdict', 'no verdict')}, exit {status}, "
          f"{seconds:.0f} s, {compared} compare points, peak {memory} MB"
          + (f", {paired} registers paired" if paired is not None else ""))
    for key in ("claim", "why"):
        if result.get(key):
            print(f"equivalence: {name}: {key}: {result[key]}")
    if status != 0 or result.get("exit_code") != 0:
        for reason in result.get("reasons", [])[:8]:
            print(f"equivalence: {name}: {reason.get('code')}: {reason.get('detail')}")
        print(f"equivalence: {name}: not proved (exit {status}; 2 is no answer)")
        return False
    return True


def write_reference(args, folder, top, parameters, blackboxes, output):
    command = ["gatesyn", "ref", "--top", top, "--threads", str(args.threads)]
    command += [f"-G{parameter}" for parameter in parameters]
    command += [f"-I{directory}" for directory in args.include]
    for lib in args.lib:
        command += ["--lib", lib]
    if blackboxes:
        command.append("--boxes-by-parameters")
        for box in blackboxes:
            command += ["--blackbox", box]
    reference = folder / output
    command += ["-o", str(reference), "--findings", f"{reference}.findings"] + args.rtl
    with open(f"{reference}.log", "w") as log:
        if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            raise CheckError(f"{output}: the reference was not written, see {output}.log")
    return output


def register_by_register(folder, name):
    """A pass of a gate-level check counts only if every register was paired."""
    result = json.loads((folder / f"{name}.report.json").read_text())
    registers = result.get("registers") or {}
    strictness = result.get("mode", {}).get("strictness")
    if strictness != "strict" or registers.get("unpaired") != [0, 0]:
        print(f"equivalence: {name}: not register by register ({strictness}, unpaired "
              f"{registers.get('unpaired')})")
        return False
    return True


def check_flat(args, folder):
    netlist = folder / args.netlist
    with open(netlist) as lines:
        cells, left_out = count_cells(lines, args.ignore)
    print(f"equivalence: {args.name}: {args.netlist} holds {cells} cells, {left_out} of them left out")
    x_rule = golden_x(folder / f"{args.ref}.findings", args.name)
    tops = (args.top, args.top)
    if not args.synthesized:
        return run_job(args, folder, args.name, args.ref, args.netlist, tops, f"{args.ref}.boxes",
                       rtl_settings(args, folder, x_rule, args.stages))

    # a layout's netlist against the synthesized netlist, register by register, and that netlist
    # against the RTL with the stages of its own run
    with open(folder / args.synthesized) as lines:
        cells, _ = count_cells(lines, args.ignore)
    print(f"equivalence: {args.name}: {args.synthesized} holds {cells} cells")
    gates = f"{args.name}.gates"
    if not run_job(args, folder, gates, args.synthesized, args.netlist, tops, None,
                   ["registers: paired"]) or not register_by_register(folder, gates):
        print(f"equivalence: {args.name}: the check against the RTL was not started")
        return False
    if not run_job(args, folder, f"{args.name}.rtl", args.ref, args.synthesized, tops,
                   f"{args.ref}.boxes", rtl_settings(args, folder, x_rule, args.stages)):
        return False
    print(f"equivalence: {args.name}: proved in two steps, {args.netlist} equal to "
          f"{args.synthesized} and that equal to the RTL")
    return True


def instances(lines, types):
    found = {}
    for line in lines:
        match = CELL.match(line)
        if match and match.group(1) in types:
            found[match.group(2)] = match.group(1)
    return found


def pair_units(boxes, modules, top, reference_top):
    """Netlist module of each box, paired by the instance that holds both in the top."""
    by_box = instances(reference_top, boxes)
    by_module = instances(modules[top], modules)
    if set(by_box) != set(by_module):
        raise CheckError(f"units of the reference ({' '.join(sorted(by_box))}) and of the netlist "
                         f"({' '.join(sorted(by_module))}) differ")
    pairs = {}
    for instance, box in by_box.items():
        module = by_module[instance]
        if pairs.setdefault(box, module) != module:
            raise CheckError(f"{box} stands for both {pairs[box]} and {module} in the netlist")
    if len(set(pairs.values())) != len(pairs):
        raise CheckError("a module of the netlist stands for several units of the reference")
    return pairs


def check_units(args, folder):
    inputs = Path(args.netlist).parent
    top_ref = write_reference(args, folder, args.top, args.parameter, args.unit,
                              str(inputs / "top.ref.v"))
    boxes = read_boxes(folder / f"{top_ref}.boxes")
    modules = split_modules(folder / args.netlist)
    if args.top not in modules:
        raise CheckError(f"{args.netlist}: no module {args.top}")
    reference_top = split_modules(folder / top_ref).get(args.top, [])
    pairs = pair_units(boxes, modules, args.top, reference_top)

    jobs = []
    for box, (module, parameters) in sorted(boxes.items()):
        unit = pairs[box]
        netlist = inputs / f"{box}.v"
        (folder / netlist).write_text("".join(modules[unit]))
        reference = write_reference(args, folder, module, parameters, [],
                                    str(inputs / f"{box}.ref.v"))
        label = " ".join([module] + parameters) + f", netlist module {unit}"
        jobs.append((box, label, modules[unit], reference, netlist, (module, unit), None))

    # the top keeps the units as black boxes, named as in the reference
    renamed = {unit: box for box, unit in pairs.items()}
    top_lines = []
    for line in modules[args.top]:
        match = CELL.match(line)
        if match and match.group(1) in renamed:
            line = line.replace(match.group(1), renamed[match.group(1)], 1)
        top_lines.append(line)
    netlist = inputs / f"{args.top}.v"
    (folder / netlist).write_text("".join(top_lines))
    jobs.append((args.top, f"{args.top} with its units as black boxes", top_lines, top_ref,
                 netlist, (args.top, args.top), f"{top_ref}.boxes"))

    failed = []
    for name, label, lines, reference, netlist, tops, box_file in jobs:
        cells, left_out = count_cells(lines, args.ignore)
        print(f"equivalence: {name} ({label}): {cells} cells")
        x_rule = golden_x(folder / f"{reference}.findings", name)
        if not run_job(args, folder, f"{args.name}.{name}", reference, netlist, tops, box_file,
                       rtl_settings(args, folder, x_rule, None)):
            failed.append(name)
    if failed:
        print(f"equivalence: {args.name}: not proved: {' '.join(failed)}")
        return False
    print(f"equivalence: {args.name}: {len(jobs)} of {len(jobs)} proved")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--name", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--ignore", action="append", default=[])
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--budget", type=int, required=True)
    parser.add_argument("--budget-rss", type=int)
    flat = parser.add_argument_group("a flat netlist against a written reference")
    flat.add_argument("--ref")
    flat.add_argument("--stages")
    flat.add_argument("--synthesized",
                      help="the synthesized netlist that a layout started from, proved against "
                      "the RTL in place of the layout's netlist")
    flat.add_argument("--reset", action="append", default=[],
                      help="NAME=VALUE, an input that resets the design while it holds VALUE")
    flat.add_argument("--reset-cycles", type=int, default=2,
                      help="clock ticks for which a named reset is held")
    units = parser.add_argument_group("a netlist that keeps its units, unit by unit")
    units.add_argument("--unit", action="append", default=[])
    units.add_argument("--parameter", action="append", default=[])
    units.add_argument("--include", action="append", default=[])
    units.add_argument("rtl", nargs="*")
    args = parser.parse_args()

    folder = Path(args.dir).absolute()
    try:
        if folder.resolve() != folder:
            raise CheckError(f"{folder}: the path runs through a symbolic link")
        if args.unit:
            passed = check_units(args, folder)
        elif args.ref:
            passed = check_flat(args, folder)
        else:
            raise CheckError("give --ref for a flat netlist or --unit for its units")
    except (CheckError, OSError, ValueError) as error:
        print(f"equivalence: {error}")
        passed = False
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
