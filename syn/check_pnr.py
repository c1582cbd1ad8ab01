#!/usr/bin/env python3
import json
import pathlib
import re
import sys

work = pathlib.Path(sys.argv[1])
units = sys.argv[2:]
sdc_text = (pathlib.Path(__file__).resolve().parent / "constraint.sdc").read_text()
clock_period = float(re.search(r"^set clk_period (\d+)", sdc_text, re.M).group(1))
elapsed_pattern = re.compile(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


def seconds(text):
    total = 0.0
    for field in text.split(":"):
        total = total * 60 + float(field)
    return total


def read_unit(unit):
    design = "foula_" + unit
    reports = work / "reports" / "asap7" / design / "base"
    logs = work / "logs" / "asap7" / design / "base"
    row = {"unit": unit}
    misses = []

    # SYNTHESIS CELLS
    stat_file = reports / "synth_stat.txt"
    counts = re.findall(r"^\s*(\d+)\s+\S+\s+cells$", stat_file.read_text(errors="replace"), re.M) \
        if stat_file.exists() else []
    row["cells"] = counts[-1] if counts else "-"
    if not counts:
        misses.append("no cell count in %s" % stat_file)

    # SLACK AND ROUTING
    signoff_file = reports / "6_signoff.rpt"
    signoff = signoff_file.read_text(errors="replace") if signoff_file.exists() else ""
    if not signoff:
        misses.append("missing %s" % signoff_file)
    for corner in ("WC", "BC"):
        found = re.search(r"^corner %s setup (\S+) hold (\S+)$" % corner, signoff, re.M)
        for check, index in (("setup", 1), ("hold", 2)):
            value = found.group(index) if found else None
            row["%s %s" % (check, corner)] = value or "-"
            if value is None:
                if signoff:
                    misses.append("no %s slack at %s" % (check, corner))
            elif not re.fullmatch(r"-?\d+(\.\d+)?", value):
                misses.append("%s slack at %s unreadable (%s)" % (check, corner, value))
            elif float(value) < 0:
                misses.append("negative %s slack at %s (%s ps)" % (check, corner, value))
            # STA reports a huge slack when it timed no path at all.
            elif float(value) >= clock_period:
                misses.append("no timed %s path at %s (%s ps)" % (check, corner, value))
    unrouted = re.search(r"^unrouted nets (\d+)$", signoff, re.M)
    row["unrouted"] = unrouted.group(1) if unrouted else "-"
    if unrouted is None and signoff:
        misses.append("no unrouted net count")
    elif unrouted and int(unrouted.group(1)) > 0:
        misses.append("%s unrouted nets" % unrouted.group(1))

    # ROUTER DRC
    route_metrics = logs / "5_2_route.json"
    drc = None
    if route_metrics.exists():
        drc = json.loads(route_metrics.read_text()).get("detailedroute__route__drc_errors")
    row["drc"] = "-" if drc is None else str(drc)
    if drc is None:
        misses.append("no router DRC count in %s" % route_metrics)
    elif int(drc) > 0:
        misses.append("%s router DRC violations" % drc)

    # RUN TIME AND MEMORY
    steps = [elapsed_pattern.search(path.read_text(errors="replace")) for path in sorted(logs.glob("*.log"))]
    steps = [step for step in steps if step]
    row["hours"] = "%.2f" % (sum(seconds(step.group(1)) for step in steps) / 3600) if steps else "-"
    row["peak GB"] = "%.1f" % (max(int(step.group(2)) for step in steps) / 2**20) if steps else "-"
    return row, misses


columns = ("unit", "cells", "setup WC", "hold WC", "setup BC", "hold BC", "unrouted", "drc",
           "hours", "peak GB")
rows = []
failed = False
for unit in units:
    row, misses = read_unit(unit)
    rows.append(row)
    for miss in misses:
        print("%s: %s" % (unit, miss))
    failed = failed or bool(misses)

widths = [max(len(str(row[column])) for row in rows + [dict(zip(columns, columns))]) for column in columns]
for row in [dict(zip(columns, columns))] + rows:
    print("  ".join(str(row[column]).ljust(width) for column, width in zip(columns, widths)).rstrip())

if failed or not units:
    sys.exit(1)
