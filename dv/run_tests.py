#!/usr/bin/env python3
"""Run every listed simulation test and report one line per test."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

# Wall-clock limit per test in seconds; a test that reaches it has failed.
SUITE_TIMEOUT = {"cluster": 1500}

SUITES = {
    "bufmgr": ("dv/unit/bufmgr/tests.txt", "unit/bufmgr/Vtb_bufmgr"),
    "compress": ("dv/unit/compress/tests.txt", "unit/compress/Vtb_compress"),
    "protocol": ("dv/unit/protocol/tests.txt", "unit/protocol/Vtb_protocol"),
    "top": ("dv/tb/tests.txt", "top/Vtb_top"),
    "cluster": ("dv/cluster/tests.txt", "cluster/Vtb_cluster"),
}
PASS_MARK = re.compile(r"^TEST PASS\b", re.M)
ERROR_MARK = re.compile(r"%Error|%Fatal|Assertion failed|TEST FAIL", re.M)
KNOWN_ROW = re.compile(r"^\s*\*\s+-\s+``([\w./-]+)``", re.M)


def read_tests(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                fields = line.split()
                tests.append((fields[0], fields[1:]))
    return tests


def known_failures(path):
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return set(KNOWN_ROW.findall(handle.read()))


def run_one(build, suite, name, args, seed, timeout):
    binary = os.path.join(build, SUITES[suite][1])
    logdir = os.path.join(build, "logs", suite)
    os.makedirs(logdir, exist_ok=True)
    log = os.path.join(logdir, name + ".log")
    cmd = [binary, "+test=" + name, "+seed=%d" % seed, "+verilator+seed+%d" % seed,
           "+verilator+rand+reset+2"] + args
    start = time.time()
    if not os.path.exists(binary):
        verdict, note = False, "binary missing"
        out = ""
    else:
        try:
            proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  timeout=timeout, text=True, errors="replace")
            out = proc.stdout
            verdict = proc.returncode == 0 and PASS_MARK.search(out) and not ERROR_MARK.search(out)
            note = "exit %d" % proc.returncode
        except subprocess.TimeoutExpired as exc:
            out = exc.stdout.decode(errors="replace") if exc.stdout else ""
            verdict, note = False, "wall-clock time-out"
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n" + out)
    return suite + "/" + name, bool(verdict), note, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--suite", action="append")
    parser.add_argument("--only")
    opts = parser.parse_args()

    known = known_failures("doc/known_issues.rst")
    jobs = []
    for suite, (listing, _) in SUITES.items():
        if opts.suite and suite not in opts.suite:
            continue
        if not os.path.exists(listing):
            print("MISSING %s: test list not found" % listing)
            jobs.append((suite, "test-list-missing", []))
            continue
        for name, args in read_tests(listing):
            if opts.only and not re.search(opts.only, suite + "/" + name):
                continue
            jobs.append((suite, name, args))

    passed = failed = expected = 0
    unexpected = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = [pool.submit(run_one, opts.build, s, n, a, opts.seed,
                               SUITE_TIMEOUT.get(s, opts.timeout))
                   for s, n, a in jobs]
        for future in concurrent.futures.as_completed(futures):
            test_id, ok, note, secs, log = future.result()
            if ok:
                passed += 1
                tag = "PASS" if test_id not in known else "PASS (listed as known failure)"
            else:
                failed += 1
                if test_id in known:
                    expected += 1
                    tag = "FAIL (known issue)"
                else:
                    unexpected.append(test_id)
                    tag = "FAIL"
            print("%-8s %-45s %7.1f s  %s  %s" % (tag.split()[0], test_id, secs, note,
                                               tag[4:].strip() or log), flush=True)

    if not jobs:
        print("no tests found")
        return 1
    print("%d known failures, %d unexpected failures" % (expected, len(unexpected)))
    for test_id in sorted(unexpected):
        print("unexpected failure: " + test_id)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
