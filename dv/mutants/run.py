#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]
UNIT_BENCHES = ("bufmgr", "compress", "protocol")
# Other units a unit bench instantiates
BENCH_EXTRA_LISTS = {"protocol": ["rtl/clock/clock.f"]}
TEST_LISTS = {
    "bufmgr": "dv/unit/bufmgr/tests.txt",
    "compress": "dv/unit/compress/tests.txt",
    "protocol": "dv/unit/protocol/tests.txt",
    "top": "dv/tb/tests.txt",
}
MAX_WAIVED = 2
KEPT_STATUS = ("waived:", "equivalent:")
# A row that its own test misses may name a second test of the same suite that kills it.
CAUGHT = "caught by "
DROPPED_STATUS = ("line gone", "build error")
PASS_MARK = re.compile(r"^TEST PASS\b", re.M)
ERROR_MARK = re.compile(r"%Error|%Fatal|Assertion failed|TEST FAIL", re.M)
VSIM_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
              "--x-assign", "unique", "--x-initial", "unique", "-O2",
              "-Irtl", "-Idv/tb", "-Idv/model"]

# SHARED BUILDS
# Every row of a suite goes into one copy, each line holding its old and new
# text behind a select on fl_mutant_pkg::active, which +mutant=<number> sets.
# With +mutant=0 the copy behaves as the unchanged tree.
SELECT_PKG = "dv/mutants/fl_mutant_pkg.sv"
SELECT = "(fl_mutant_pkg::active == %d)"
LEXEME = re.compile(r"\s+|\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]"
                    r"|[A-Za-z_$][\w$]*(::[A-Za-z_$][\w$]*)*|\d[\d_]*"
                    r"|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|.")

print_lock = threading.Lock()


# TABLE
def read_table(path):
    head, rows = [], []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t"):
                head.append(line)
            elif line.strip():
                rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return head, rows


def write_table(path, head, rows):
    with open(path, "w") as handle:
        handle.writelines(head)
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def test_args(root, suite, name):
    with open(os.path.join(root, TEST_LISTS[suite])) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields and fields[0] == name:
                return fields[1:]
    return None


def number_of(row):
    return int(row["id"].lstrip("M"))


def tests_of(row):
    named = [tuple(row["test"].split("/", 1))]
    if row["status"].startswith(CAUGHT):
        named.append(tuple(row["status"][len(CAUGHT):].split("/", 1)))
    return named


# COPY AND CHANGE
def make_copy(root, work):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(root, folder), os.path.join(work, folder),
                        ignore=shutil.ignore_patterns("__pycache__", "mutants.tsv"))


def find_line(lines, row):
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    # A line moved by edits elsewhere in the file is still the same line when its text is unique.
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


# The smallest expression of the old line that holds the change becomes a
# select between its new and old text. A change that no single expression
# holds returns None and gets a build of its own.
def selected_line(old, new, number):
    old_spans = [m.span() for m in LEXEME.finditer(old) if not m.group().isspace()]
    new_spans = [m.span() for m in LEXEME.finditer(new) if not m.group().isspace()]
    old_tokens = [old[s:e] for s, e in old_spans]
    new_tokens = [new[s:e] for s, e in new_spans]
    shorter = min(len(old_tokens), len(new_tokens))
    head = 0
    while head < shorter and old_tokens[head] == new_tokens[head]:
        head += 1
    tail = 0
    while tail < shorter - head and old_tokens[-1 - tail] == new_tokens[-1 - tail]:
        tail += 1
    if head == len(old_tokens) == len(new_tokens):
        return None
    low, high = head, len(old_tokens) - tail

    # Innermost parentheses or braces around the change
    stack, groups = [], []
    for i, token in enumerate(old_tokens):
        if token in "({":
            stack.append(i)
        elif token in ")}":
            if not stack:
                return None
            groups.append((stack.pop(), i))
    around = [g for g in groups if g[0] < low and high <= g[1]]
    if around:
        opening, closing = max(around)
        depth, items, first = 0, [], opening + 1
        for i in range(opening + 1, closing):
            token = old_tokens[i]
            if token in "([{":
                depth += 1
            elif token in ")]}":
                depth -= 1
            elif token == "," and depth == 0:
                items.append((first, i))
                first = i + 1
        items.append((first, closing))
        inside = [item for item in items if item[0] <= low and high <= item[1]]
        if not inside:
            return None
        start, end = inside[0]
    else:
        # Right side of an assignment or return
        depth, start = 0, None
        for i, token in enumerate(old_tokens):
            if token in "([{":
                depth += 1
            elif token in ")]}":
                depth -= 1
            elif depth == 0 and token in ("=", "<=", "return"):
                start = i + 1
                break
        if start is None or start > low:
            return None
        end = len(old_tokens)
        while end > start and old_tokens[end - 1] in (";", ","):
            end -= 1
        if high > end:
            return None
    if end <= start:
        return None

    shift = len(new_tokens) - len(old_tokens)
    old_from, old_to = old_spans[start][0], old_spans[end - 1][1]
    new_from, new_to = new_spans[start][0], new_spans[end - 1 + shift][1]
    prefix, suffix = old[:old_from], old[old_to:]
    new_part = new[new_from:new_to]
    if prefix + new_part + suffix != new:
        return None
    return prefix + "(%s ? (%s) : (%s))" % (SELECT % number, new_part,
                                             old[old_from:old_to]) + suffix


