#!/usr/bin/env python3
"""Build and run the self-checking tests listed in dv/tests/tests.list.

builds.list:  <build> <top module> <file list> [extra verilator arguments...]
tests.list:   <test> <build> <time limit: CPU seconds> [plusargs...]
known_issues.list: tests that fail today; each is also in the README's known-issues list.
cpu_seconds.list:  expected CPU seconds of each build and row, used only to order the work.

A test passes when its simulation exits 0, prints "PASS <test>" and prints no FAIL line,
no %Error and no assertion failure. Known failures run and are reported, but do not make the
run fail. The last line is "N passed, N failed".

Scheduling: FA_TEST_JOBS CPU slots (default: the CPUs this process may run on). Builds and
rows share one GNU make jobserver, so a build's C++ compile widens onto slots that no row
needs; the rows of a build start as soon as that build is done. Ready work starts longest
first by expected CPU (a build counts with the longest of its rows). Every build and row
prints its CPU seconds (user + system of it and its children); the totals come at the end.
Verilator's C++ objects go through ccache (build/ccache) where ccache is installed, so the
runtime library compiles once per run; FA_CCACHE=0 turns that off.
"""
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "tests")
# Output splitting: --output-groups 0 keeps one object per generated file and
# --output-split-cfuncs cuts the design's huge evaluation functions, so that the C++ compile
# of a top-level build spreads over all slots and gcc never sees a 100,000-line function.
# The figures behind these choices are in doc/testplan.rst, "Simulation speed".
VFLAGS = ["--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
          "-Wno-style", "--x-initial", "unique", "--x-assign", "unique", "-O2",
          "-CFLAGS", "-O1", "--output-groups", "0", "--output-split", "20000",
          "--output-split-cfuncs", "5000", "-Irtl/pkg", "lint/verilator.vlt"]
DEFAULT_BUILD_CPU = {"dv/tb/tb.f": 1200.0}


def read_list(name):
    path = os.path.join(ROOT, "dv", "tests", name)
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as f:
        for line in f:
            line = line.split("#", 1)[0].split()
            if line:
                rows.append(line)
    return rows


class Jobserver:
    """A GNU make jobserver (named pipe) holding one token per CPU slot."""

    def __init__(self, slots):
        self.path = os.path.join(BUILD, "jobserver.%d.fifo" % os.getpid())
        if os.path.exists(self.path):
            os.unlink(self.path)
        os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR)
        os.write(self.fd, b"+" * slots)
        self.makeflags = "-j%d --jobserver-auth=fifo:%s" % (slots, self.path)

    def close(self):
        os.close(self.fd)
        os.unlink(self.path)

    def take(self):
        while True:
            try:
                return os.read(self.fd, 1)
            except InterruptedError:
                continue

    def give(self, token=b"+"):
        os.write(self.fd, token)


CHILDREN = set()  # process groups of running builds and rows, ended if the runner is stopped


