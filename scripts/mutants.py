#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""draw UNIT  adds three rows for UNIT to dv/mutants/mutants.tsv.
redraw ID  removes row ID when its line is gone and adds one row of the same
           unit and kind in its place.
run [--tier ci|regress] [ID..]
           applies each row (or the rows named) to a copy of the tree and runs
           its test. A row that names a unit's prefix runs the unit's tests of
           the tier (ci by default). In the ci tier a row marked equivalent is
           decided by its proof alone, and a waived row is not run, but the
           line of every row is checked.
try ID T   applies row ID to a copy and runs test T instead of the row's test,
           to show that T kills it before the row is moved to T.

Lines are drawn with shuf from a fixed random source, so a draw is repeatable.
Each line's fault is the first operator of OPERATORS that applies to it.
"""

import concurrent.futures as cf
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Unit name, RTL folder, test name prefix, control lines drawn (of three)
UNITS = {
    "frm": ("rtl/frm", "frm_", 2),
    "soh": ("rtl/soh", "soh_", 1),
    "hpi": ("rtl/hpi", "hpi_", 2),
    "hpm": ("rtl/hpm", "hpm_", 1),
    "es": ("rtl/es", "es_", 2),
    "dcpm": ("rtl/dcpm", "dcpm_", 1),
    "host": ("rtl/host", "host_", 2),
    "lpi": ("rtl/lpi", "lpi_", 1),
    "lpm": ("rtl/lpm", "lpm_", 2),
    "tx": ("rtl/tx", "tx_", 1),
}

# Fixed operator list, tried in order: (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ *1\b", "+ 2"),
    (r"- *1\b", "- 2"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![|&])\|(?![|])", "&"),
    (r"\^", "|"),
    (r"~", ""),
    (r"!(?!=)", ""),
]

CONTROL = re.compile(r"\b(if|case|else)\b|==|!=|&&|\|\||state|_en\b|valid|ready|req|ack")
SKIP = re.compile(r".*rst_n|^\s*(//|import|module|endmodule|parameter|localparam|typedef|input|output|logic|\)|\(|end|begin|default|assign\s+\w+\s*=\s*'0;)")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        for line in open(TABLE):
            if line.startswith("#") or not line.strip():
                continue
            parts = line.rstrip("\n").split("\t")
            parts += [""] * (len(FIELDS) - len(parts))
            rows.append(dict(zip(FIELDS, parts)))
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as out:
        out.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the tree\n")
        out.write("# and run against its test. Never applied to the product.\n")
        out.write("# " + "\t".join(FIELDS) + "\n")
        for r in rows:
            out.write("\t".join(r[f] for f in FIELDS) + "\n")


def mutate(text):
    for pattern, repl in OPERATORS:
        m = re.search(pattern, text)
        if m:
            return text[:m.start()] + repl + text[m.end():]
    return None


def candidates(folder, control):
    out = []
    for path in sorted(os.listdir(os.path.join(ROOT, folder))):
        if not path.endswith(".sv"):
            continue
        rel = os.path.join(folder, path)
        for num, line in enumerate(open(os.path.join(ROOT, rel)), 1):
            code = line.split("//", 1)[0].rstrip()
            if not code.strip() or SKIP.match(code) or mutate(code) is None:
                continue
            if bool(CONTROL.search(code)) == control:
                out.append(f"{rel}:{num}")
    return out


def shuf(items, count, seed):
    src = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                         capture_output=True).stdout
    seed_path = os.path.join(ROOT, "build", "mutants", "seed")
    os.makedirs(os.path.dirname(seed_path), exist_ok=True)
    open(seed_path, "wb").write(src)
    res = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_path}"],
                         input="\n".join(items) + "\n", capture_output=True, text=True)
    return res.stdout.split()


def draw(unit):
    folder, prefix, n_control = UNITS[unit]
    rows = read_table()
    if any(r["unit"] == unit for r in rows):
        sys.exit(f"{unit} already drawn")
    picks = [(p, "control") for p in shuf(candidates(folder, True), n_control, unit)]
    picks += [(p, "data") for p in shuf(candidates(folder, False), 3 - n_control, unit + "-data")]
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for pos, kind in picks:
        rel, num = pos.rsplit(":", 1)
        old = open(os.path.join(ROOT, rel)).read().splitlines()[int(num) - 1].strip()
        rows.append({"id": str(next_id), "unit": unit, "file": rel, "line": num,
                     "kind": kind, "old": old, "new": mutate(old), "test": prefix,
                     "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picks)} rows for {unit}")


def redraw(row_id):
    rows = read_table()
    gone = [r for r in rows if r["id"] == row_id]
    if not gone:
        sys.exit(f"no row {row_id}")
    row = gone[0]
    path = os.path.join(ROOT, row["file"])
    lines = open(path).read().split("\n") if os.path.exists(path) else []
    idx = int(row["line"]) - 1
    if idx < len(lines) and lines[idx].strip() == row["old"]:
        sys.exit(f"row {row_id} still matches its line")
    folder, prefix, _ = UNITS[row["unit"]]
    taken = {f"{r['file']}:{r['line']}" for r in rows}
    pool = [p for p in candidates(folder, row["kind"] == "control") if p not in taken]
    pos = shuf(pool, 1, f"{row['unit']}-{row_id}")[0]
    rel, num = pos.rsplit(":", 1)
    old = open(os.path.join(ROOT, rel)).read().splitlines()[int(num) - 1].strip()
    rows = [r for r in rows if r["id"] != row_id]
    next_id = max(int(r["id"]) for r in gone + rows) + 1
    rows.append({"id": str(next_id), "unit": row["unit"], "file": rel, "line": num,
                 "kind": row["kind"], "old": old, "new": mutate(old), "test": prefix,
                 "waiver": ""})
    write_table(rows)
    print(f"row {row_id} left the table, row {next_id} drawn at {pos}")


def timed(cmd, cwd, log_path, env=None):
    """Runs cmd with its output in log_path. Returns the exit code, the wall
    seconds and the CPU seconds of the process and every child it waited for."""
    start = time.time()
    with open(log_path, "w") as log:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                env=env)
        _, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    return proc.returncode, time.time() - start, usage.ru_utime + usage.ru_stime


def line_present(row, tree):
    """True when the row's old text still stands on its line in tree."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return False
    lines = open(path).read().split("\n")
    idx = int(row["line"]) - 1
    return idx < len(lines) and lines[idx].strip() == row["old"]


