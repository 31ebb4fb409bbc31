#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""draw UNIT  adds three rows for UNIT to dv/mutants/mutants.tsv.
redraw ID  removes row ID when its line is gone and adds one row of the same
           unit and kind in its place.
run [ID..] applies each row (or the rows named) to a copy of the tree and runs
           its test.
try ID T   applies row ID to a copy and runs test T instead of the row's test,
           to show that T kills it before the row is moved to T.

Lines are drawn with shuf from a fixed random source, so a draw is repeatable.
Each line's fault is the first operator of OPERATORS that applies to it.
"""

import concurrent.futures as cf
import os
import re
import resource
import shutil
import subprocess
import sys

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


def cpu_seconds():
    use = resource.getrusage(resource.RUSAGE_CHILDREN)
    return use.ru_utime + use.ru_stime


def run_one(row):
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
    path = os.path.join(work, row["file"])
    if not os.path.exists(path):
        return row, "line gone"
    lines = open(path).read().split("\n")
    idx = int(row["line"]) - 1
    if idx >= len(lines) or lines[idx].strip() != row["old"]:
        return row, "line gone"
    lines[idx] = lines[idx].replace(row["old"], row["new"])
    open(path, "w").write("\n".join(lines))
    pattern = "^" + row["test"] + ("" if row["test"].endswith("_") else "$")
    # The copies share the tree's compiler cache
    env = dict(os.environ, CCACHE_DIR=os.path.join(ROOT, "build", "ccache"))
    res = subprocess.run([sys.executable, "scripts/run_tests.py", "--filter", pattern,
                          "--jobs", "2", "--timeout", "1800"],
                         cwd=work, capture_output=True, text=True, env=env)
    out = res.stdout + res.stderr
    open(os.path.join(work, "run.log"), "w").write(out)
    if "BUILD FAILED" in out:
        return row, "does not build"
    m = re.search(r"(\d+) passed, (\d+) failed", out)
    if not m:
        return row, "no result"
    if int(m.group(2)) == 0:
        return row, "survived"
    # A wall-clock time-out is no kill, only a failing check or the watchdog
    killers = re.findall(r"^\s*FAIL\s+(\S+)", out, re.M)
    if not killers:
        return row, "time-out only, no kill"
    return row, "killed by " + ", ".join(killers[:3])


def run(ids):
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

    # The equivalence proofs run beside the mutants, and count only for
    # survivors marked equivalent
    proof = None
    if any(r["waiver"].startswith("equivalent") for r in rows):
        proof = subprocess.Popen(["bash", "dv/mutants/eqy/prove.sh"], cwd=ROOT)
    # Rows against a top-level test run last, when the tree's own tb_top
    # build has filled the compiler cache
    rows.sort(key=lambda r: (r["test"].startswith("top_"), int(r["id"])))
    with cf.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, result in pool.map(run_one, rows):
            note = ""
            if result == "survived" and row["waiver"].startswith("equivalent"):
                equivalent += 1
                note = "(" + row["waiver"] + ")"
            elif result == "survived" and row["waiver"]:
                waived += 1
                note = "(waived: " + row["waiver"] + ")"
            elif not result.startswith("killed"):
                bad += 1
            print(f"mutant {row['id']:>3} {row['unit']:<7} {row['file']}:{row['line']} {result} {note}")
    if waived > 2:
        print("more than two waivers")
        bad += 1

    # Survivors marked equivalent count only when their proofs close again
    if proof and proof.wait() and equivalent:
        bad += equivalent
    print(f"mutants: {len(rows) - bad} killed or waived, {bad} open, "
          f"{cpu_seconds():.0f} s of CPU")
    sys.exit(1 if bad else 0)


def try_test(row_id, test):
    rows = [r for r in read_table() if r["id"] == row_id]
    if not rows:
        sys.exit(f"no row {row_id}")
    row = dict(rows[0], test=test)
    row["id"] = row_id + "_" + test
    _, result = run_one(row)
    print(f"mutant {row_id} against {test}: {result}, {cpu_seconds():.0f} s of CPU")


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
