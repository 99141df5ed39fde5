#!/usr/bin/env python3
import argparse
import collections
import glob
import gzip
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KEYWORDS = {"module", "assign", "input", "output", "inout", "wire", "reg"}
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
LIB_CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
LIB_AREA = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)")


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def bare(name):
    return name[1:] if name.startswith("\\") else name


# cell areas and families from the liberty files
def read_libs(paths):
    area = {}
    family = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        name = os.path.basename(path)
        match = re.match(r"asap7sc7p5t_([A-Z]+)_", name)
        group = match.group(1) if match else "MACRO"
        cell = None
        with opener(path, "rt") as lib:
            for line in lib:
                found = LIB_CELL.match(line)
                if found:
                    cell = found.group(1)
                    family[cell] = group
                    continue
                found = LIB_AREA.match(line)
                if found and cell and cell not in area:
                    area[cell] = float(found.group(1))
    if not area:
        fail("no cell areas in the liberty files")
    return area, family


def read_netlist(path):
    modules = {}
    current = None
    with open(path) as netlist:
        for line in netlist:
            if line.startswith("module "):
                current = bare(line.split()[1].split("(")[0])
                modules[current] = []
            elif line.startswith("endmodule"):
                current = None
            elif current is not None:
                found = INSTANCE.match(line)
                if found and found.group(1) not in KEYWORDS:
                    modules[current].append((bare(found.group(1)), bare(found.group(2))))
    return modules


def register(instance):
    name = re.sub(r"\$_.*$", "", instance)
    return re.sub(r"\[\d+\]", "", name)


class Tally:
    def __init__(self):
        self.cells = 0
        self.area = 0.0
        self.families = collections.Counter()
        self.registers = collections.Counter()
        self.children = collections.Counter()


def tally(module, modules, area, family, memo):
    if module in memo:
        return memo[module]
    total = Tally()
    for cell, instance in modules[module]:
        if cell in modules:
            child = tally(cell, modules, area, family, memo)
            total.cells += child.cells
            total.area += child.area
            total.families.update(child.families)
            total.registers.update({f"{instance}/{key}": value for key, value in child.registers.items()})
            total.children[instance] += child.cells
        elif cell in area:
            total.cells += 1
            total.area += area[cell]
            total.families[family[cell]] += 1
            if family[cell] == "SEQ":
                total.registers[register(instance)] += 1
        else:
            fail(f"cell {cell} of {module} is in no liberty file and no module")
    memo[module] = total
    return total


def cells(args):
    area, family = read_libs(args.libs)
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        fail(f"module {args.top} not in {args.netlist}")
    memo = {}
    top = tally(args.top, modules, area, family, memo)

    # units of the top, generate scopes folded into the unit they belong to
    units = collections.OrderedDict()
    for cell, instance in modules[args.top]:
        parts = instance.split(".")
        named = [index for index, part in enumerate(parts) if part.startswith("u_")]
        if cell in modules:
            key = ".".join(parts[:named[0] + 1]) if named else instance
        else:
            key = ".".join(parts[:named[0] + 1]) if named and named[0] < len(parts) - 1 else "(top-level cells)"
        label, unit = units.setdefault(key, (set(), Tally()))
        if cell in modules:
            child = tally(cell, modules, area, family, memo)
            label.add(cell.split("$")[0])
            unit.cells += child.cells
            unit.area += child.area
            unit.families.update(child.families)
            prefix = instance[len(key) + 1:] + "/" if instance != key else ""
            unit.registers.update({prefix + name: value for name, value in child.registers.items()})
            for name, value in child.children.items():
                unit.children[prefix + name] += value
        else:
            unit.cells += 1
            unit.area += area[cell]
            unit.families[family[cell]] += 1
            if family[cell] == "SEQ":
                unit.registers[register(instance[len(key) + 1:] if key in instance else instance)] += 1
    units = sorted(((key, "+".join(sorted(label)) or args.top, unit) for key, (label, unit) in units.items()),
                   key=lambda unit: -unit[2].cells)

    columns = ["SEQ", "AO", "OA", "SIMPLE", "INVBUF", "MACRO"]
    print(f"{args.top}: {top.cells} cells, area {top.area:.1f} um2, netlist {args.netlist}")
    print()
    print(f"{'instance':26} {'module':30} {'cells':>8} {'share':>6} {'area um2':>10} " +
          " ".join(f"{column:>7}" for column in columns))
    for instance, module, unit in units:
        share = 100.0 * unit.cells / top.cells
        print(f"{instance:26} {module[:30]:30} {unit.cells:8} {share:5.1f}% {unit.area:10.1f} " +
              " ".join(f"{unit.families[column]:7}" for column in columns))

    # the largest units in detail
    for instance, module, unit in units[:args.largest]:
        print()
        print(f"{instance} ({module}): {unit.cells} cells, {unit.families['SEQ']} sequential")
        for child, count in unit.children.most_common(8):
            print(f"  sub-instance {child:40} {count:8} cells")
        for name, count in unit.registers.most_common(args.registers):
            print(f"  flops {name:47} {count:8}")


