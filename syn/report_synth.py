#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import sys

REPO = pathlib.Path(__file__).resolve().parent.parent

parser = argparse.ArgumentParser(description="Cells, flops and timing of ORFS synthesis runs.")
parser.add_argument("work", nargs="?", default="build/synth", help="SYNTH_WORK of the run")
parser.add_argument("--rtl", default=str(REPO / "rtl"), help="RTL tree used to classify registers")
parser.add_argument("--top-groups", type=int, default=25, help="rows of largest flop groups")
parser.add_argument("--unit", help="list the flop groups of this unit only")
parser.add_argument("--brief", action="store_true", help="print the design summary only")
args = parser.parse_args()

work = pathlib.Path(args.work)
rtl = pathlib.Path(args.rtl)

SEQUENTIAL = re.compile(r"^(DFF|SDF|DHL|DLL|ICG|ASYNC_DFF)")
GATE = re.compile(r"^(ICG)")
MACRO = re.compile(r"^fake\w+?_(\d+)x(\d+)$")
GENERATE = re.compile(r"^g_\w+(\[\d+\])?$")

# Groups a unit's cells fall into. The first matching rule wins, and an array not named here
# counts as a table or queue (per-port and per-bank register sets included).
GROUP_RULES = [
    ("sorter", re.compile(r"^fl_cmp_sorter$"), None),
    ("prefetch", re.compile(r"^fl_egr_reader$"), re.compile(r"\.stage_\w+$")),
    ("prefetch", re.compile(r"^fl_fifo$"), re.compile(r"\.u_free\.u_prefetch\.\w+$")),
]
GROUPS = ("arrays", "prefetch", "sorter", "other flops")


def table(header, rows, right=()):
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    lines = []
    for row in [header] + rows:
        cells = [str(field).rjust(width) if index in right else str(field).ljust(width)
                 for index, (field, width) in enumerate(zip(row, widths))]
        lines.append("  ".join(cells).rstrip())
    print("\n".join(lines))


def number(value):
    return "{:,}".format(value) if isinstance(value, int) else value


def split_path(name):
    # Dots inside brackets belong to the index, never to the hierarchy.
    parts, depth, current = [], 0, ""
    for char in name:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        if char == "." and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    parts.append(current)
    return parts


def unit_of(path, top):
    parts = split_path(path)
    if top != "fl_tte":
        return top.removeprefix("fl_")
    for part in parts[1:]:
        if part.startswith("u_"):
            return part.removeprefix("u_")
    return "top"


# MODULE STATISTICS
def read_stat(stat_file):
    modules = {}
    name = None
    for line in stat_file.read_text(errors="replace").splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            if name == "design hierarchy":
                break
            modules[name] = {"cells": 0, "seq": 0, "bits": 0, "macros": 0, "macro_bits": 0,
                             "area": 0.0, "seq_area": 0.0}
            continue
        if name is None:
            continue
        entry = modules[name]
        cell = re.match(r"^\s+(\d+)\s+\S+\s+(\w+)$", line)
        if cell and cell.group(2) not in ("cells", "submodules", "wires", "ports", "memories",
                                           "processes"):
            count, kind = int(cell.group(1)), cell.group(2)
            entry["cells"] += count
            if SEQUENTIAL.match(kind):
                entry["seq"] += count
                if not GATE.match(kind):
                    entry["bits"] += count
            macro = MACRO.match(kind)
            if macro:
                entry["macros"] += count
                entry["macro_bits"] += count * int(macro.group(1)) * int(macro.group(2))
        area = re.match(r"^\s+Chip area for (?:top )?module '\\?(.+)': ([\d.]+)", line)
        if area:
            entry["area"] = float(area.group(2))
        seq_area = re.match(r"^\s+of which used for sequential elements: ([\d.]+)", line)
        if seq_area:
            entry["seq_area"] = float(seq_area.group(1))
    return modules


def module_path(name):
    kind, _, path = name.partition("$")
    return kind, path or kind


