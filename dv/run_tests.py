#!/usr/bin/env python3
"""Build and run the self-checking tests listed in dv/tests/tests.list.

builds.list:  <build> <top module> <file list> [extra verilator arguments...]
tests.list:   <test> <build> <cycle-watchdog seconds of wall time> [plusargs...]
known_issues.list: tests that fail today; each is also in the README's known-issues list.

A test passes when its simulation exits 0, prints "PASS <test>" and prints no FAIL line,
no %Error and no assertion failure. Known failures run and are reported, but do not make the
run fail. The last line is "N passed, N failed".
"""
import concurrent.futures as cf
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "tests")
VFLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
          "--x-initial", "unique", "--x-assign", "unique", "-O2", "-CFLAGS", "-O1",
          "-Irtl/pkg", "lint/verilator.vlt"]


def read_list(name):
    path = os.path.join(ROOT, "dv", "tests", name)
    rows = []
    with open(path) as f:
        for line in f:
            line = line.split("#", 1)[0].split()
            if line:
                rows.append(line)
    return rows


def build(row):
    name, top, flist, extra = row[0], row[1], row[2], row[3:]
    out = os.path.join(BUILD, name)
    cmd = ["verilator"] + VFLAGS + ["--build-jobs", "2"] + extra + [
        "-f", flist, "--top-module", top, "--Mdir", out, "-o", "sim"]
    log = os.path.join(BUILD, name + ".build.log")
    with open(log, "w") as f:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT)
    return name, rc, log


def run(row, jobs_ok):
    name, bld, tmo, plus = row[0], row[1], int(row[2]), row[3:]
    if bld not in jobs_ok:
        return name, False, "build %s failed" % bld
    cmd = [os.path.join(BUILD, bld, "sim"), "+test=" + name] + plus
    try:
        p = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=tmo)
    except subprocess.TimeoutExpired:
        return name, False, "wall-clock time-out after %d s" % tmo
    out = p.stdout + p.stderr
    with open(os.path.join(BUILD, name + ".log"), "w") as f:
        f.write(out)
    bad = re.search(r"^(FAIL|%Error|.*Assertion failed|.*failed assertion)", out, re.M)
    good = re.search(r"^PASS %s\b" % re.escape(name), out, re.M)
    if p.returncode == 0 and good and not bad:
        return name, True, ""
    why = bad.group(0) if bad else ("exit %d" % p.returncode if p.returncode else "no PASS line")
    return name, False, why.strip()[:200]


def main():
    os.makedirs(BUILD, exist_ok=True)
    only = sys.argv[1:]
    builds = read_list("builds.list")
    tests = [t for t in read_list("tests.list") if not only or t[0] in only or t[1] in only]
    known = {r[0] for r in read_list("known_issues.list")}
    need = {t[1] for t in tests}
    # FA_TEST_JOBS limits the parallel builds and rows (default: one per CPU).
    jobs = max(1, int(os.environ.get("FA_TEST_JOBS", "0")) or os.cpu_count() or 1)
    ok = set()
    with cf.ThreadPoolExecutor(jobs) as ex:
        # The top-level builds take longest to compile: start them first.
        todo = sorted([b for b in builds if b[0] in need], key=lambda b: b[2] != "dv/tb/tb.f")
        for name, rc, log in ex.map(build, todo):
            print("build %-28s %s" % (name, "ok" if rc == 0 else "FAILED, see " + log))
            if rc == 0:
                ok.add(name)
    passed = failed = kfail = 0
    with cf.ThreadPoolExecutor(jobs) as ex:
        # Longest rows (by their wall-clock limit) first, so that they do not end the run alone.
        order = sorted(tests, key=lambda t: -int(t[2]))
        for name, good, why in ex.map(lambda t: run(t, ok), order):
            if good:
                passed += 1
                note = " (listed as a known issue: now passes)" if name in known else ""
                print("pass  %s%s" % (name, note))
            elif name in known:
                kfail += 1
                print("known %s: %s" % (name, why))
            else:
                failed += 1
                print("FAIL  %s: %s" % (name, why))
    print("known issues that failed as listed: %d" % kfail)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