def change_lines(work, rows, text_of):
    changed = []
    for path in sorted({r["file"] for r in rows}):
        full = os.path.join(work, path)
        if not os.path.exists(full):
            continue
        with open(full) as handle:
            lines = handle.read().split("\n")
        for row in [r for r in rows if r["file"] == path]:
            index = find_line(lines, row)
            if index is None:
                continue
            text = text_of(row)
            if text is None:
                continue
            indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
            lines[index] = indent + text
            changed.append(row)
        with open(full, "w") as handle:
            handle.write("\n".join(lines))
    return changed


def line_present(root, row):
    full = os.path.join(root, row["file"])
    if not os.path.exists(full):
        return False
    with open(full) as handle:
        return find_line(handle.read().split("\n"), row) is not None


# BUILD
def build_command(suite, work, opts):
    mdir = os.path.join(work, "obj")
    # Verilator puts its own OPT_FAST after CFLAGS, so the level is given to make.
    flags = VSIM_FLAGS + ["-CFLAGS", "-std=c++17", "-MAKEFLAGS",
                          "OPT_FAST=-O%s OPT_GLOBAL=-O%s OPT_SLOW=-O0" % (opts.opt, opts.opt),
                          "--build-jobs", str(opts.build_jobs), "--Mdir", mdir]
    if suite in UNIT_BENCHES:
        # The unit alone builds in a fraction of the time of the whole design.
        sources = ([SELECT_PKG, "rtl/fl_pkg.sv"]
                   + sorted(glob.glob(os.path.join(work, "rtl/common/*.sv")))
                   + ["-f", "rtl/%s/%s.f" % (suite, suite)]
                   + [arg for extra in BENCH_EXTRA_LISTS.get(suite, []) for arg in ("-f", extra)]
                   + sorted(glob.glob(os.path.join(work, "dv/unit/%s/*.sv" % suite)))
                   + sorted(glob.glob(os.path.join(work, "dv/unit/%s/*.c" % suite)))
                   + sorted(glob.glob(os.path.join(work, "dv/unit/%s/*.cpp" % suite))))
        sources = [os.path.relpath(s, work) if os.path.isabs(s) else s for s in sources]
        return ["verilator"] + flags + ["--top-module", "tb_" + suite, "-o", "Vtb_" + suite,
                                        "-Idv/unit/" + suite] + sources
    top_sv = ["-f", "dv/tb/tb_top.f"]
    c_files = sorted(os.path.relpath(s, work) for s in
                     glob.glob(os.path.join(work, "dv/model/*.c"))
                     + glob.glob(os.path.join(work, "dv/tb/*.c")))
    return ["verilator"] + flags + ["--top-module", "tb_top", "-o", "Vtb_top", SELECT_PKG,
                                    "-f", "rtl/fl_tte.f"] + top_sv + c_files


