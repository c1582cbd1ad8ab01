#!/usr/bin/env python3
import pathlib
import re
import sys

work = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/synth")
rows = []

for design in sorted(work.glob("reports/*/foula_*/base")):
    name = design.parent.name.removeprefix("foula_")
    stat_file = design / "synth_stat.txt"
    timing_file = design / "1_Post_synthesis.rpt"
    if not stat_file.exists():
        continue

    # CELLS AND MACROS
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

    rows.append((name, cells[-1] if cells else "-", str(macros),
                 "%.0f" % float(area.group(1)) if area else "-", slack, corner, start, end))

header = ("design", "cells", "macros", "area um2", "slack ps", "corner", "worst path from", "to")
widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
for row in [header] + rows:
    print("  ".join(field.ljust(width) for field, width in zip(row, widths)).rstrip())