# RTL INSTANCES AND COMPARATORS
def read_rtlil(rtlil_file):
    instances = {}
    compare = collections.defaultdict(lambda: [0, 0, 0, 0])
    name = None
    lines = iter(rtlil_file.read_text(errors="replace").splitlines())
    for line in lines:
        if line.startswith("module "):
            name = line.split()[1].lstrip("\\")
            if "$" in name or name.startswith("fl_"):
                kind, path = module_path(name)
                instances[path] = kind
            continue
        cell = re.match(r"^  cell \$(eq|ne|lt|le|gt|ge|eqx|nex) ", line)
        if not cell or name is None:
            continue
        width, constant = 0, False
        for body in lines:
            if body.strip() == "end":
                break
            param = re.match(r"^\s+parameter \\[AB]_WIDTH (\d+)", body)
            if param:
                width = max(width, int(param.group(1)))
            if re.match(r"^\s+connect \\[AB] \d+'[01xz]+$", body):
                constant = True
        # Compares against constants are mostly decoders and unrolled loop bounds.
        if constant:
            continue
        slot = 0 if cell.group(1) in ("eq", "ne", "eqx", "nex") else 2
        compare[name][slot] += 1
        compare[name][slot + 1] += width
    return instances, compare


# FLOP NAMES
def read_flops(netlist_file):
    flops = collections.defaultdict(collections.Counter)
    name = None
    with netlist_file.open(errors="replace") as netlist:
        for line in netlist:
            if line.startswith("module "):
                name = line.split()[1].split("(")[0].lstrip("\\")
                continue
            cell = re.match(r"^\s+(\w+) (\S+)\s*\($", line)
            if not cell or not SEQUENTIAL.match(cell.group(1)) or GATE.match(cell.group(1)):
                continue
            instance = cell.group(2).lstrip("\\")
            instance = re.sub(r"\$.*$", "", instance)
            # Only the last index is the bit, earlier ones are generate loops or arrays.
            instance = re.sub(r"\[\d+\]$", "", instance)
            flops[name][instance] += 1
    return flops


def resolve(path, instances):
    # The deepest RTL instance above a flattened register owns it.
    parts = split_path(path)
    for cut in range(len(parts) - 1, 0, -1):
        prefix = ".".join(parts[:cut])
        if prefix in instances:
            return prefix, instances[prefix], ".".join(parts[cut:])
    return parts[0], instances.get(parts[0], parts[0]), ".".join(parts[1:])


# RTL DECLARATIONS
declarations = {}


def declared_shape(kind, register):
    if kind not in declarations:
        shapes = {}
        for source in rtl.rglob(kind + ".sv"):
            for line in source.read_text(errors="replace").splitlines():
                line = re.sub(r"//.*", "", line)
                match = re.match(r"^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?"
                                 r"((?:\w+::)?\w+)\s*((?:\[[^\]]*\]\s*)*)"
                                 r"(\w+)\s*((?:\[[^\]]*\]\s*)*)\s*(?:[;,=)]|$)", line)
                if not match or match.group(1) in ("assign", "return", "if", "else", "end"):
                    continue
                packed = re.findall(r"\[[^\]]*\]", match.group(2))
                unpacked = re.findall(r"\[[^\]]*\]", match.group(4))
                scalar = match.group(1) in ("logic", "bit", "reg", "wire")
                array = bool(unpacked) or len(packed) >= (2 if scalar else 1)
                shapes[match.group(3)] = (array, "".join(packed) + " " + match.group(3)
                                          + "".join(unpacked))
        declarations[kind] = shapes
    leaf = [part for part in split_path(register) if not GENERATE.match(part)]
    return declarations[kind].get(leaf[-1] if leaf else register, (False, "?"))


def group_of(kind, path, array):
    for group, module_rule, path_rule in GROUP_RULES:
        if module_rule.match(kind) and (path_rule is None or path_rule.search(path)):
            return group
    return "arrays" if array else "other flops"


