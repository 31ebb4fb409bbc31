#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the Verilator test list
# =============================================================================
"""Builds each bench once per parameter set and runs every test in the lists.

A test list line holds: name, file list, top module, build options (comma
separated, '-' for none), plusargs (comma separated, '-' for none). A test
passes when the simulation exits 0 and prints 'TEST PASSED'. Tests named in
dv/known_failing.txt are run and reported, but do not fail the run.
"""

import argparse
import concurrent.futures as cf
import glob
import hashlib
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "-CFLAGS", "-O1", "--output-split", "20000",
]


def read_lists(pattern):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, pattern), recursive=True)):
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


def build(test, jobs):
    key = build_key(test)
    out = os.path.join(ROOT, "build", "test", key)
    os.makedirs(out, exist_ok=True)
    cmd = (["verilator"] + VERILATOR_FLAGS + ["-j", str(jobs), "--Mdir", out,
           "--top-module", test["top"], "-f", test["flist"], "-o", "sim"]
           + test["opts"])
    with open(os.path.join(out, "build.log"), "w") as log:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return key, rc, os.path.join(out, "sim")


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


def run(test, sim, timeout, seed):
    log_dir = os.path.join(ROOT, "build", "test", "logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, test["name"] + ".log")
    cmd = [sim, "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
           f"+seed={seed}"] + test["plus"]
    start = time.time()
    try:
        res = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                             timeout=timeout)
        text = res.stdout + res.stderr
        ok = res.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        ok = False
    open(log_path, "w").write(text)
    figures = [l for l in text.splitlines() if l.startswith("FIGURE")]
    return ok, time.time() - start, log_path, figures


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--lists", default="dv/**/tests.list")
    ap.add_argument("--filter", default="")
    ap.add_argument("--timeout", type=int, default=2400)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = ap.parse_args()

    tests = [t for t in read_lists(args.lists) if re.search(args.filter, t["name"])]
    if not tests:
        sys.exit("no test selected")
    known_path = os.path.join(ROOT, "dv", "known_failing.txt")
    known = set()
    if os.path.exists(known_path):
        for line in open(known_path):
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])

    builds = {}
    for t in tests:
        builds.setdefault(build_key(t), t)
    sims = {}
    with cf.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for key, rc, sim in pool.map(lambda t: build(t, 2), builds.values()):
            sims[key] = sim if rc == 0 else None
            if rc:
                print(f"BUILD FAILED {key}: see build/test/{key}/build.log")

    passed = failed = known_failed = 0
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for t in sorted(tests, key=cost, reverse=True):
            sim = sims[build_key(t)]
            if sim is None:
                futures[t["name"]] = None
            else:
                futures[t["name"]] = pool.submit(run, t, sim, args.timeout, args.seed)
        for t in tests:
            fut = futures[t["name"]]
            if fut is None:
                ok, secs, log, figures = False, 0.0, "build failed", []
            else:
                ok, secs, log, figures = fut.result()
            for fig in figures:
                print(f"  {t['name']}: {fig}")
            if ok:
                passed += 1
                state = "pass" if t["name"] not in known else "pass (listed as known failing)"
            elif t["name"] in known:
                known_failed += 1
                state = "known failing"
            else:
                failed += 1
                timed_out = fut is not None and "wall-clock time-out" in open(log).read()
                state = "TIME-OUT" if timed_out else "FAIL"
            print(f"{state:>14}  {t['name']:<36} {secs:7.1f} s  {os.path.relpath(log, ROOT) if fut else log}")

    if known_failed:
        print(f"{known_failed} known failing (dv/known_failing.txt)")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
