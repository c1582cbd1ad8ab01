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
DROPPED_STATUS = ("line gone", "build error")
PASS_MARK = re.compile(r"^TEST PASS\b", re.M)
ERROR_MARK = re.compile(r"%Error|%Fatal|Assertion failed|TEST FAIL", re.M)
VSIM_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
              "--x-assign", "unique", "--x-initial", "unique", "-O2",
              "-CFLAGS", "-O2 -std=c++17", "-Irtl", "-Idv/tb", "-Idv/model"]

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


# COPY AND BUILD
def make_copy(root, work):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(root, folder), os.path.join(work, folder),
                        ignore=shutil.ignore_patterns("__pycache__", "mutants.tsv"))


def apply_change(work, row):
    path = os.path.join(work, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line moved by edits elsewhere in the file is still the same line when its text is unique.
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def build_command(suite, work, build_jobs):
    mdir = os.path.join(work, "obj")
    flags = VSIM_FLAGS + ["--build-jobs", str(build_jobs), "--Mdir", mdir]
    if suite in UNIT_BENCHES:
        # The unit alone builds in a fraction of the time of the whole design.
        sources = (["rtl/fl_pkg.sv"] + sorted(glob.glob(os.path.join(work, "rtl/common/*.sv")))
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
    return ["verilator"] + flags + ["--top-module", "tb_top", "-o", "Vtb_top",
                                    "-f", "rtl/fl_tte.f"] + top_sv + c_files


def binary_of(suite, work):
    return os.path.join(work, "obj", "Vtb_top" if suite == "top" else "Vtb_" + suite)


# RUN
def run_test(suite, work, name, args, seed, limit):
    command = [os.path.abspath(binary_of(suite, work)), "+test=" + name, "+seed=%d" % seed,
               "+verilator+seed+%d" % seed, "+verilator+rand+reset+2"] + args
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
    with open(os.path.join(work, "test.log"), "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    return verdict, time.time() - start


def build(suite, work, build_jobs):
    with open(os.path.join(work, "build.log"), "w") as log:
        proc = subprocess.run(build_command(suite, work, build_jobs), cwd=work, stdout=log,
                              stderr=subprocess.STDOUT)
    return proc.returncode == 0 and os.path.exists(binary_of(suite, work))


def build_and_run(root, work, row, args, opts, limit):
    suite, name = row["test"].split("/", 1)
    make_copy(root, work)
    if not apply_change(work, row):
        return "line gone", 0.0
    if not build(suite, work, opts.build_jobs):
        return "build error", 0.0
    verdict, seconds = run_test(suite, work, name, args, opts.seed, limit)
    if not opts.keep:
        shutil.rmtree(os.path.join(work, "obj"), ignore_errors=True)
    return verdict, seconds


def say(text):
    with print_lock:
        print(text, flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", help="units whose rows are run, all when empty")
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--only", help="comma-separated mutant ids")
    parser.add_argument("--jobs", type=int, default=2, help="mutants built and run at once")
    parser.add_argument("--build-jobs", type=int, default=3)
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

    # BASELINE
    # Every named test must pass on the unchanged tree, and its run time sets
    # the wall-clock limit of the mutants that use it.
    tests = sorted({tuple(r["test"].split("/", 1)) for r in selected})
    baseline = {}
    for suite in sorted({s for s, _ in tests}):
        work = os.path.join(build_dir, "baseline", suite)
        make_copy(root, work)
        built = build(suite, work, opts.build_jobs * opts.jobs)
        for test_suite, name in tests:
            if test_suite != suite:
                continue
            args = test_args(root, suite, name) if os.path.exists(
                os.path.join(root, TEST_LISTS[suite])) else None
            if not built:
                baseline[(suite, name)] = ("build error", 0.0, args)
            elif args is None:
                baseline[(suite, name)] = ("not in test list", 0.0, args)
            else:
                verdict, seconds = run_test(suite, work, name, args, opts.seed, opts.timeout)
                shutil.copy(os.path.join(work, "test.log"),
                            os.path.join(work, name + ".log"))
                baseline[(suite, name)] = (verdict, seconds, args)
            say("baseline %-28s %s  %.1f s" % (suite + "/" + name, baseline[(suite, name)][0],
                                                baseline[(suite, name)][1]))

    # MUTANTS
    def one(row):
        suite, name = row["test"].split("/", 1)
        verdict, seconds, args = baseline[(suite, name)]
        if verdict != "pass":
            return row, "no baseline", 0.0
        limit = min(opts.timeout, max(120, int(5 * seconds)))
        result, seconds = build_and_run(root, os.path.join(build_dir, row["id"]), row, args,
                                        opts, limit)
        outcome = {"fail": "killed", "pass": "survived"}.get(result, result)
        return row, outcome, seconds

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for future in concurrent.futures.as_completed([pool.submit(one, r) for r in selected]):
            row, outcome, seconds = future.result()
            results[row["id"]] = outcome
            note = ""
            if outcome == "survived" and row["status"].startswith(KEPT_STATUS):
                note = "  (" + row["status"] + ")"
            say("%-4s %-8s %-30s %-26s %-12s %6.1f s%s" % (
                row["id"], row["unit"], "%s:%s" % (os.path.basename(row["file"]), row["line"]),
                row["test"], outcome, seconds, note))

    # SUMMARY
    killed = sum(1 for o in results.values() if o == "killed")
    survived = [r for r in selected if results[r["id"]] == "survived"]
    open_survivors = [r for r in survived if not r["status"].startswith(KEPT_STATUS)]
    errors = [r for r in selected if results[r["id"]] not in ("killed", "survived")]
    for row in open_survivors:
        print("survivor: %s %s:%s" % (row["id"], row["file"], row["line"]))
    for row in errors:
        print("error: %s %s" % (row["id"], results[row["id"]]))

    if opts.record:
        for row in selected:
            outcome = results[row["id"]]
            if outcome == "survived" and row["status"].startswith(KEPT_STATUS):
                continue
            if outcome in ("killed", "survived", "build error", "line gone"):
                row["status"] = outcome
        write_table(table, head, rows)

    print("%d passed, %d failed" % (killed, len(survived)))
    return 1 if open_survivors or errors else 0


if __name__ == "__main__":
    sys.exit(main())