# DESIGN SUMMARY
summary = []
runs = []
for design in sorted(work.glob("reports/*/foula_*/base")):
    name = design.parent.name.removeprefix("foula_")
    stat_file = design / "synth_stat.txt"
    timing_file = design / "1_Post_synthesis.rpt"
    if not stat_file.exists():
        continue
    runs.append((name, design))

    stat = stat_file.read_text(errors="replace")
    # A hierarchical netlist ends with a summary over all modules, so the last count is the total
    cells = re.findall(r"^\s*(\d+)\s+\S+\s+cells$", stat, re.M)
    total = stat[stat.rfind(" cells\n"):]
    area = re.search(r"Chip area for (?:top )?module .*: ([\d.]+)", total)
    macros = sum(int(count) for count in re.findall(r"^\s*(\d+)\s+\S+\s+fake\w+$", total, re.M))

    # WORST SETUP PATH
    slack, corner, start, end = "-", "-", "-", "-"
    # A timing report older than the netlist belongs to an earlier run
    if timing_file.exists() and timing_file.stat().st_mtime >= stat_file.stat().st_mtime:
        timing = timing_file.read_text(errors="replace")
        worst = re.search(r"worst slack max (\S+)", timing)
        section = timing.split("report_checks -path_delay max", 1)[-1]
        path_start = re.search(r"Startpoint: (\S+)", section)
        path_end = re.search(r"Endpoint: (\S+)", section)
        path_corner = re.search(r"Corner: (\S+)", section)
        slack = worst.group(1) if worst else "-"
        start = path_start.group(1) if path_start else "-"
        end = path_end.group(1) if path_end else "-"
        corner = path_corner.group(1) if path_corner else "-"

    summary.append((name, cells[-1] if cells else "-", str(macros),
                    "%.0f" % float(area.group(1)) if area else "-", slack, corner, start, end))

if not summary:
    sys.exit("no synthesis statistics under %s" % work)

table(("design", "cells", "macros", "area um2", "slack ps", "corner", "worst path from", "to"),
      summary)
if args.brief:
    sys.exit(0)

