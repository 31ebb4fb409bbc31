#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge test coverage and check the sign-off figures
# =============================================================================
"""Merges the coverage files of the last make test run with verilator_coverage
and checks every RTL unit's line and branch figures and the plan's cover
points. Writes build/coverage/{merged.dat,rtl.info,annotated/}. The known
shortfalls that apply are those of the tier of that run.

A line is an lcov DA line of rtl.info. A branch is one arm of an if, case or
?: (every line and branch point of the merged data except a block), summed
over benches and instances at its file, line and column.
"""

import fnmatch
import glob
import math
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
OUT = os.path.join(ROOT, "build", "coverage")
RESULTS = os.path.join(ROOT, "build", "test", "results.tsv")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
KNOWN = os.path.join(ROOT, "dv", "known_coverage.txt")
KNOWN_DOC = os.path.join(ROOT, "doc", "known_issues.rst")
PLAN = os.path.join(ROOT, "doc", "verification.rst")
TARGET = 90.0

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_NAME = re.compile(r"(?<![A-Za-z0-9_])C(\d+)_")


class Fail(Exception):
    pass


# ---- helpers ----------------------------------------------------------------
def fields(key):
    """Point key as a dict: \\001 separates fields, \\002 a name from its value."""
    out = {}
    for part in key.split("\001"):
        if "\002" in part:
            name, value = part.split("\002", 1)
            out[name] = value
    return out


def read_points(path):
    points = []
    with open(path, errors="replace") as src:
        lines = src.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Fail(f"{os.path.relpath(path, ROOT)}: not a coverage file")
    for num, line in enumerate(lines[1:], 2):
        m = POINT.match(line)
        if not m:
            raise Fail(f"{os.path.relpath(path, ROOT)}:{num}: unparsed line")
        points.append((fields(m.group(1)), int(m.group(2))))
    return points


def vlcov(*args):
    res = subprocess.run(["verilator_coverage"] + list(args), cwd=ROOT,
                         capture_output=True, text=True)
    if res.returncode:
        raise Fail("verilator_coverage " + " ".join(args[:3]) + " ...: "
                   + (res.stderr or res.stdout).strip()[-300:])


def unit_of(path):
    parts = path.split("/")
    return "/".join(parts[:2]) if len(parts) > 2 and parts[0] == "rtl" else None


def pct(hit, total):
    """Rounded down, so that a figure just short of the target never prints as it."""
    return math.floor(1000.0 * hit / total) / 10 if total else 0.0


# ---- inputs -----------------------------------------------------------------
def read_results():
    """Tier of the run and (name, result, coverage file) of each test."""
    if not os.path.exists(RESULTS):
        raise Fail("no build/test/results.tsv: run make test first")
    tier = None
    tests = []
    for num, line in enumerate(open(RESULTS), 1):
        m = re.match(r"^# tier (ci|regress)$", line.strip())
        if m:
            tier = m.group(1)
            continue
        if line.startswith("#"):
            continue
        parts = line.split()
        if len(parts) != 8:
            raise Fail(f"build/test/results.tsv:{num}: unparsed line")
        tests.append(tuple(parts[:3]))
    if tier is None:
        raise Fail("build/test/results.tsv names no tier")
    if not tests:
        raise Fail("build/test/results.tsv lists no test")
    return tier, tests