def run_one(row, tier="ci"):
    """Result, wall seconds and CPU seconds of one row against its test."""
    start = time.time()
    work = os.path.join(ROOT, "build", "mutants", "m" + row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    for part in os.listdir(ROOT):
        if part in ("build", ".git"):
            continue
        src = os.path.join(ROOT, part)
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(work, part))
        else:
            shutil.copy(src, work)
    if not line_present(row, work):
        return row, "line gone", 0.0, 0.0
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    idx = int(row["line"]) - 1
    lines[idx] = lines[idx].replace(row["old"], row["new"])
    open(path, "w").write("\n".join(lines))

    # A unit prefix takes the unit's tests of the tier, a test name is found
    # in every list
    if row["test"].endswith("_"):
        pattern, lists = "^" + row["test"], tier
    else:
        pattern, lists = "^" + row["test"] + "$", "regress"
    # The copies share the tree's compiler cache
    env = dict(os.environ, CCACHE_DIR=os.path.join(ROOT, "build", "ccache"))
    _, _, cpu = timed([sys.executable, "scripts/run_tests.py", "--tier", lists,
                       "--filter", pattern, "--jobs", "2", "--timeout", "1800"],
                      work, os.path.join(work, "run.log"), env)
    wall = time.time() - start
    out = open(os.path.join(work, "run.log"), errors="replace").read()
    if "BUILD FAILED" in out:
        return row, "does not build", wall, cpu
    m = re.search(r"^(\d+) passed, (\d+) failed$", out, re.M)
    if not m:
        return row, "no result", wall, cpu
    if int(m.group(2)) == 0:
        return row, "survived", wall, cpu
    # A wall-clock time-out is no kill, only a failing check or the watchdog
    killers = re.findall(r"^\s*FAIL\s+(\S+)", out, re.M)
    if not killers:
        return row, "time-out only, no kill", wall, cpu
    return row, "killed by " + ", ".join(killers[:3]), wall, cpu


def proof_results(text):
    """Row id to True (proved) or False (not proved) from prove.sh output."""
    out = {}
    for m in re.finditer(r"^(equivalent|NOT PROVED)\s+mutant (\d+)", text, re.M):
        out[m.group(2)] = m.group(1) == "equivalent"
    return out