missing = []
for name, design in runs:
    results = pathlib.Path(str(design).replace("/reports/", "/results/"))
    netlist_file = results / "1_2_yosys.v"
    rtlil_file = results / "1_1_yosys_canonicalize.rtlil"
    absent = [str(required) for required in (netlist_file, rtlil_file) if not required.exists()]
    if absent:
        missing += absent
        continue

    modules = read_stat(design / "synth_stat.txt")
    instances, compare = read_rtlil(rtlil_file)
    flops = read_flops(netlist_file)
    top = next((module for module in modules if "$" not in module), None)

    # PER UNIT AND SUBMODULE
    units = collections.defaultdict(collections.Counter)
    submodules = collections.defaultdict(collections.Counter)
    for module, entry in modules.items():
        kind, path = module_path(module)
        unit = unit_of(path, top)
        for key in ("cells", "seq", "bits", "macros", "macro_bits"):
            units[unit][key] += entry[key]
            submodules[(unit, kind)][key] += entry[key]
        for key in ("area", "seq_area"):
            units[unit][key] += entry[key]
            submodules[(unit, kind)][key] += entry[key]
        submodules[(unit, kind)]["count"] += 1

    # FLOP GROUPS
    registers = collections.Counter()
    copies = collections.defaultdict(set)
    flattened = collections.Counter()
    shapes = {}
    breakdown = collections.defaultdict(collections.Counter)
    for module, names in flops.items():
        _, path = module_path(module)
        for register, bits in names.items():
            owner, kind, leaf = resolve(path + "." + register, instances)
            unit = unit_of(owner, top)
            array, shape = declared_shape(kind, leaf)
            group = group_of(kind, owner + "." + leaf, array)
            # Generate indices merge so that one row covers every port or bank.
            owner_key = re.sub(r"\[\d+\]", "[*]", owner)
            leaf_key = re.sub(r"\[\d+\]", "[*]", leaf)
            registers[(unit, kind, owner_key, leaf_key)] += bits
            copies[(unit, kind, owner_key, leaf_key)].add((owner, leaf))
            shapes[(unit, kind, owner_key, leaf_key)] = (group, shape)
            breakdown[unit][group] += bits
            if module == top and top == "fl_tte":
                flattened[unit] += bits

    for module, entry in modules.items():
        kind, path = module_path(module)
        if kind == "fl_cmp_sorter":
            breakdown[unit_of(path, top)]["sorter cells"] += entry["cells"]
    for module, counts in compare.items():
        kind, path = module_path(module)
        unit = unit_of(path, top)
        breakdown[unit]["eq"] += counts[0]
        breakdown[unit]["eq bits"] += counts[1]
        breakdown[unit]["magnitude"] += counts[2]
        breakdown[unit]["magnitude bits"] += counts[3]

    print()
    print("%s: cells per unit" % name)
    rows = []
    for unit in sorted(units, key=lambda key: -units[key]["area"]):
        entry = units[unit]
        rows.append((unit, number(entry["cells"]), number(entry["seq"]), number(entry["bits"]),
                     number(entry["cells"] - entry["seq"] - entry["macros"]),
                     number(entry["macros"]), number(entry["macro_bits"]),
                     "{:,.0f}".format(entry["area"]), "{:,.0f}".format(entry["seq_area"])))
    table(("unit", "cells", "flops", "flop bits", "comb cells", "macros", "macro bits", "area um2",
           "flop um2"), rows, right=range(1, 9))
    if flattened:
        # Small unit tops are flattened into the top module, which then holds their flops.
        print("top module flops by owning unit: "
              + ", ".join("%s %s" % (unit, number(bits)) for unit, bits in flattened.most_common()))

    print()
    print("%s: groups per unit (flop bits, sorter cells, RTL compares of two signals)" % name)
    rows = []
    for unit in sorted(units, key=lambda key: -units[key]["area"]):
        entry = breakdown[unit]
        rows.append((unit,) + tuple(number(entry[group]) for group in GROUPS)
                    + (number(entry["sorter cells"]),
                       "%s / %s" % (number(entry["eq"]), number(entry["eq bits"])),
                       "%s / %s" % (number(entry["magnitude"]), number(entry["magnitude bits"]))))
    table(("unit",) + GROUPS + ("sorter cells", "equal n / bits", "magnitude n / bits"),
          rows, right=range(1, 8))

    print()
    print("%s: cells per submodule (all instances)" % name)
    rows = []
    for (unit, kind), entry in sorted(submodules.items(),
                                      key=lambda item: (item[0][0], -item[1]["area"])):
        rows.append((unit, kind, entry["count"], number(entry["cells"]), number(entry["seq"]),
                     number(entry["bits"]), number(entry["cells"] - entry["seq"] - entry["macros"]),
                     number(entry["macros"]), "{:,.0f}".format(entry["area"])))
    table(("unit", "module", "inst", "cells", "flops", "flop bits", "comb cells", "macros",
           "area um2"), rows, right=range(2, 9))

    print()
    print("%s: flop bits per RTL module (flattened modules included)" % name)
    owners = collections.defaultdict(collections.Counter)
    owner_copies = collections.defaultdict(set)
    for key, bits in registers.items():
        unit, kind, owner, _ = key
        group, _ = shapes[key]
        owners[(unit, kind)][group] += bits
        owners[(unit, kind)]["all"] += bits
        owner_copies[(unit, kind)] |= {copy[0] for copy in copies[key]}
    rows = []
    for (unit, kind), entry in sorted(owners.items(),
                                      key=lambda item: (item[0][0], -item[1]["all"])):
        rows.append((unit, kind, len(owner_copies[(unit, kind)]), number(entry["all"]))
                    + tuple(number(entry[group]) for group in GROUPS))
    table(("unit", "module", "inst", "flop bits") + GROUPS, rows, right=range(2, 8))

    print()
    print("%s: largest flop groups" % name)
    rows = []
    chosen = [(key, bits) for key, bits in registers.most_common()
              if args.unit is None or key[0] == args.unit][:args.top_groups]
    for key, bits in chosen:
        unit, kind, owner, register = key
        group, shape = shapes[key]
        count = len(copies[key])
        rows.append((unit, kind, owner.split(".", 1)[-1] if "." in owner else owner, register,
                     count, number(bits // count), number(bits), group, shape.strip()))
    table(("unit", "module", "instance", "register", "copies", "bits each", "bits", "group",
           "declaration"), rows, right=(4, 5, 6))

if missing:
    sys.exit("missing: " + ", ".join(missing))