def binary_of(suite, work):
    return os.path.join(work, "obj", "Vtb_top" if suite == "top" else "Vtb_" + suite)


def build(suite, work, opts):
    start = time.time()
    with open(os.path.join(work, "build.log"), "w") as log:
        proc = subprocess.run(build_command(suite, work, opts), cwd=work, stdout=log,
                              stderr=subprocess.STDOUT)
    return proc.returncode == 0 and os.path.exists(binary_of(suite, work)), time.time() - start


# RUN
def run_test(suite, work, name, args, seed, limit, number, log):
    command = [os.path.abspath(binary_of(suite, work)), "+test=" + name, "+seed=%d" % seed,
               "+verilator+seed+%d" % seed, "+verilator+rand+reset+2",
               "+mutant=%d" % number] + args
    start = time.time()
    try:
        proc = subprocess.run(command, cwd=work, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=limit, text=True, errors="replace")
        output = proc.stdout
        passed = (proc.returncode == 0 and PASS_MARK.search(output)
                  and not ERROR_MARK.search(output))
        verdict = "pass" if passed else "fail"
    except subprocess.TimeoutExpired as exc:
        output = exc.stdout.decode(errors="replace") if exc.stdout else ""
        verdict = "timeout"
    os.makedirs(os.path.dirname(log), exist_ok=True)
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    return verdict, time.time() - start


