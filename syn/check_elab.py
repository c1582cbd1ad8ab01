#!/usr/bin/env python3
"""Fail on latches, combinational loops, undriven or multiply driven nets in the Yosys log."""
import re
import os
import sys

log_path = sys.argv[1]
out_dir = os.path.dirname(log_path)
text = open(log_path, errors="replace").read()
check = open(os.path.join(out_dir, "check.txt"), errors="replace").read()
latches = open(os.path.join(out_dir, "latches.txt"), errors="replace").read()

problems = []
if "Found and reported 0 problems" not in check:
    problems.append("check: " + "; ".join(line.strip() for line in check.splitlines()
                                           if "Warning" in line or "problem" in line)[:4000])
for line in latches.splitlines():
    if line.strip() and not line.startswith("\n"):
        if "$dlatch" in line or "$adlatch" in line or "$dlatchsr" in line or "/" in line:
            problems.append("latch: " + line.strip())
for pattern in (r"Latch inferred", r"logic loop", r"multiple conflicting drivers",
                r"is used but has no driver"):
    for match in re.finditer(r".*" + pattern + r".*", text):
        problems.append(match.group(0).strip())
if "End of script" not in text:
    problems.append("yosys did not finish the elaboration script")

if problems:
    print("elab: %d problems" % len(problems))
    for problem in problems[:200]:
        print("  " + problem)
    sys.exit(1)
print("elab: no latch, loop, undriven or multiply driven net")
