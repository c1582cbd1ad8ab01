#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
ASSIGN = re.compile(r"^\s*assign\s+(\S+)\s*=\s*(.+);\s*$")
FLOP = re.compile(r"^\s*always\s*@\(posedge\s+(\w+)\)\s*$")
NONBLOCKING = re.compile(r"^\s*(\w+)\s*<=\s*(.+);\s*$")
PORT_DECL = re.compile(r"^\s*(input|output)\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;")
INSTANCE = re.compile(r"^  (\\\S+ |[A-Za-z_][\w$]*)\s+(\\\S+ |[A-Za-z_][\w$]*)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")


class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.exprs = {}
        self.clock = None
        self.state = None
        self.next_state = None
        self.supported = True


def substitute(expr, values):
    return IDENT.sub(lambda m: values.get(m.group(0), m.group(0)), expr)


# CELL FUNCTIONS
def read_cells(path):
    cells = {}
    cell = None
    pending_clock = None
    for line in Path(path).read_text().splitlines():
        head = re.match(r"^module\s+(\w+)", line)
        if head:
            cell = Cell(head.group(1))
            pending_clock = None
            continue
        if cell is None:
            continue
        if line.startswith("endmodule"):
            finish_cell(cell)
            cells[cell.name] = cell
            cell = None
            continue
        port = PORT_DECL.match(line)
        if port:
            (cell.inputs if port.group(1) == "input" else cell.outputs).append(port.group(2))
            continue
        assign = ASSIGN.match(line)
        if assign:
            cell.exprs[assign.group(1)] = assign.group(2)
            continue
        flop = FLOP.match(line)
        if flop:
            pending_clock = flop.group(1)
            continue
        update = NONBLOCKING.match(line)
        if update and pending_clock and cell.state is None:
            cell.clock = pending_clock
            cell.state = update.group(1)
            cell.next_state = update.group(2)
            pending_clock = None
            continue
        if "always" in line or "<=" in line or re.search(r"\bif\b", line):
            cell.supported = False
    return cells


def finish_cell(cell):
    # Fold internal wires into the output and next-state expressions.
    def expand(expr, depth=0):
        if depth > 32:
            raise ValueError(f"{cell.name}: loop in cell function")
        return IDENT.sub(
            lambda m: "(" + expand(cell.exprs[m.group(0)], depth + 1) + ")"
            if m.group(0) in cell.exprs and m.group(0) not in cell.outputs
            else m.group(0),
            expr,
        )

    if not cell.supported:
        return
    if cell.state is not None and cell.clock not in cell.inputs:
        cell.supported = False
        return
    for output in cell.outputs:
        if output not in cell.exprs:
            cell.supported = False
            return
    cell.exprs = {name: expand(cell.exprs[name]) for name in cell.outputs}
    if cell.state is not None:
        cell.next_state = expand(cell.next_state)


def module_file_name(name):
    if name.startswith("\\"):
        name = name[1:].strip()
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


# NETLIST
class Module:
    def __init__(self, name, header):
        self.name = name
        self.header = header
        self.decls = []
        self.body = []
        self.flops = {}
        self.state_count = 0


def write_module(module, out_dir, flop_width):
    lines = module.header + module.decls
    for chunk in range(0, module.state_count, flop_width):
        width = min(flop_width, module.state_count - chunk)
        if flop_width == 1:
            lines.append(f"  reg flop_q{chunk};")
        else:
            lines.append(f"  reg [{width - 1}:0] flop_q{chunk // flop_width};")
    lines += module.body
    for clock, updates in module.flops.items():
        lines.append(f"  always @(posedge {clock}) begin")
        lines += updates
        lines.append("  end")
    lines.append("endmodule")
    (out_dir / (module.name + ".v")).write_text("\n".join(lines) + "\n")


