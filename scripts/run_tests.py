#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the Verilator test list
# =============================================================================
"""Builds each bench once per parameter set and runs every test in the lists.

A test list line holds: name, file list, top module, build options (comma
separated, '-' for none), plusargs (comma separated, '-' for none). The build
option 'nocov' builds a bench without coverage. A test
passes when the simulation exits 0 and prints 'TEST PASSED'. Tests named in
dv/known_failing.txt are run and reported, but do not fail the run.

The CI tier reads every tests.list under dv/, the regress tier also every
regress.list beside them.

Every bench but those marked 'nocov' is built with line and user coverage,
and each of its tests writes its own coverage file at exit, in cov/ beside
its bench. build/test/results.tsv
lists the tests of the last run with their results, coverage files, run
times and the CPU time of their bench build.
"""

import argparse
import glob
import hashlib
import heapq
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "--output-split", "20000",
    "--coverage-line", "--coverage-user", "dv/coverage.vlt",
    # The run-once code, among it the function that registers every coverage
    # point of a top-level bench, stays unoptimized: at -O1 that function
    # alone compiles for many minutes
    "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
NO_COVERAGE = "nocov"
RESULTS = os.path.join("build", "test", "results.tsv")
TIERS = {
    "ci": ["dv/**/tests.list"],
    "regress": ["dv/**/tests.list", "dv/**/regress.list"],
}


