#!/usr/bin/env python3
"""Planted-fault (mutant) runs for the RTL: draw lines, apply one fault to a copy, run its test."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]
UNITS = ["regs", "queue", "xlat", "sched", "cpl", "wr", "msix", "func"]

# The test each unit's faults run against
TOP_TESTS = "make -s -f dv/tests.mk TB_OPT=-O0 run"
UNIT_TESTS = {
    "cpl": "make -s -f dv/unit/cpl/unit.mk run",
    "sched": "make -s -f dv/unit/sched/unit.mk run",
    "xlat": "make -s -f dv/unit/xlat/unit.mk run",
}

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[\w(])", ""),
]

CONTROL_WORDS = re.compile(r"\b(valid|ready|state|busy|done|halt|pop|push|take|grant|pick|free|"
                           r"alloc|stall|last|full|empty|credit|pending|epoch|drop|gate)\w*", re.I)


def candidate_lines():
    """Every RTL line of the units where an operator applies, outside assertions and comments."""
    found = []
    for unit in UNITS:
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            path = os.path.join("rtl", unit, name)
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//")[0]
                    if "BSP_ASSERT" in code or "BSP_COVER" in code or not code.strip():
                        continue
                    if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                        found.append((path, number, text.rstrip("\n")))
    return found


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def draw(count, seed):
    """Draw lines once with shuf, half control and half datapath, spread across the units."""
    lines = candidate_lines()
    listing = "\n".join(f"{p}\t{n}\t{'control' if CONTROL_WORDS.search(t) else 'data'}" for p, n, t in lines)
    shuffled = subprocess.run(f"shuf --random-source=<(yes {seed})", input=listing, text=True,
                              capture_output=True, check=True, shell=True, executable="/bin/bash")
    by_text = {(p, n): t for p, n, t in lines}
    picked, per_kind, per_unit = [], {"control": 0, "data": 0}, {}
    unit_cap = count // len(UNITS) + 2
    for row in shuffled.stdout.splitlines():
        path, number, kind = row.split("\t")
        unit = path.split("/")[1]
        if per_kind[kind] >= count // 2 or per_unit.get(unit, 0) >= unit_cap:
            continue
        text = by_text[(path, int(number))]
        new = mutate(text)
        if new is None or new == text:
            continue
        per_kind[kind] += 1
        per_unit[unit] = per_unit.get(unit, 0) + 1
        picked.append((path, int(number), kind, text.strip(), new.strip()))
        if len(picked) == count:
            break
    return picked


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is one planted fault, applied to a copy of the RTL "
                     "and run against the named test; the product RTL never contains them\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def cmd_draw(args):
    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    next_id = max([int(r["id"]) for r in rows], default=0) + 1
    for path, number, kind, old, new in draw(args.count, args.seed):
        if (path, number) in taken:
            continue
        unit = path.split("/")[1]
        rows.append({"id": next_id, "file": path, "line": number, "kind": kind, "old": old, "new": new,
                     "test": UNIT_TESTS.get(unit, TOP_TESTS)})
        next_id += 1
    write_table(rows)
    print(f"mutants: table has {len(rows)} rows")


def run_one(row, jobs):
    work = os.path.join(ROOT, "build", "mutants", str(row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for part in ["rtl", "dv", "sw", "scripts", "Makefile"]:
        source = os.path.join(ROOT, part)
        target = os.path.join(work, part)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        else:
            shutil.copy(source, target)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    line = lines[int(row["line"]) - 1]
    if line.strip() != row["old"]:
        return "line gone"
    lines[int(row["line"]) - 1] = line.replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    result = subprocess.run(row["test"], shell=True, cwd=work, capture_output=True, text=True,
                            env=dict(os.environ, BSP_ROOT=work))
    log = result.stdout + result.stderr
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(log)
    if "%Error" in log and "Exiting due to" in log and "PASS" not in log and "FAIL" not in log:
        return "build error"
    return "killed" if result.returncode != 0 else "survived"


def cmd_run(args):
    rows = read_table()
    outcome = {}
    for row in rows:
        if args.only and row["id"] not in args.only:
            continue
        status = run_one(row, args.jobs)
        outcome[row["id"]] = status
        print(f"mutant {row['id']} {row['file']}:{row['line']} {status}", flush=True)
    killed = sum(1 for s in outcome.values() if s == "killed")
    print(f"mutants: {killed} killed of {len(outcome)}")
    return 0 if killed == len(outcome) else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="bowsprit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.command == "draw":
        cmd_draw(args)
        return 0
    return cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())