def run(args):
    tier = "ci"
    if args[:1] == ["--tier"] and len(args) >= 2:
        tier, args = args[1], args[2:]
    if tier not in ("ci", "regress"):
        sys.exit(f"unknown tier {tier}")
    ids = args
    rows = read_table()
    if not rows:
        sys.exit("no mutants drawn")
    if ids:
        rows = [r for r in rows if r["id"] in ids]
        if len(rows) != len(set(ids)):
            sys.exit("unknown row in " + " ".join(ids))
    jobs = max(1, len(os.sched_getaffinity(0)) // 2)
    bad = 0
    waived = 0
    equivalent = 0
    survivors = set()
    lines = {}

    # The equivalence proofs run beside the mutants. In the regress tier they
    # count only for survivors marked equivalent, in the ci tier they decide
    # those rows alone.
    proof = None
    proof_log = os.path.join(ROOT, "build", "mutants", "prove.log")
    os.makedirs(os.path.dirname(proof_log), exist_ok=True)
    if any(r["waiver"].startswith("equivalent") for r in rows):
        pool = cf.ThreadPoolExecutor(max_workers=1)
        proof = pool.submit(timed, ["bash", "dv/mutants/eqy/prove.sh"], ROOT, proof_log)
        pool.shutdown(wait=False)
    by_proof = [r for r in rows if tier == "ci" and r["waiver"].startswith("equivalent")]
    # A waived row has no killing test, so its run shows only that it still
    # survives, which the regress tier shows
    by_waiver = [r for r in rows if tier == "ci" and r["waiver"]
                 and not r["waiver"].startswith("equivalent")]
    simulated = [r for r in rows if r not in by_proof and r not in by_waiver]
    # Rows that are not simulated in this tier still name their line, and
    # a line that moved would otherwise show only in the regress tier
    for row in by_proof + by_waiver:
        if not line_present(row, ROOT):
            bad += 1
            lines[row["id"]] = (f"mutant {row['id']:>3} {row['unit']:<7} "
                                f"{row['file']}:{row['line']} line gone", "line gone", 0.0, 0.0)
            print(lines[row["id"]][0], flush=True)
    by_proof = [r for r in by_proof if r["id"] not in lines]
    by_waiver = [r for r in by_waiver if r["id"] not in lines]
    for row in by_waiver:
        waived += 1
        lines[row["id"]] = (f"mutant {row['id']:>3} {row['unit']:<7} "
                            f"{row['file']}:{row['line']} waived, run in the regress tier only "
                            f"(waived: {row['waiver']})", "waived, not run", 0.0, 0.0)
        print(lines[row["id"]][0], flush=True)

    # Rows against a top-level test run last, when the tree's own tb_top
    # build has filled the compiler cache
    simulated.sort(key=lambda r: (r["test"].startswith("top_"), int(r["id"])))
    with cf.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, result, wall, cpu in pool.map(lambda r: run_one(r, tier), simulated):
            note = ""
            if result == "survived" and row["waiver"].startswith("equivalent"):
                equivalent += 1
                survivors.add(row["id"])
                note = "(" + row["waiver"] + ")"
            elif result == "survived" and row["waiver"]:
                waived += 1
                note = "(waived: " + row["waiver"] + ")"
            elif not result.startswith("killed"):
                bad += 1
            lines[row["id"]] = (f"mutant {row['id']:>3} {row['unit']:<7} "
                                f"{row['file']}:{row['line']} {result} {note}",
                                result, wall, cpu)
            print(f"{lines[row['id']][0]}, {cpu:.0f} s of CPU", flush=True)

    # Survivors marked equivalent count only when their proofs close again
    proof_cpu = 0.0
    if proof:
        rc, proof_wall, proof_cpu = proof.result()
        proved = proof_results(open(proof_log, errors="replace").read())
        print(f"equivalence proofs: exit {rc}, {proof_wall:.0f} s, {proof_cpu:.0f} s of CPU")
        for row in rows:
            if row not in by_proof and row["id"] not in survivors:
                continue
            if not proved.get(row["id"], False):
                print(f"mutant {row['id']:>3} equivalence not proved, see {os.path.relpath(proof_log, ROOT)}")
                bad += 1
            elif row in by_proof:
                equivalent += 1
                lines[row["id"]] = (f"mutant {row['id']:>3} {row['unit']:<7} "
                                    f"{row['file']}:{row['line']} proved equivalent "
                                    f"({row['waiver']})", "proved equivalent", 0.0, 0.0)
                print(lines[row["id"]][0] + ", decided by its proof", flush=True)
    if waived > 2:
        print("more than two waivers")
        bad += 1

    with open(os.path.join(ROOT, "build", "mutants", "results.tsv"), "w") as out:
        out.write(f"# tier {tier}\n# id\tresult\tseconds\tcpu_seconds\n")
        for row in rows:
            if row["id"] in lines:
                _, result, wall, cpu = lines[row["id"]]
                out.write(f"{row['id']}\t{result}\t{wall:.0f}\t{cpu:.0f}\n")
    cpu = sum(v[3] for v in lines.values()) + proof_cpu
    print(f"mutants ({tier} tier): {len(rows) - bad} killed, equivalent or waived, "
          f"{bad} open, {cpu:.0f} s of CPU")
    print(f"{len(rows) - bad} passed, {bad} failed")
    sys.exit(1 if bad else 0)


def try_test(row_id, test):
    rows = [r for r in read_table() if r["id"] == row_id]
    if not rows:
        sys.exit(f"no row {row_id}")
    row = dict(rows[0], test=test)
    row["id"] = row_id + "_" + test
    _, result, wall, cpu = run_one(row)
    print(f"mutant {row_id} against {test}: {result}, {wall:.0f} s, {cpu:.0f} s of CPU")


if __name__ == "__main__":
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        run(sys.argv[2:])
    elif len(sys.argv) == 4 and sys.argv[1] == "try":
        try_test(sys.argv[2], sys.argv[3])
    elif len(sys.argv) == 3 and sys.argv[1] == "draw":
        draw(sys.argv[2])
    elif len(sys.argv) == 3 and sys.argv[1] == "redraw":
        redraw(sys.argv[2])
    else:
        sys.exit(__doc__)