# layout figures from the signoff logs
SIGNOFF = {
    "corner": re.compile(r"^corner (\w+) setup (\S+) hold (\S+)$"),
    "unrouted": re.compile(r"^unrouted nets (\S+)$"),
    "drc": re.compile(r"^router drc violations (\S+)$"),
}


def number(text, what, log):
    try:
        return float(text)
    except ValueError:
        fail(f"{log}: {what} is '{text}', not a number")


def layouts(args):
    children = child_modules(args.filelist, args.top)
    rows = []
    laid_out = {}
    unfinished = {}
    failed = False
    for build in args.builds:
        logs = os.path.join(build, "logs", "asap7")
        designs = args.designs or sorted(
            os.path.basename(os.path.dirname(os.path.dirname(path)))
            for path in glob.glob(os.path.join(logs, "*", "base", "2_1_floorplan.log")))
        for design in designs:
            row, met, finished = layout_row(args, build, logs, design)
            rows.append(row)
            if finished:
                laid_out.setdefault(design, []).append((build, met))
                failed |= not met
            else:
                unfinished.setdefault(design, build)
    if not rows:
        fail(f"no layout under {' '.join(args.builds)}")

    # an unfinished layout fails only if no folder holds a finished one of the same unit
    failed |= any(design not in laid_out for design in unfinished)

    header = ["design", "cells", "area um2"] + \
             [f"{corner} {check}" for corner in args.corners for check in ("setup", "hold")] + \
             ["unrouted", "drc", "min", "result"]
    widths = [max(len(row[index]) for row in rows + [header]) for index in range(len(header))]
    for row in [header] + rows:
        print("  ".join(field.rjust(width) if index else field.ljust(width)
                        for index, (field, width) in enumerate(zip(row, widths))))

    # every unit of the top needs a finished layout that meets every target
    print()
    print(f"units of {args.top}")
    width = max(len(unit) for unit in children)
    missing = False
    for child in children:
        if child in laid_out:
            status = "; ".join(f"{'met' if met else 'FAILED'} in {build}" for build, met in laid_out[child])
        elif child in unfinished:
            status = f"MISSING: unfinished layout in {unfinished[child]}"
            missing = True
        else:
            status = "MISSING: no layout"
            missing = True
        print(f"{child:{width}}  {status}")
    failed |= missing
    if failed and args.strict:
        sys.exit(2)


# direct children of the top, from its source as the file list gives it
def child_modules(filelist, top):
    base = os.path.dirname(os.path.dirname(os.path.abspath(filelist)))
    sources = {}
    with open(filelist) as listing:
        for line in listing:
            line = line.strip()
            if line.endswith((".sv", ".v")):
                path = os.path.join(base, line)
                with open(path) as source:
                    text = re.sub(r"/\*.*?\*/", " ", source.read(), flags=re.DOTALL)
                    text = re.sub(r"//[^\n]*", "", text)
                for name in re.findall(r"^\s*module\s+(\w+)", text, re.MULTILINE):
                    sources[name] = text
    if top not in sources:
        fail(f"module {top} is in no file of {filelist}")
    body = re.search(rf"^\s*module\s+{top}\b(.*?)^\s*endmodule", sources[top], re.DOTALL | re.MULTILINE)
    children = []
    for name in re.findall(r"^\s*(\w+)\b\s*(?:#\s*\(|\w+\s*\()", body.group(1), re.MULTILINE):
        if name in sources and name != top and name not in children:
            children.append(name)
    if not children:
        fail(f"no unit instance found in {top}")
    return children