def read_lists(patterns):
    tests = []
    paths = set()
    for pattern in patterns:
        paths.update(glob.glob(os.path.join(ROOT, pattern), recursive=True))
    for path in sorted(paths):
        for num, line in enumerate(open(path), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 5:
                sys.exit(f"{path}:{num}: expected 5 fields, got {len(fields)}")
            name, flist, top, opts, plus = fields
            tests.append({
                "name": name, "flist": flist, "top": top,
                "opts": [] if opts == "-" else opts.split(","),
                "plus": [] if plus == "-" else plus.split(","),
            })
    return tests


def build_key(test):
    text = " ".join([test["flist"], test["top"]] + test["opts"])
    return test["top"] + "_" + hashlib.sha1(text.encode()).hexdigest()[:8]


def build_env():
    """Compiles through ccache where it is installed, so the benches of the
    mutant copies recompile only the files that their fault changes."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
        env.setdefault("CCACHE_MAXSIZE", "8G")
        # the benches compile against a precompiled header
        env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return env


def timed(cmd, log, timeout=None, env=None):
    """Runs cmd with its output in the open file log. Returns the exit code,
    the wall and CPU seconds (the process and every child it waited for) and
    whether the wall-clock time-out stopped it."""
    start = time.time()
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                            env=env)
    stopped = threading.Event()

    def stop():
        stopped.set()
        proc.kill()

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    if timer:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    return (proc.returncode, time.time() - start,
            usage.ru_utime + usage.ru_stime, stopped.is_set())


def covered(test):
    return NO_COVERAGE not in test["opts"]


def build(test, jobs):
    key = build_key(test)
    out = os.path.join(ROOT, "build", "test", key)
    os.makedirs(out, exist_ok=True)
    flags = [f for f in VERILATOR_FLAGS if covered(test) or f not in COVERAGE_FLAGS]
    cmd = (["verilator"] + flags + ["-j", str(jobs), "--Mdir", out,
           "--top-module", test["top"], "-f", test["flist"], "-o", "sim"]
           + [o for o in test["opts"] if o != NO_COVERAGE])
    with open(os.path.join(out, "build.log"), "w") as log:
        rc, wall, cpu, _ = timed(cmd, log, env=build_env())
    return key, rc, os.path.join(out, "sim"), wall, cpu


def cost(test):
    """Rough simulation effort, so the longest runs start first."""
    sts = 192
    cycles = 0
    for opt in test["opts"]:
        m = re.match(r"-GSTS_NUM=(\d+)", opt)
        if m:
            sts = int(m.group(1))
    for arg in test["plus"]:
        m = re.match(r"\+cycles=(\d+)", arg)
        if m:
            cycles = int(m.group(1))
        m = re.match(r"\+frames=(\d+)", arg)
        if m and not cycles:
            cycles = int(m.group(1)) * 250 * sts
    return cycles * sts * (4 if test["top"] == "tb_top" else 1)


# Compile time in the units of cost(): a 48-slot tb_top build takes about as
# long as 3,000,000 cycles of its tests, a unit bench about a third of that
TOP_BUILD_COST = 3_000_000 * 48 * 4
BENCH_BUILD_COST = TOP_BUILD_COST // 3


def build_cost(group):
    own = TOP_BUILD_COST if group[0]["top"] == "tb_top" else BENCH_BUILD_COST
    return own + max(cost(t) for t in group)


def cov_file(test, sim):
    """Beside the bench, so that a run of a copied tree never writes into
    this tree's data."""
    return os.path.join(os.path.dirname(os.path.abspath(sim)), "cov", test["name"] + ".dat")


def run(test, sim, timeout, seed):
    log_dir = os.path.join(ROOT, "build", "test", "logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, test["name"] + ".log")

    # A stale file must never stand in for this run's data
    cov_path = cov_file(test, sim)
    os.makedirs(os.path.dirname(cov_path), exist_ok=True)
    if os.path.exists(cov_path):
        os.remove(cov_path)

    cmd = [sim, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}"]
    if covered(test):
        cmd.append(f"+verilator+coverage+file+{cov_path}")
    cmd += test["plus"]
    with open(log_path, "wb") as log:
        rc, wall, cpu, timed_out = timed(cmd, log, timeout=timeout)
    if timed_out:
        with open(log_path, "a") as log:
            log.write("\nwall-clock time-out\n")
    text = open(log_path, errors="replace").read()
    ok = (not timed_out and rc == 0 and "TEST PASSED" in text
          and "TEST FAILED" not in text)
    figures = [l for l in text.splitlines() if l.startswith("FIGURE")]
    return ok, wall, cpu, log_path, figures, timed_out


def cores():
    """The cores this process may run on, which taskset or a container may
    hold below the machine's count."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--tier", choices=sorted(TIERS), default="ci")
    ap.add_argument("--lists", action="append",
                    help="list files (glob) read in place of the tier's lists")
    ap.add_argument("--filter", default="")
    ap.add_argument("--timeout", type=int, default=3600)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--jobs", type=int, default=cores())
    args = ap.parse_args()

    tests = [t for t in read_lists(args.lists or TIERS[args.tier]) if re.search(args.filter, t["name"])]
    if not tests:
        sys.exit(f"no test selected in the {args.tier} tier")
    names = [t["name"] for t in tests]
    if len(set(names)) != len(names):
        sys.exit("test names repeat: " + " ".join(sorted({n for n in names if names.count(n) > 1})))
    known_path = os.path.join(ROOT, "dv", "known_failing.txt")
    known = set()
    if os.path.exists(known_path):
        for line in open(known_path):
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])

    # An interrupted run leaves no results behind
    results_path = os.path.join(ROOT, RESULTS)
    if os.path.exists(results_path):
        os.remove(results_path)

    # One queue, longest path first: a build counts its own compile time and
    # its longest test, and each build's tests join the queue as soon as it is
    # done. The long top-level tests so start before the small benches are
    # compiled, and those fill the cores around them.
    builds = {}
    for t in tests:
        builds.setdefault(build_key(t), []).append(t)
    order = sorted(builds, key=lambda k: build_cost(builds[k]), reverse=True)
    results = {}
    covs = {}
    built = {}
    lock = threading.Lock()
    ready = []
    seq = [0]

    def push(prio, item):
        with lock:
            seq[0] += 1
            heapq.heappush(ready, (prio, seq[0], item))

    for key in order:
        push(-build_cost(builds[key]), ("build", key))

    def report(t, ok, secs, cpu, log, figures, timed_out):
        for fig in figures:
            print(f"  {t['name']}: {fig}")
        if ok:
            state = "pass" if t["name"] not in known else "pass (listed as known failing)"
        elif t["name"] in known:
            state = "known failing"
        else:
            state = "TIME-OUT" if timed_out else "FAIL"
        shown = os.path.relpath(log, ROOT) if os.path.isabs(log) else log
        print(f"{state:>14}  {t['name']:<36} {secs:7.1f} s {cpu:7.1f} s CPU  {shown}",
              flush=True)

    def work():
        while True:
            with lock:
                if not ready:
                    if len(results) == len(tests):
                        return
                    item = None
                else:
                    item = heapq.heappop(ready)[2]
            if item is None:
                time.sleep(0.2)
                continue
            if item[0] == "build":
                key = item[1]
                first = builds[key][0]
                try:
                    _, rc, sim, wall, cpu = build(
                        first, min(args.jobs, 4 if first["top"] == "tb_top" else 2))
                except Exception as exc:  # noqa: BLE001
                    print(f"build {key}: {exc}", flush=True)
                    rc, sim, wall, cpu = 1, None, 0.0, 0.0
                with lock:
                    built[key] = (wall, cpu)
                if rc:
                    print(f"BUILD FAILED {key}: see build/test/{key}/build.log", flush=True)
                else:
                    print(f"built {key} in {wall:.0f} s, {cpu:.0f} s of CPU", flush=True)
                for t in builds[key]:
                    if rc:
                        with lock:
                            results[t["name"]] = (False, 0.0, 0.0, "build failed", [], False)
                            report(t, False, 0.0, 0.0, "build failed", [], False)
                    else:
                        push(-cost(t), ("test", t, sim))
            else:
                t, sim = item[1], item[2]
                try:
                    if covered(t):
                        covs[t["name"]] = os.path.relpath(cov_file(t, sim), ROOT)
                    ok, secs, cpu, log, figures, timed_out = run(t, sim, args.timeout, args.seed)
                except Exception as exc:  # noqa: BLE001
                    ok, secs, cpu, log, figures, timed_out = (
                        False, 0.0, 0.0, f"runner error: {exc}", [], False)
                with lock:
                    results[t["name"]] = (ok, secs, cpu, log, figures, timed_out)
                    report(t, ok, secs, cpu, log, figures, timed_out)

    threads = [threading.Thread(target=work) for _ in range(args.jobs)]
    for th in threads:
        th.start()
    for th in threads:
        th.join()

    passed = sum(1 for r in results.values() if r[0])
    known_failed = sum(1 for n, r in results.items() if not r[0] and n in known)
    failed = len(results) - passed - known_failed

    # One line a test. The build columns repeat on every test of one build.
    with open(results_path, "w") as out:
        out.write(f"# tier {args.tier}\n")
        out.write("# test\tresult\tcoverage\tseconds\tcpu_seconds"
                  "\tbuild\tbuild_seconds\tbuild_cpu_seconds\n")
        for t in tests:
            ok, secs, cpu = results[t["name"]][:3]
            state = "pass" if ok else "known-failing" if t["name"] in known else "fail"
            key = build_key(t)
            build_wall, build_cpu = built.get(key, (0.0, 0.0))
            out.write(f"{t['name']}\t{state}\t{covs.get(t['name'], '-')}\t{secs:.1f}"
                      f"\t{cpu:.1f}\t{key}\t{build_wall:.1f}\t{build_cpu:.1f}\n")

    longest = sorted(results.items(), key=lambda kv: kv[1][1], reverse=True)[:5]
    print("longest: " + ", ".join(f"{n} {r[1]:.0f} s" for n, r in longest))
    build_cpu = sum(cpu for _, cpu in built.values())
    test_cpu = sum(r[2] for r in results.values())
    print(f"{args.tier} tier: {len(builds)} builds in {build_cpu:.0f} s of CPU, "
          f"{len(tests)} tests in {test_cpu:.0f} s of CPU")
    if known_failed:
        print(f"{known_failed} known failing (dv/known_failing.txt)")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
