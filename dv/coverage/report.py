#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

TARGET = 90.0
RTL_PREFIX = "rtl/"
COVER_DIR = "dv/coverage"
EXCLUSIONS = os.path.join(COVER_DIR, "exclusions.txt")
KNOWN_ISSUES = "doc/known_issues.rst"

POINT_DECL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.M)
RECORD = re.compile(r"^C '(.*)' (\d+)$")
HEADER = re.compile(r"^# SystemC::Coverage-3$")


# INPUTS
def expected_points():
    points = {}
    for path in sorted(glob.glob(os.path.join(COVER_DIR, "*.sv"))):
        with open(path) as handle:
            for name in POINT_DECL.findall(handle.read()):
                if name in points:
                    raise SystemExit("cover point %s declared twice (%s, %s)"
                                     % (name, points[name], path))
                points[name] = path
    return points


def known_misses():
    # Same row rule as dv/run_tests.py, applied to the first table only
    if not os.path.exists(KNOWN_ISSUES):
        return set()
    with open(KNOWN_ISSUES) as handle:
        text = handle.read()
    tables = text.split(".. list-table::")
    if len(tables) < 2:
        return set()
    return set(run_tests.KNOWN_ROW.findall(tables[1]))


def read_exclusions():
    rules = []
    if not os.path.exists(EXCLUSIONS):
        raise SystemExit("COVERAGE FAIL: %s not found" % EXCLUSIONS)
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.rstrip("\n").split("|")]
            if len(fields) != 3 or not all(fields):
                raise SystemExit("%s:%d: expected 'file | source text | reason'"
                                 % (EXCLUSIONS, number))
            rules.append({"file": fields[0], "text": fields[1], "reason": fields[2],
                          "where": "%s:%d" % (EXCLUSIONS, number), "points": 0})
    return rules


def test_files(dat_dir, suites, known):
    found, missing = [], []
    for suite, (listing, _) in run_tests.SUITES.items():
        if suites and suite not in suites:
            continue
        if not os.path.exists(listing):
            missing.append((suite + "/*", "test list %s not found" % listing))
            continue
        for name, _ in run_tests.read_tests(listing):
            test_id = suite + "/" + name
            path = os.path.join(dat_dir, suite, name + ".dat")
            if os.path.exists(path) and os.path.getsize(path) > 0:
                found.append(path)
            else:
                missing.append((test_id, "known failure" if test_id in known else "missing"))
    return found, missing


# MERGE
def merge(files, out_dir):
    merged = os.path.join(out_dir, "merged.dat")
    listing = os.path.join(out_dir, "inputs.txt")
    with open(listing, "w") as handle:
        handle.write("\n".join(files) + "\n")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out_dir, "annotate"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)
    return merged