def layout_row(args, build, logs, design):
    log = os.path.join(logs, design, "base", "7_signoff.log")
    if not os.path.isfile(log):
        steps = sorted(os.path.basename(path)[:-len(".log")].replace(".tmp", "")
                       for path in glob.glob(os.path.join(logs, design, "base", "[1-6]_*.log")))
        if not steps:
            fail(f"no step log of {design} under {logs}")
        return [design] + ["-"] * (5 + 2 * len(args.corners)) + [f"unfinished, last step {steps[-1]}"], False, False
    corners = {}
    unrouted = drc = None
    with open(log) as signoff:
        for line in signoff:
            line = line.strip()
            found = SIGNOFF["corner"].match(line)
            if found:
                corners[found.group(1)] = (number(found.group(2), "setup slack", log),
                                           number(found.group(3), "hold slack", log))
            found = SIGNOFF["unrouted"].match(line)
            if found:
                unrouted = int(number(found.group(1), "unrouted nets", log))
            found = SIGNOFF["drc"].match(line)
            if found:
                drc = int(number(found.group(1), "drc violations", log))
    for corner in args.corners:
        if corner not in corners:
            fail(f"{log}: no slack line for corner {corner}")
    if unrouted is None or drc is None:
        fail(f"{log}: no unrouted-net or drc line")

    # run time over every step log
    seconds = 0.0
    for step in glob.glob(os.path.join(logs, design, "base", "[1-6]_*.log")):
        if step.endswith(".tmp.log"):
            continue
        with open(step) as text:
            for found in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", text.read()):
                hours, minutes, secs = found.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)

    # cells after synthesis, the hierarchy total coming last
    stat = os.path.join(build, "reports", "asap7", design, "base", "synth_stat.txt")
    if not os.path.isfile(stat):
        fail(f"{stat} is missing")
    with open(stat) as text:
        counts = re.findall(r"^\s+(\d+)\s+\S+\s+cells$", text.read(), re.MULTILINE)
    if not counts:
        fail(f"{stat}: no cell count")

    # routed design area from the flow's final report
    report = os.path.join(logs, design, "base", "6_report.log")
    if not os.path.isfile(report):
        fail(f"{report} is missing")
    with open(report) as text:
        areas = re.findall(r"^Design area (\S+) um?\^2 (\S+)% utilization", text.read(), re.MULTILINE)
    if not areas:
        fail(f"{report}: no design area")
    area = number(areas[-1][0], "design area", report)

    slacks = [value for corner in args.corners for value in corners[corner]]
    met = min(slacks) >= 0 and unrouted == 0 and drc == 0
    row = [design, counts[-1], f"{area:.0f}"] + [f"{value:.1f}" for value in slacks] + \
          [str(unrouted), str(drc), f"{seconds / 60:.0f}", "met" if met else "FAILED"]
    return row, met, True


parser = argparse.ArgumentParser()
commands = parser.add_subparsers(dest="command", required=True)
command = commands.add_parser("cells")
command.add_argument("--top", default="ewh_l1d")
command.add_argument("--largest", type=int, default=3)
command.add_argument("--registers", type=int, default=12)
command.add_argument("netlist")
command.add_argument("libs", nargs="+")
command.set_defaults(run=cells)
command = commands.add_parser("layouts")
command.add_argument("--corners", nargs="+", default=["WC", "BC"])
command.add_argument("--strict", action="store_true")
command.add_argument("--designs", nargs="+")
command.add_argument("--top", default="ewh_l1d")
command.add_argument("--filelist", default=os.path.join(ROOT, "rtl", "ewh_l1d.f"))
command.add_argument("builds", nargs="+")
command.set_defaults(run=layouts)
args = parser.parse_args()
args.run(args)