def say(text):
    with print_lock:
        print(text, flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", help="units whose rows are run, all when empty")
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--only", help="comma-separated mutant ids")
    parser.add_argument("--jobs", type=int, default=2, help="builds or tests at once")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--opt", default="1", help="C++ optimization level of the mutant builds")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per test, s")
    parser.add_argument("--record", action="store_true", help="write results to the status column")
    parser.add_argument("--keep", action="store_true", help="keep the Verilator objects")
    opts = parser.parse_args()

    root = os.path.abspath(opts.root)
    build_dir = os.path.abspath(opts.build)
    table = os.path.join(root, TABLE)
    head, rows = read_table(table)
    # Rows whose line is gone or that no longer build have left the table.
    selected = [r for r in rows if (not opts.units or r["unit"] in opts.units)
                and (not opts.only or r["id"] in opts.only.split(","))
                and not r["status"].startswith(DROPPED_STATUS)]
    waived = [r for r in rows if r["status"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print("%d rows are waived, at most %d are allowed" % (len(waived), MAX_WAIVED))
        return 1
    if not selected:
        print("no mutants selected")
        return 1

    results = {}
    seconds_of = {}
    for row in selected:
        if not line_present(root, row):
            results[row["id"]] = "line gone"
    live = [r for r in selected if r["id"] not in results]
    suites = sorted({r["test"].split("/", 1)[0] for r in live})

    # SHARED COPIES
    # A row whose change is not a single expression, or a suite whose shared
    # copy does not build, falls back to a copy and build of its own.
    def prepare(suite):
        work = os.path.join(build_dir, suite)
        make_copy(root, work)
        rows_here = [r for r in live if r["test"].startswith(suite + "/")]
        shared = change_lines(work, rows_here, lambda r: selected_line(
            r["old"], r["new"], number_of(r)))
        built, seconds = build(suite, work, opts)
        say("build %-9s %2d rows shared  %s  %.0f s" % (
            suite, len(shared), "ok" if built else "failed", seconds))
        return suite, work, (shared if built else []), built

    copies = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for suite, work, shared, built in pool.map(prepare, suites):
            copies[suite] = (work, {r["id"] for r in shared}, built)

    # A suite without a usable shared build gets a plain one for its baseline.
    for suite in suites:
        work, shared, built = copies[suite]
        if not built:
            make_copy(root, work)
            built, seconds = build(suite, work, opts)
            say("build %-9s plain  %s  %.0f s" % (suite, "ok" if built else "failed", seconds))
            copies[suite] = (work, set(), built)

    # BASELINE
    # Every named test must pass with no mutant active, and its run time sets
    # the wall-clock limit of the mutants that use it.
    tests = sorted({t for r in live for t in tests_of(r)})
    baseline = {}

    def base(test):
        suite, name = test
        if suite not in copies:
            return test, ("other suite", 0.0, None)
        work, _, built = copies[suite]
        args = test_args(root, suite, name) if os.path.exists(
            os.path.join(root, TEST_LISTS[suite])) else None
        if not built:
            return test, ("build error", 0.0, args)
        if args is None:
            return test, ("not in test list", 0.0, args)
        verdict, seconds = run_test(suite, work, name, args, opts.seed, opts.timeout, 0,
                                    os.path.join(work, "logs", "baseline_%s.log" % name))
        return test, (verdict, seconds, args)

    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for test, outcome in pool.map(base, tests):
            baseline[test] = outcome
            say("baseline %-28s %s  %.1f s" % ("/".join(test), outcome[0], outcome[1]))

    # MUTANTS
    def one(row):
        named = tests_of(row)
        suite = named[0][0]
        if any(baseline[t][0] != "pass" for t in named) or any(t[0] != suite for t in named):
            return row, "no baseline", 0.0
        work, shared, _ = copies[suite]
        if row["id"] not in shared:
            work = os.path.join(build_dir, row["id"])
            make_copy(root, work)
            if not change_lines(work, [row], lambda r: r["new"]):
                return row, "line gone", 0.0
            built, _ = build(suite, work, opts)
            if not built:
                return row, "build error", 0.0
        outcome, total = "survived", 0.0
        for index, (_, name) in enumerate(named):
            _, seconds, args = baseline[(suite, name)]
            # A mutant can slow a test down to its cycle watchdog, so the limit is generous.
            limit = min(opts.timeout, max(300, int(10 * seconds)))
            log = os.path.join(work, "logs", "%s_%s.log" % (row["id"], name))
            result, seconds = run_test(suite, work, name, args, opts.seed, limit,
                                       number_of(row), log)
            total += seconds
            if result != "pass":
                outcome = {"fail": "killed"}.get(result, result)
                if index and result == "fail":
                    outcome = CAUGHT + suite + "/" + name
                break
        if work != copies[suite][0] and not opts.keep:
            shutil.rmtree(os.path.join(work, "obj"), ignore_errors=True)
        return row, outcome, total

    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for future in concurrent.futures.as_completed([pool.submit(one, r) for r in live]):
            row, outcome, seconds = future.result()
            results[row["id"]] = outcome
            seconds_of[row["id"]] = seconds

    for row in selected:
        outcome = results[row["id"]]
        note = ""
        if outcome == "survived" and row["status"].startswith(KEPT_STATUS):
            note = "  (" + row["status"] + ")"
        say("%-4s %-8s %-30s %-26s %-12s %6.1f s%s" % (
            row["id"], row["unit"], "%s:%s" % (os.path.basename(row["file"]), row["line"]),
            row["test"], outcome, seconds_of.get(row["id"], 0.0), note))

    # SUMMARY
    killed = sum(1 for o in results.values() if o == "killed" or o.startswith(CAUGHT))
    survived = [r for r in selected if results[r["id"]] == "survived"]
    open_survivors = [r for r in survived if not r["status"].startswith(KEPT_STATUS)]
    errors = [r for r in selected if results[r["id"]] not in ("killed", "survived")
              and not results[r["id"]].startswith(CAUGHT)]
    for row in open_survivors:
        print("survivor: %s %s:%s" % (row["id"], row["file"], row["line"]))
    for row in errors:
        print("error: %s %s" % (row["id"], results[row["id"]]))

    if opts.record:
        for row in selected:
            outcome = results[row["id"]]
            if outcome == "survived" and row["status"].startswith(KEPT_STATUS):
                continue
            if outcome in ("killed", "survived", "build error", "line gone") or outcome.startswith(
                    CAUGHT):
                row["status"] = outcome
        write_table(table, head, rows)

    print("%d killed, %d survived, %d not run" % (killed, len(survived), len(errors)))
    return 1 if open_survivors or errors else 0


if __name__ == "__main__":
    sys.exit(main())