def read_exclusions():
    """PATH-GLOB[:LINE | :FIRST-LAST | :/REGEX/] REASON, one a line."""
    rules = []
    if not os.path.exists(EXCLUSIONS):
        raise Fail("dv/coverage_exclusions.txt is missing")
    for num, line in enumerate(open(EXCLUSIONS), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            raise Fail(f"dv/coverage_exclusions.txt:{num}: exclusion without a reason")
        m = re.match(r"^([^:]+)(?::(\d+)(?:-(\d+))?|:/(.+)/)?$", parts[0])
        if not m:
            raise Fail(f"dv/coverage_exclusions.txt:{num}: unparsed pattern {parts[0]}")
        path, first, last, text = m.groups()
        rules.append({"where": f"dv/coverage_exclusions.txt:{num}", "path": path,
                      "first": int(first) if first else None,
                      "last": int(last or first) if first else None,
                      "text": re.compile(text) if text else None})
    return rules


def read_known(tier):
    """TIER unit rtl/UNIT lines|branches FIGURE REASON, or TIER CNUMBER
    REASON. A line of tier ci applies to a CI run only, one of tier all to
    both tiers."""
    units, covers = {}, {}
    if not os.path.exists(KNOWN):
        return units, covers
    doc = open(KNOWN_DOC).read() if os.path.exists(KNOWN_DOC) else ""
    for num, line in enumerate(open(KNOWN), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        where = f"dv/known_coverage.txt:{num}"
        m = re.match(r"^(ci|all)\s+unit\s+(\S+)\s+(lines|branches)\s+([\d.]+)\s+\S", line)
        c = re.match(r"^(ci|all)\s+C(\d+)\s+\S", line)
        if m:
            key = m.group(2)
            if m.group(1) == "all" or tier == "ci":
                units[(key, m.group(3))] = float(m.group(4))
        elif c:
            key = "C" + c.group(2)
            if c.group(1) == "all" or tier == "ci":
                covers[int(c.group(2))] = line.split(None, 2)[2]
        else:
            raise Fail(f"{where}: unparsed line")
        if not re.search(r"(?<![\w/])" + re.escape(key) + r"(?![\w])", doc):
            raise Fail(f"{where}: {key} is not listed in doc/known_issues.rst")
    return units, covers


def read_plan():
    """C numbers of the cover point table in section 4 of the plan."""
    text = open(PLAN).read()
    m = re.search(r"^\d+ Cover points\n=+\n(.*?)^\d+ [^\n]+\n=+\n", text, re.M | re.S)
    if not m:
        raise Fail("doc/verification.rst: no Cover points section")
    numbers = [int(n) for n in re.findall(r"^C(\d+)\s", m.group(1), re.M)]
    if not numbers:
        raise Fail("doc/verification.rst: no cover point in the Cover points table")
    return numbers


# ---- exclusions -------------------------------------------------------------
def excluded(rules, path, line, source):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["path"]):
            continue
        if rule["first"] is not None and not rule["first"] <= line <= rule["last"]:
            continue
        if rule["text"] is not None:
            text = source(path)
            if line > len(text) or not rule["text"].search(text[line - 1]):
                continue
        return True
    return False


def main():
    failures = []
    try:
        tier, tests = read_results()
        rules = read_exclusions()
        known_units, known_covers = read_known(tier)
        plan = read_plan()
    except Fail as exc:
        print(f"coverage: {exc}")
        print("0 passed, 1 failed")
        return 1
    print(f"coverage of the last {tier} tier run, {len(tests)} tests")

    # ---- test files ---------------------------------------------------------
    files = []
    for name, state, path in tests:
        path = os.path.join(ROOT, path)
        if state == "known-failing":
            print(f"test {name}: known failing, its data is not counted")
            continue
        if state != "pass":
            failures.append(f"test {name}: {state}")
            continue
        if path == os.path.join(ROOT, "-"):
            print(f"test {name}: bench built without coverage, no data")
            continue
        if not os.path.exists(path):
            failures.append(f"test {name}: no coverage file")
            continue
        try:
            read_points(path)
        except Fail as exc:
            failures.append(f"test {name}: {exc}")
            continue
        files.append(os.path.relpath(path, ROOT))
    for text in failures:
        print(text)
    if not files:
        print("coverage: no coverage file to merge")
        print(f"0 passed, {len(failures) or 1} failed")
        return 1

    # ---- merge --------------------------------------------------------------
    os.makedirs(OUT, exist_ok=True)
    merged = os.path.join("build", "coverage", "merged.dat")
    try:
        vlcov("--write", merged, *files)
        for kind in ("line", "branch"):
            vlcov("--filter-type", kind, "--write",
                  os.path.join("build", "coverage", kind + ".dat"), merged)
        parts = [os.path.join("build", "coverage", k + ".dat") for k in ("line", "branch")]
        vlcov("--write-info", os.path.join("build", "coverage", "rtl.info"), *parts)
        vlcov("--annotate", os.path.join("build", "coverage", "annotated"),
              "--annotate-all", "--annotate-min", "1", *parts)
        points = read_points(os.path.join(ROOT, merged))
    except Fail as exc:
        print(f"coverage: {exc}")
        print(f"0 passed, {len(failures) + 1} failed")
        return 1

    sources = {}

    def source(path):
        if path not in sources:
            full = os.path.join(ROOT, path)
            sources[path] = open(full).read().splitlines() if os.path.exists(full) else []
        return sources[path]

    # ---- lines: DA of rtl.info ----------------------------------------------
    lines = {}
    current = None
    for raw in open(os.path.join(OUT, "rtl.info")):
        raw = raw.strip()
        if raw.startswith("SF:"):
            current = os.path.relpath(os.path.join(ROOT, raw[3:]), ROOT)
        elif raw.startswith("DA:") and current and unit_of(current):
            num, count = raw[3:].split(",")[:2]
            key = (current, int(num))
            lines[key] = max(lines.get(key, 0), int(count))

    # ---- branches: every arm, summed at file, line and column ---------------
    branches = {}
    covers = {}
    for point, count in points:
        kind = point.get("t")
        path = point.get("f", "")
        if kind in ("line", "branch") and point.get("o") != "block" and unit_of(path):
            key = (path, int(point.get("l", 0)), point.get("n"), point.get("o"))
            branches[key] = branches.get(key, 0) + count
        elif kind not in ("line", "branch", "toggle"):
            for text in (point.get("o", ""), point.get("h", "")):
                m = COVER_NAME.search(text)
                if m:
                    covers[int(m.group(1))] = covers.get(int(m.group(1)), 0) + count
                    break

    # ---- per-unit figures ---------------------------------------------------
    figures = {}
    for (path, num), count in lines.items():
        if excluded(rules, path, num, source):
            continue
        for unit in (unit_of(path), "rtl"):
            fig = figures.setdefault(unit, [0, 0, 0, 0])
            fig[0] += count > 0
            fig[1] += 1
    for (path, num, _, _), count in branches.items():
        if excluded(rules, path, num, source):
            continue
        for unit in (unit_of(path), "rtl"):
            fig = figures.setdefault(unit, [0, 0, 0, 0])
            fig[2] += count > 0
            fig[3] += 1
    # A rule whose file or line is gone is stale
    for rule in rules:
        names = [os.path.relpath(f, ROOT) for f in glob.glob(os.path.join(ROOT, rule["path"]))]
        if not names:
            failures.append(f"{rule['where']}: no file matches {rule['path']}")
        elif rule["first"] is not None and rule["last"] > min(len(source(n)) for n in names):
            failures.append(f"{rule['where']}: lines past the end of {rule['path']}")
        elif rule["text"] is not None and not any(
                rule["text"].search(t) for n in names for t in source(n)):
            failures.append(f"{rule['where']}: no line of {rule['path']} matches")

    # A file with a process but no point was compiled by no test
    seen = {p for p, _ in lines} | {k[0] for k in branches}
    whole = [r for r in rules if r["first"] is None and r["text"] is None]
    for full in sorted(glob.glob(os.path.join(ROOT, "rtl", "*", "*.sv"))):
        path = os.path.relpath(full, ROOT)
        if path in seen or any(fnmatch.fnmatch(path, r["path"]) for r in whole):
            continue
        if re.search(r"\balways(_ff|_comb|_latch)?\b", open(full).read()):
            failures.append(f"{path}: no coverage point, compiled by no test")

    # Units: rtl folders with sources, less those excluded whole
    units = []
    for folder in sorted(glob.glob(os.path.join(ROOT, "rtl", "*", ""))):
        unit = os.path.relpath(folder, ROOT)
        names = [os.path.join(unit, os.path.basename(f))
                 for f in glob.glob(os.path.join(folder, "*.sv"))]
        if names and not all(any(fnmatch.fnmatch(n, r["path"]) for r in whole) for n in names):
            units.append(unit)

    passed = failed = known = 0
    print()
    print(f"{'Unit':<12} {'Lines':>15} {'%':>6}  {'Branches':>15} {'%':>6}  Result")
    for unit in units + ["rtl"]:
        fig = figures.get(unit)
        if not fig or not fig[1]:
            print(f"{unit:<12} {'no data':>15} {'':6}  {'':15} {'':6}  FAIL")
            failed += 1
            continue
        notes = []
        for kind, hit, total in (("lines", fig[0], fig[1]), ("branches", fig[2], fig[3])):
            value = pct(hit, total)
            floor = known_units.get((unit, kind))
            if total and value >= TARGET:
                continue
            if floor is not None and value >= floor:
                notes.append(f"{kind} known")
            else:
                notes.append(f"{kind} below {TARGET:.0f}%" if total else f"no {kind}")
        result = "pass"
        if any("known" not in n for n in notes):
            result = "FAIL " + ", ".join(notes)
            failed += 1
        elif notes:
            result = "known (" + ", ".join(notes) + ")"
            known += 1
        else:
            passed += 1
        print(f"{unit:<12} {f'{fig[0]}/{fig[1]}':>15} {pct(fig[0], fig[1]):5.1f}%"
              f"  {f'{fig[2]}/{fig[3]}':>15} {pct(fig[2], fig[3]):5.1f}%  {result}")

    # ---- cover points -------------------------------------------------------
    print()
    print("Cover point  Hits")
    for num in plan:
        hits = covers.get(num)
        if hits:
            state = "pass"
            passed += 1
        elif num in known_covers:
            state = "known (" + known_covers[num] + ")"
            known += 1
        else:
            state = "FAIL no property" if hits is None else "FAIL not reached"
            failed += 1
        print(f"C{num:<11} {hits if hits is not None else '-':>10}  {state}")
    for num in sorted(set(covers) - set(plan)):
        print(f"C{num:<11} {covers[num]:>10}  not in the plan's table")

    print()
    for text in failures:
        if not text.startswith("test "):
            print(text)
    failed += len(failures)
    print(f"{len(files)} coverage files merged, written to build/coverage")
    if known:
        print(f"{known} known (dv/known_coverage.txt)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