def stop_children(signum, frame):
    for pgid in list(CHILDREN):
        try:
            os.killpg(pgid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


def run_child(cmd, log, env=None, timeout=None):
    """Runs cmd with output to log; returns (exit code or None on time-out, CPU seconds).

    timeout limits the CPU seconds of the child (RLIMIT_CPU), and four times that its wall
    time, so that a loaded machine does not turn a slow row into a time-out.
    """
    def limit_cpu():
        resource.setrlimit(resource.RLIMIT_CPU, (timeout, timeout + 5))

    with open(log, "w") as f:
        p = subprocess.Popen(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT, env=env,
                             start_new_session=True, preexec_fn=limit_cpu if timeout else None)
    CHILDREN.add(p.pid)
    timer = None
    timed_out = []
    if timeout:
        def kill():
            timed_out.append(1)
            try:
                os.killpg(p.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        timer = threading.Timer(4 * timeout, kill)
        timer.start()
    _, status, ru = os.wait4(p.pid, 0)
    CHILDREN.discard(p.pid)
    p.returncode = os.waitstatus_to_exitcode(status)
    if timer:
        timer.cancel()
    cpu = ru.ru_utime + ru.ru_stime
    if timeout and os.WIFSIGNALED(status) and os.WTERMSIG(status) in (signal.SIGXCPU,
                                                                      signal.SIGKILL):
        timed_out.append(1)
    return (None if timed_out else p.returncode), cpu


def make_env(js):
    env = dict(os.environ)
    env["MAKEFLAGS"] = js.makeflags
    env.pop("MFLAGS", None)
    return env


def do_build(row, js):
    name, top, flist, extra = row[0], row[1], row[2], row[3:]
    out = os.path.join(BUILD, name)
    log = os.path.join(BUILD, name + ".build.log")
    cmd = ["verilator"] + VFLAGS + extra + [
        "-f", flist, "--top-module", top, "--Mdir", out, "-o", "sim"]
    rc, cpu = run_child(cmd, log)
    if rc != 0:
        return False, cpu, log
    mk = ["make", "-C", out, "-f", "V%s.mk" % top]
    env = make_env(js)
    if os.environ.get("FA_CCACHE", "1") != "0" and shutil.which("ccache"):
        mk.append("OBJCACHE=ccache")
        env["CCACHE_DIR"] = os.path.join(ROOT, "build", "ccache")
        env.setdefault("CCACHE_MAXSIZE", "5G")
        # The generated model files share a precompiled header; ccache caches them only
        # with these sloppiness settings (the header is rebuilt per build, its time stamp
        # and the defines it carries are in the hashed command line).
        env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,"
                       "include_file_ctime")
    mlog = os.path.join(BUILD, name + ".make.log")
    rc, cpu2 = run_child(mk, mlog, env=env)
    with open(log, "a") as f, open(mlog) as g:
        f.write(g.read())
    os.unlink(mlog)
    return rc == 0, cpu + cpu2, log


def do_run(row):
    name, bld, tmo, plus = row[0], row[1], int(row[2]), row[3:]
    cmd = [os.path.join(BUILD, bld, "sim"), "+test=" + name] + plus
    # A coverage build writes its data at exit; without a file named in the row it would go
    # to coverage.dat in the repository root, shared by every such row.
    if not any(a.startswith("+verilator+coverage+file+") for a in plus):
        cmd.append("+verilator+coverage+file+" + os.path.join("build", "tests", name + ".cov.dat"))
    log = os.path.join(BUILD, name + ".log")
    rc, cpu = run_child(cmd, log, timeout=tmo)
    if rc is None:
        return False, cpu, "time-out after %d s of CPU time" % tmo
    with open(log, errors="replace") as f:
        out = f.read()
    bad = re.search(r"^(FAIL|%Error|.*Assertion failed|.*failed assertion)", out, re.M)
    good = re.search(r"^PASS %s\b" % re.escape(name), out, re.M)
    if rc == 0 and good and not bad:
        return True, cpu, ""
    why = bad.group(0) if bad else ("exit %d" % rc if rc else "no PASS line")
    return False, cpu, why.strip()[:200]


def main():
    os.makedirs(BUILD, exist_ok=True)
    signal.signal(signal.SIGTERM, stop_children)
    signal.signal(signal.SIGINT, stop_children)
    only = sys.argv[1:]
    builds = {b[0]: b for b in read_list("builds.list")}
    tests = [t for t in read_list("tests.list") if not only or t[0] in only or t[1] in only]
    known = {r[0] for r in read_list("known_issues.list")}
    expect = {(r[0], r[1]): float(r[2]) for r in read_list("cpu_seconds.list")}
    need = sorted({t[1] for t in tests})
    env_jobs = int(os.environ.get("FA_TEST_JOBS", "0") or 0)
    jobs = max(1, env_jobs or len(os.sched_getaffinity(0)))
    print("test runner: %d CPU slots, %d builds, %d rows" % (jobs, len(need), len(tests)),
          flush=True)

    def exp_row(t):
        return expect.get(("row", t[0]), float(t[2]) / 4)

    rows_of = {b: [t for t in tests if t[1] == b] for b in need}

    def exp_build(b):
        if b not in builds:
            return 0.0
        return expect.get(("build", b), DEFAULT_BUILD_CPU.get(builds[b][2], 60.0))

    # Ready work: (priority, kind, item). A build's priority is its own CPU plus its longest
    # row, the critical path that it opens.
    ready = []
    for b in need:
        longest = max([exp_row(t) for t in rows_of[b]] or [0.0])
        ready.append((exp_build(b) + longest, "build", b))
    lock = threading.Condition()
    state = {"running": 0, "pending_rows": len(tests)}
    results = []
    cpu_log = []
    js = Jobserver(jobs)
    t_start = time.time()

    def emit(line):
        with lock:
            print(line, flush=True)

    def finish_build(b, good, cpu, log):
        cpu_log.append(("build", b, cpu))
        emit("build %-28s %s %8.1f s CPU" % (b, "ok    " if good else "FAILED", cpu)
             + ("" if good else ", see " + log))
        with lock:
            for t in rows_of[b]:
                if good:
                    ready.append((exp_row(t), "row", t))
                else:
                    results.append((t[0], False, 0.0, "build %s failed" % b))
                    state["pending_rows"] -= 1

    def worker(kind, item, token):
        try:
            if kind == "build":
                if item not in builds:
                    finish_build(item, False, 0.0, "dv/tests/builds.list (no such build)")
                else:
                    good, cpu, log = do_build(builds[item], js)
                    finish_build(item, good, cpu, log)
            else:
                good, cpu, why = do_run(item)
                cpu_log.append(("row", item[0], cpu))
                with lock:
                    results.append((item[0], good, cpu, why))
                    state["pending_rows"] -= 1
                    name = item[0]
                    if good:
                        note = " (listed as a known issue: now passes)" if name in known else ""
                        line = "pass  %-34s %8.1f s CPU%s" % (name, cpu, note)
                    elif name in known:
                        line = "known %-34s %8.1f s CPU: %s" % (name, cpu, why)
                    else:
                        line = "FAIL  %-34s %8.1f s CPU: %s" % (name, cpu, why)
                    print(line, flush=True)
        finally:
            js.give(token)
            with lock:
                state["running"] -= 1
                lock.notify_all()

    threads = []
    while True:
        with lock:
            if not ready and state["running"] == 0:
                break
        token = js.take()
        with lock:
            if not ready:
                # Nothing can start until a running build ends: hand the slot back (a make
                # may use it meanwhile) and wait.
                js.give(token)
                if state["running"] == 0:
                    continue
                lock.wait()
                continue
            ready.sort(key=lambda r: -r[0])
            _, kind, item = ready.pop(0)
            state["running"] += 1
        th = threading.Thread(target=worker, args=(kind, item, token))
        th.start()
        threads.append(th)
    for th in threads:
        th.join()
    js.close()

    passed = sum(1 for r in results if r[1])
    kfail = sum(1 for r in results if not r[1] and r[0] in known)
    failed = len(results) - passed - kfail
    bcpu = sum(c for k, _, c in cpu_log if k == "build")
    rcpu = sum(c for k, _, c in cpu_log if k == "row")
    with open(os.path.join(BUILD, "cpu_seconds.list"), "w") as f:
        f.write("# kind name CPU-seconds, written by dv/run_tests.py\n")
        for k, n, c in sorted(cpu_log):
            f.write("%-5s %-36s %8.1f\n" % (k, n, c))
    print("CPU time: builds %.1f s, rows %.1f s, total %.1f s (%.1f min); wall %.1f s on %d "
          "slots" % (bcpu, rcpu, bcpu + rcpu, (bcpu + rcpu) / 60, time.time() - t_start, jobs))
    print("known issues that failed as listed: %d" % kfail)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