def convert(netlist, cells, out_dir, flop_width):
    module_names = {}
    with open(netlist) as source:
        for line in source:
            head = re.match(r"^module\s+(\\\S+ |\w+)", line)
            if head:
                module_names[head.group(1)] = module_file_name(head.group(1))

    stats = {"modules": 0, "cells": 0, "flops": 0}
    module = None
    in_header = False
    instance = None
    with open(netlist) as source:
        for raw in source:
            line = raw.rstrip("\n")
            stripped = line.strip()
            if stripped.startswith("(*"):
                continue

            # Module header and end
            head = re.match(r"^module\s+(\\\S+ |\w+)(.*)$", line)
            if head:
                name = module_names[head.group(1)]
                module = Module(name, ["module " + name + head.group(2)])
                in_header = not head.group(2).rstrip().endswith(");")
                continue
            if module is None:
                continue
            if in_header:
                module.header.append(line)
                in_header = not stripped.endswith(");")
                continue
            if stripped == "endmodule":
                write_module(module, out_dir, flop_width)
                stats["modules"] += 1
                module = None
                continue

            # Instances, collected until their closing line
            if instance is not None:
                if stripped == ");":
                    emit_instance(module, instance, cells, module_names, flop_width, stats)
                    instance = None
                    continue
                pin = PIN.match(line)
                if not pin:
                    raise ValueError(f"{module.name}: cannot read pin line: {line}")
                instance["pins"].append((pin.group(1), pin.group(2)))
                continue
            match = INSTANCE.match(line)
            if match:
                instance = {"type": match.group(1), "name": match.group(2), "pins": []}
                continue
            if stripped.startswith(("input", "output", "wire", "reg", "inout")):
                module.decls.append(line)
                continue
            if stripped.startswith("assign") or stripped == "":
                module.body.append(line)
                continue
            raise ValueError(f"{module.name}: cannot read line: {line}")
    return stats


def emit_instance(module, instance, cells, module_names, flop_width, stats):
    cell_type = instance["type"]
    cell = cells.get(cell_type)
    if cell is not None and not cell.supported:
        raise ValueError(f"{module.name}: no plain function for cell {cell_type}")
    if cell is None:
        # Submodules and macros
        type_name = module_names.get(cell_type, cell_type)
        module.body.append(f"  {type_name} {instance['name']} (")
        pins = [f"    .{pin}({value})" for pin, value in instance["pins"]]
        module.body.append(",\n".join(pins))
        module.body.append("  );")
        return

    stats["cells"] += 1
    values = {pin: "(" + value + ")" for pin, value in instance["pins"]}
    missing = [pin for pin in cell.inputs if pin not in values]
    if missing:
        raise ValueError(f"{module.name}: {instance['name']} leaves {missing} open")
    if cell.state is not None:
        if flop_width == 1:
            state = f"flop_q{module.state_count}"
        else:
            chunk, bit = divmod(module.state_count, flop_width)
            state = f"flop_q{chunk}[{bit}]"
        module.state_count += 1
        stats["flops"] += 1
        values[cell.state] = state
        clock = values[cell.clock][1:-1]
        next_state = substitute(cell.next_state, values)
        module.flops.setdefault(clock, []).append(f"    {state} <= {next_state};")
    for output in cell.outputs:
        target = values.get(output, "()")[1:-1]
        if target.strip():
            module.body.append(f"  assign {target} = {substitute(cell.exprs[output], values)};")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cells", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--flop-width", type=int, default=1,
                        help="pack the flops of a module into registers this wide")
    args = parser.parse_args()

    cells = read_cells(args.cells)
    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    for old in out_dir.glob("*.v"):
        old.unlink()
    stats = convert(args.netlist, cells, out_dir, args.flop_width)

    print(f"{stats['modules']} modules, {stats['cells']} cells as assignments, "
          f"{stats['flops']} of them flops")
    if stats["modules"] == 0 or not (out_dir / "fl_tte.v").exists():
        print("no fl_tte module in the netlist", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