def parse(merged):
    records, bad = [], []
    with open(merged, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if HEADER.match(line):
                continue
            match = RECORD.match(line)
            if not match:
                bad.append("%s:%d: %s" % (merged, number, line[:120]))
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if not all(key in fields for key in ("f", "l", "t")):
                bad.append("%s:%d: %s" % (merged, number, line[:120]))
                continue
            fields["count"] = int(match.group(2))
            fields["f"] = os.path.relpath(fields["f"]) if os.path.isabs(fields["f"]) else fields["f"]
            records.append(fields)
    return records, bad


# FIGURES
def source_line(cache, path, number):
    if path not in cache:
        try:
            with open(path, errors="replace") as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            cache[path] = None
    lines = cache[path]
    if lines is None or number < 1 or number > len(lines):
        return None
    return lines[number - 1].strip()


def block_end(lines, start):
    # A rule on a function, task or `ifndef line covers the whole block
    words = lines[start].split()
    closer = {"function": "endfunction", "task": "endtask", "`ifndef": "`endif"}.get(
        words[0] if words else "")
    if not closer:
        return start
    depth = 0
    for index in range(start, len(lines)):
        words = lines[index].split()
        first = words[0] if words else ""
        if first in ("`ifdef", "`ifndef"):
            depth += 1
        if first.startswith(closer):
            depth -= 1
            if closer != "`endif" or depth == 0:
                return index
    return len(lines) - 1


def rule_spans(cache, rules):
    spans = {}
    for rule in rules:
        source_line(cache, rule["file"], 1)
        lines = [line.strip() for line in (cache.get(rule["file"]) or [])]
        for index, line in enumerate(lines):
            if rule["text"] in line:
                last = block_end(lines, index)
                spans.setdefault(rule["file"], []).append((rule, index + 1, last + 1))
    return spans


def rtl_points(records, rules):
    # A point is one source location, hit when any instance in any test reached it
    points = {}
    for record in records:
        if not record["f"].startswith(RTL_PREFIX) or record["t"] not in ("line", "branch"):
            continue
        key = (record["f"], int(record["l"]), record.get("n", ""), record["t"],
               record.get("o", ""))
        points[key] = points.get(key, 0) + record["count"]

    cache = {}
    spans = rule_spans(cache, rules)
    kept, excluded, lost = {}, {}, []
    for key, count in points.items():
        path, number = key[0], key[1]
        if source_line(cache, path, number) is None:
            lost.append("%s:%d" % (path, number))
            continue
        rule = next((rule for rule, first, last in spans.get(path, [])
                     if first <= number <= last), None)
        if rule:
            rule["points"] += 1
            excluded[key] = (count, rule)
        else:
            kept[key] = count
    return kept, excluded, lost


def is_branch(key):
    return key[3] == "branch" or key[4] == "case"


def tally(points, keep):
    per_file = {}
    for key, count in points.items():
        if not keep(key):
            continue
        hit, total = per_file.get(key[0], (0, 0))
        per_file[key[0]] = (hit + (count > 0), total + 1)
    return per_file


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# REPORT
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", default="build/coverage/tests")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--suite", action="append")
    parser.add_argument("--list-missed", type=int, default=40)
    opts = parser.parse_args()

    os.makedirs(opts.out, exist_ok=True)
    known = known_misses()
    failures = []

    files, missing = test_files(opts.dat, opts.suite, known)
    for test_id, why in missing:
        print("COVERAGE FILE %-40s %s" % (test_id, why))
        if why != "known failure":
            failures.append("no coverage file for " + test_id)
    if not files:
        print("COVERAGE FAIL: no coverage files under %s" % opts.dat)
        return 1
    print("merging %d coverage files from %s" % (len(files), opts.dat))

    merged = merge(files, opts.out)
    records, bad = parse(merged)
    for line in bad:
        print("UNPARSED " + line)
    if bad:
        failures.append("%d unparsed lines in the merged coverage file" % len(bad))

    # LINES AND BRANCHES
    rules = read_exclusions()
    points, excluded, lost = rtl_points(records, rules)
    for where in lost:
        failures.append("coverage point at %s has no source line" % where)
    lines = tally(points, lambda key: key[3] == "line")
    branches = tally(points, is_branch)
    if not lines:
        failures.append("no RTL line points found; were the binaries built with coverage?")

    print()
    print("%-40s %17s %17s" % ("file", "lines", "branches"))
    totals = [0, 0, 0, 0]
    for path in sorted(set(lines) | set(branches)):
        line_hit, line_total = lines.get(path, (0, 0))
        branch_hit, branch_total = branches.get(path, (0, 0))
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        print("%-40s %5d/%5d %5.1f %% %5d/%5d %5.1f %%" % (
            path, line_hit, line_total, percent(line_hit, line_total),
            branch_hit, branch_total, percent(branch_hit, branch_total)))
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print("%-40s %5d/%5d %5.1f %% %5d/%5d %5.1f %%" % (
        "total", totals[0], totals[1], line_pct, totals[2], totals[3], branch_pct))

    # EXCLUSIONS
    print()
    print("%d points excluded by %d rules in %s" % (len(excluded), len(rules), EXCLUSIONS))
    for rule in rules:
        print("  %4d  %s | %s | %s" % (rule["points"], rule["file"], rule["text"], rule["reason"]))
        if rule["points"] == 0:
            failures.append("exclusion %s matches no coverage point" % rule["where"])

    missed = sorted(key for key, count in points.items() if count == 0)
    print()
    print("unhit RTL points (%d, first %d; all in %s)" % (
        len(missed), min(len(missed), opts.list_missed), os.path.join(opts.out, "annotate")))
    for key in missed[:opts.list_missed]:
        print("  %s:%d %s %s" % (key[0], key[1], key[3], key[4]))

    # COVER POINTS
    expected = expected_points()
    hits = {}
    for record in records:
        if record["t"] == "user" and record.get("o") in expected:
            hits[record["o"]] = hits.get(record["o"], 0) + record["count"]
    print()
    print("cover points")
    point_misses = []
    for name in sorted(expected):
        if name not in hits:
            state = "NOT FOUND"
        elif hits[name] == 0:
            state = "MISSED"
        else:
            state = "hit %d" % hits[name]
        if not state.startswith("hit"):
            if "coverage/" + name in known:
                state += " (known issue)"
            else:
                point_misses.append(name)
        print("  %-36s %s" % (name, state))
    if point_misses:
        failures.append("%d cover points missed or not found: %s"
                        % (len(point_misses), " ".join(point_misses)))

    # TARGETS
    for figure, value in (("line", line_pct), ("branch", branch_pct)):
        if value < TARGET:
            if "coverage/" + figure in known:
                print("%s coverage %.1f %% is under %.0f %% (known issue)" % (figure, value, TARGET))
            else:
                failures.append("%s coverage %.1f %% is under %.0f %%" % (figure, value, TARGET))

    print()
    print("lines %.1f %%, branches %.1f %%, cover points %d of %d hit" % (
        line_pct, branch_pct, sum(1 for name in expected if hits.get(name, 0) > 0), len(expected)))
    for failure in failures:
        print("COVERAGE FAIL: " + failure)
    if not failures:
        print("COVERAGE PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
