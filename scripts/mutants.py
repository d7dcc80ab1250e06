#!/usr/bin/env python3
"""Planted RTL faults"""
import argparse
import csv
import difflib
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "waiver", "result"]
UNITS = ["regs", "queue", "xlat", "sched", "cpl", "wr", "msix", "func"]
COPY_PARTS = ["rtl", "dv", "sw"]
ELABORATE = "slang -q -f rtl/bsp_ep.f --top bsp_ep"

# Default test of a freshly drawn row, narrowed by hand afterwards
TOP_TEST = ("make -s -f dv/tests.mk TB_DIR=build/tb TB_OPT=-O0 tb-build && "
            "build/tb/obj/Vbsp_tb_top +TEST=test_h2d_one +SEED=1")
UNIT_TESTS = {
    "cpl": "make -s -f dv/unit/cpl/unit.mk build && build/cpl/full/Vtb_cpl",
    "sched": "make -s -f dv/unit/sched/unit.mk build && build/sched/unit/obj/Vtb_sched +SEED=1",
    "xlat": "make -s -f dv/unit/xlat/unit.mk build && build/xlat/unit/tb_xlat +seed=1",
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

# A nonblocking assignment, whose arrow is no comparison
ASSIGN_ARROW = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:if\s*\(.*\)\s*)?"
                          r"[A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.\w+)*\s*$")

CONTROL_WORDS = re.compile(r"\b(valid|ready|state|busy|done|halt|pop|push|take|grant|pick|free|"
                           r"alloc|stall|last|full|empty|credit|pending|epoch|drop|gate)\w*", re.I)

# Log lines that count as a kill, and lines that count as a pass
KILL_LINE = re.compile(r"^(FAIL\b|TIMEOUT\b|.*Assertion failed|.*%Error|.*%Fatal)", re.M)
SUMMARY_LINE = re.compile(r"^(\d+) passed, (\d+) failed", re.M)
PASS_LINE = re.compile(r"^PASS \S+", re.M)


def unit_of(path):
    return path.split("/")[1]


def code_part(text):
    return text.split("//")[0]


def find_operator(code):
    """First operator match on a line, skipping the arrow of a nonblocking assignment."""
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if replacement == "<" and ASSIGN_ARROW.match(code[:match.start()]):
                continue
            return match, replacement
    return None, None


def mutate(text):
    match, replacement = find_operator(code_part(text))
    if match is None:
        return None
    return text[:match.start()] + replacement + text[match.end():]


def candidate_lines(tree):
    """Every unit RTL line where an operator applies, outside assertions, comments and sim-only code."""
    found = []
    for unit in UNITS:
        folder = os.path.join(tree, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            path = os.path.join("rtl", unit, name)
            sim_only = False
            with open(os.path.join(tree, path)) as handle:
                for number, text in enumerate(handle, 1):
                    code = code_part(text)
                    if re.match(r"\s*`ifndef\s+SYNTHESIS", code):
                        sim_only = True
                    elif sim_only and re.match(r"\s*`endif", code):
                        sim_only = False
                        continue
                    if sim_only or "BSP_ASSERT" in code or "BSP_COVER" in code or not code.strip():
                        continue
                    if find_operator(code)[0] is not None:
                        found.append((path, number, text.rstrip("\n")))
    return found


def draw(count, seed, rows):
    """Draw lines once with shuf, keeping the table half control and half datapath, spread across the units."""
    taken = {(r["file"], int(r["line"])) for r in rows}
    lines = [entry for entry in candidate_lines(ROOT) if entry[:2] not in taken]
    listing = "\n".join(f"{p}\t{n}\t{'control' if CONTROL_WORDS.search(t) else 'data'}" for p, n, t in lines)
    shuffled = subprocess.run(f"shuf --random-source=<(yes {seed})", input=listing, text=True,
                              capture_output=True, check=True, shell=True, executable="/bin/bash")
    by_text = {(p, n): t for p, n, t in lines}

    # Count what the table already holds
    total = len(rows) + count
    per_kind = {"control": 0, "data": 0}
    per_unit = {}
    for row in rows:
        per_kind[row["kind"]] += 1
        per_unit[unit_of(row["file"])] = per_unit.get(unit_of(row["file"]), 0) + 1
    unit_cap = total // len(UNITS) + 2

    picked = []
    for entry in shuffled.stdout.splitlines():
        path, number, kind = entry.split("\t")
        unit = unit_of(path)
        if per_kind[kind] >= (total + 1) // 2 or per_unit.get(unit, 0) >= unit_cap:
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


def read_table(text=None):
    if text is None:
        with open(TABLE) as handle:
            text = handle.read()
    rows = [line for line in text.splitlines() if not line.startswith("#")]
    table = list(csv.DictReader(rows, delimiter="\t"))
    for row in table:
        row["waiver"] = row.get("waiver") or ""
        row["result"] = row.get("result") or ""
    return table


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is one planted fault, applied to a copy of the RTL "
                     "and run against the named test; the product RTL never contains them\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def git_show(commit, path):
    result = subprocess.run(["git", "-C", ROOT, "show", f"{commit}:{path}"], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def reference_context(row):
    """Lines around the row in the last commit of the table where its position was exact."""
    log = subprocess.run(["git", "-C", ROOT, "log", "--format=%H", "--", "dv/mutants.tsv"],
                         capture_output=True, text=True).stdout.split()
    for commit in log:
        table = git_show(commit, "dv/mutants.tsv")
        earlier = [r for r in read_table(table or "") if r["id"] == row["id"] and r["old"] == row["old"]]
        source = earlier and git_show(commit, earlier[0]["file"])
        if not source:
            continue
        lines = [text.strip() for text in source.splitlines()]
        number = int(earlier[0]["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            return lines[max(0, number - 6):number - 1] + lines[number:number + 5]
    return None


def locate(row, tree):
    """Find the row's old text in its file, or in another file of its unit after a split."""
    line = int(row["line"])
    hits = []
    context = {}
    for name in sorted(os.listdir(os.path.join(tree, "rtl", unit_of(row["file"])))):
        path = os.path.join("rtl", unit_of(row["file"]), name)
        if not name.endswith(".sv"):
            continue
        with open(os.path.join(tree, path)) as handle:
            lines = [text.strip() for text in handle]
        for number, text in enumerate(lines, 1):
            if text == row["old"]:
                hits.append((path, number))
                context[(path, number)] = lines[max(0, number - 6):number - 1] + lines[number:number + 5]
    if not hits:
        return None, None, "old text is gone"
    if hits == [(row["file"], line)]:
        return row["file"], line, ""

    # Prefer the same file and the nearest line, unless the committed context tells the copies apart
    hits.sort(key=lambda hit: (hit[0] != row["file"], abs(hit[1] - line) if hit[0] == row["file"] else hit[1]))
    note = ""
    if len(hits) > 1:
        reference = reference_context(row)
        if reference is not None:
            score = {hit: difflib.SequenceMatcher(None, reference, context[hit]).ratio() for hit in hits}
            hits.sort(key=lambda hit: -score[hit])
            note = f", best context of {len(hits)}"
        else:
            note = f", first of {len(hits)}"
    if hits[0] == (row["file"], line):
        return row["file"], line, ""
    return hits[0][0], hits[0][1], f"moved from {row['file']}:{line}" + note


def committed_keys():
    """Rows of the table as last committed; a row runs only after it is committed."""
    result = subprocess.run(["git", "-C", ROOT, "show", "HEAD:dv/mutants.tsv"], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"mutants: cannot read the committed table: {result.stderr.strip()}")
    return {(r["id"], r["old"], r["new"]) for r in read_table(result.stdout)}


def cmd_draw(args):
    rows = read_table()

    # Never reuse the id of a row that left the table
    committed = subprocess.run(["git", "-C", ROOT, "show", "HEAD:dv/mutants.tsv"], capture_output=True, text=True)
    earlier = read_table(committed.stdout) if committed.returncode == 0 else []
    next_id = max([int(r["id"]) for r in rows + earlier], default=0) + 1
    for path, number, kind, old, new in draw(args.count, args.seed, rows):
        rows.append({"id": next_id, "file": path, "line": number, "kind": kind, "old": old, "new": new,
                     "test": UNIT_TESTS.get(unit_of(path), TOP_TEST), "waiver": "", "result": ""})
        print(f"mutants: drew {next_id} {path}:{number} ({kind})")
        next_id += 1
    write_table(rows)
    print(f"mutants: table has {len(rows)} rows")
    return 0


def cmd_sync(args):
    """Follow moved lines; drop rows whose old text is gone."""
    kept = []
    for row in read_table():
        path, number, note = locate(row, args.tree)
        if path is None:
            print(f"mutants: row {row['id']} leaves the table, {note} ({row['file']}:{row['line']})")
            continue
        if note:
            print(f"mutants: row {row['id']} {note}, now {path}:{number}")
        row["file"], row["line"] = path, number
        kept.append(row)

    # Two rows on one line means a moved row matched the wrong copy of its text
    status = 0
    seen = {}
    for row in kept:
        key = (row["file"], int(row["line"]))
        if key in seen:
            print(f"mutants: rows {seen[key]} and {row['id']} both land on {key[0]}:{key[1]}, check them by hand")
            status = 1
        seen[key] = row["id"]
    write_table(kept)
    return status


def shell(command, cwd, env, timeout, log):
    """Run one command, append its output to the log; None on a wall-clock time-out."""
    with open(log, "a") as handle:
        handle.write(f"$ {command}\n")
        handle.flush()
        try:
            process = subprocess.Popen(command, shell=True, cwd=cwd, env=env, stdout=handle,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return None


def verdict(rc, output):
    """Kill, pass or neither, from the exit status and the result lines."""
    summary = SUMMARY_LINE.findall(output)
    if KILL_LINE.search(output) or any(int(failed) > 0 for _, failed in summary):
        return "killed", ""
    if rc != 0:
        return "error", f"simulation exited with status {rc} and no FAIL line"
    if PASS_LINE.search(output) or any(int(passed) > 0 for passed, _ in summary):
        return "passed", ""
    return "error", "no result line"


def split_test(command):
    build, simulate = [part.strip() for part in command.split("&&", 1)]
    return build, simulate


def prepare(tree, work, mutant=None):
    """Copy the tree and plant the fault, if any."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for part in COPY_PARTS:
        shutil.copytree(os.path.join(tree, part), os.path.join(work, part))

    # Plant the fault
    if mutant is not None:
        path, number, old, new = mutant
        with open(os.path.join(work, path)) as handle:
            lines = handle.readlines()
        if old not in lines[number - 1]:
            sys.exit(f"mutants: {path}:{number} does not hold the row's old text")
        lines[number - 1] = lines[number - 1].replace(old, new, 1)
        with open(os.path.join(work, path), "w") as handle:
            handle.writelines(lines)


def build(work, command, env, args):
    """Elaborate the RTL as the lint target does, then build the testbench."""
    log = os.path.join(work, "mutant.log")
    start = time.time()
    rc = shell(ELABORATE, work, env, args.build_timeout, log)

    # Top-level testbench builds wait for a machine-wide build slot when one is given
    if args.slot and "dv/tests.mk" in command:
        command = f"{args.slot} {command}"
    if rc == 0:
        rc = shell(command, work, env, args.build_timeout, log)
    took = time.time() - start
    if rc is None:
        return f"build passed the {args.build_timeout} s limit", took
    if rc == 0:
        return "", took
    with open(log) as handle:
        text = handle.read()
    first = re.search(r"^%Error: (.*)$", text, re.M)
    if first is None:
        first = re.search(r"^(\S+:\d+:\d+: error: .*)$", text, re.M)
    return "build failed" + (f", {first.group(1)}" if first else ""), took


def simulate(work, command, env, timeout):
    log = os.path.join(work, "mutant.log")
    start = time.time()
    rc = shell(command, work, env, timeout, log)
    took = time.time() - start
    if rc is None:
        return "error", f"run passed the {timeout:.0f} s limit", took
    with open(log) as handle:
        output = handle.read().rsplit(f"$ {command}\n", 1)[1]
    return verdict(rc, output) + (took,)


def cmd_run(args):
    rows = [r for r in read_table()
            if (not args.units or unit_of(r["file"]) in args.units) and (not args.ids or r["id"] in args.ids)]
    committed = committed_keys()
    waived = [r["id"] for r in read_table() if r["waiver"]]
    if len(waived) > 2:
        sys.exit(f"mutants: {len(waived)} rows carry a waiver ({', '.join(waived)}), at most two may")
    tree = os.path.abspath(args.tree)
    work_root = os.path.abspath(args.work)
    os.makedirs(work_root, exist_ok=True)

    # Keep Verilator from grouping its C++ files, so a fault recompiles only the files it changes
    wrapper = os.path.join(work_root, "bin", "verilator")
    search = os.pathsep.join(part for part in os.environ["PATH"].split(os.pathsep)
                             if os.path.abspath(part) != os.path.dirname(wrapper))
    verilator = shutil.which("verilator", path=search)
    if verilator is None:
        sys.exit("mutants: verilator is not on the path")
    os.makedirs(os.path.dirname(wrapper), exist_ok=True)
    with open(wrapper, "w") as handle:
        handle.write(f'#!/bin/sh\nexec {verilator} "$@" --output-groups 0\n')
    os.chmod(wrapper, 0o755)

    # Relative paths keep the generated C++ identical across copies, so ccache hits
    env = dict(os.environ, BSP_ROOT=".", TB_RTL_ROOT=".", TMPDIR="/tmp",
               PATH=os.path.dirname(wrapper) + os.pathsep + os.environ["PATH"])
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_BASEDIR=work_root,
                   CCACHE_DIR=env.get("CCACHE_DIR", os.path.join(work_root, "ccache")))
    else:
        print("mutants: ccache not found, every build is a full build", flush=True)

    # Run every test once without a fault, one copy per testbench
    clean = {}
    clean_time = {}
    builds = sorted({split_test(r["test"])[0] for r in rows})

    def clean_one(index, build_command):
        work = os.path.join(work_root, f"clean{index}")
        print(f"mutants: building without a fault: {build_command}", flush=True)
        prepare(tree, work)
        failure, took = build(work, build_command, env, args)
        print(f"mutants: build {took:.0f} s {failure or 'done'}: {build_command}", flush=True)
        for command in sorted({r["test"] for r in rows if split_test(r["test"])[0] == build_command}):
            run_command = split_test(command)[1]
            if failure:
                clean[command] = failure
                continue
            status, reason, took = simulate(work, run_command, env, args.run_timeout)
            clean[command] = "" if status == "passed" else (reason or "fails without a fault")
            clean_time[command] = took
            result = "passes" if status == "passed" else f"fails without a fault {reason}".rstrip()
            print(f"mutants: {run_command}: {result} ({took:.0f} s)", flush=True)

    # Plant each fault in its own copy and run its test once its testbench built without a fault
    def run_one(row):
        ident = row["id"]
        cleans[split_test(row["test"])[0]].result()
        path, number, note = locate(row, tree)
        if (ident, row["old"], row["new"]) not in committed:
            return "error", "row is not committed"
        if path is None:
            return "error", note
        if clean[row["test"]]:
            return "error", f"test {clean[row['test']]}"
        where = f"{path}:{number}" + (f" ({note})" if note else "")
        print(f"mutants: {ident} {where}: {row['old']}  ->  {row['new']}", flush=True)
        work = os.path.join(work_root, ident)
        build_command, run_command = split_test(row["test"])
        prepare(tree, work, (path, number, row["old"], row["new"]))
        reason, build_time = build(work, build_command, env, args)
        status, run_time = "error", 0
        if not reason:
            # Allow a hung run time to reach the testbench's own watchdog
            limit = max(args.run_timeout, 20 * clean_time[row["test"]])
            status, reason, run_time = simulate(work, run_command, env, limit)
        if not args.keep:
            shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
        print(f"mutants: {ident} build {build_time:.0f} s, run {run_time:.0f} s", flush=True)
        return status, reason

    def report(row, status, reason):
        ident = row["id"]
        if status == "killed":
            return f"KILLED {ident}"
        if status == "passed":
            return f"SURVIVED {ident}" + (f" (waived: {row['waiver']})" if row["waiver"] else "")
        return f"ERROR {ident}: {reason}"

    # Clean builds go first in the pool, so a row waiting for one never holds up the others
    results = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        cleans = {command: pool.submit(clean_one, index, command) for index, command in enumerate(builds)}
        futures = {pool.submit(run_one, row): row for row in rows}
        for future in as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            print(report(row, *results[row["id"]]), flush=True)

    # Summary in table order
    counts = {"killed": 0, "survived": 0, "errors": 0}
    failing = False
    if args.jobs > 1:
        print("mutants: summary", flush=True)
    for row in rows:
        status, reason = results[row["id"]]
        if status == "killed":
            counts["killed"] += 1
        elif status == "passed":
            counts["survived"] += 1
            failing |= not row["waiver"]
        else:
            counts["errors"] += 1
            failing = True
        if args.jobs > 1:
            print(report(row, status, reason), flush=True)

    print(f"{counts['killed']} killed, {counts['survived']} survived, {counts['errors']} errors", flush=True)

    # Write each run row's outcome into the table, reread in case it changed meanwhile
    if args.record:
        words = {"killed": "killed", "passed": "survived"}
        table = read_table()
        for row in table:
            if row["id"] in results:
                status, reason = results[row["id"]]
                row["result"] = words.get(status, f"error, {reason}")
        write_table(table)
        print(f"mutants: recorded {len(results)} results in {os.path.relpath(TABLE, ROOT)}", flush=True)
    return 1 if failing or not rows else 0


def cmd_equiv(args):
    """Try to prove a surviving row equivalent to the product RTL with eqy."""
    tree = os.path.abspath(args.tree)
    status = 0
    for row in [r for r in read_table() if r["id"] in args.ids]:
        path, number, note = locate(row, tree)
        if path is None:
            print(f"ERROR {row['id']}: {note}")
            status = 1
            continue
        work = os.path.join(os.path.abspath(args.work), f"equiv{row['id']}")
        prepare(tree, work, (path, number, row["old"], row["new"]))
        module = os.path.basename(path)[:-len(".sv")]

        # Compare the product module with the faulty one at the reduced size
        with open(os.path.join(tree, "rtl", "bsp_ep.f")) as handle:
            listing = handle.read()
        sections = []
        for side, root in [("gold", tree), ("gate", work)]:
            with open(os.path.join(work, f"{side}.f"), "w") as handle:
                handle.write(listing.replace("${BSP_ROOT}", root))
            sections.append(f"[{side}]\nread_slang -DSYNTHESIS -DBSP_SMALL -f {side}.f --top {module}\n"
                            f"prep -top {module}\nmemory_map\n")
        # Use the sby strategy, because the sat strategy calls a changed reset value equivalent
        with open(os.path.join(work, "equiv.eqy"), "w") as handle:
            handle.write("\n".join(sections) + "\n[strategy sby]\nuse sby\ndepth 5\nengine smtbmc\n")

        # Run eqy, two jobs
        print(f"mutants: eqy on {module} for row {row['id']}", flush=True)
        result = subprocess.run(["eqy", "-f", "-j", "2", "-d", "eqy", "equiv.eqy"], cwd=work, capture_output=True,
                                text=True, env=dict(os.environ, TMPDIR="/tmp"))
        with open(os.path.join(work, "equiv.log"), "w") as handle:
            handle.write(result.stdout + result.stderr)
        if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
            print(f"EQUIVALENT {row['id']}")
        else:
            print(f"NOT PROVED {row['id']}: see {os.path.join(work, 'equiv.log')}")
            status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="append newly drawn rows to the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="bowsprit")
    sync_parser = sub.add_parser("sync", help="follow moved lines, drop rows whose text is gone")
    sync_parser.add_argument("--tree", default=ROOT)
    run_parser = sub.add_parser("run", help="run every row, or the rows of some units")
    run_parser.add_argument("--units", nargs="*", choices=UNITS)
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--tree", default=ROOT, help="tree to copy, default this checkout")
    run_parser.add_argument("--work", default=os.path.join(ROOT, "build", "mut"))
    run_parser.add_argument("--build-timeout", type=int, default=3600)
    run_parser.add_argument("--run-timeout", type=int, default=600)
    run_parser.add_argument("--keep", action="store_true", help="keep each copy's build folder")
    run_parser.add_argument("--record", action="store_true", help="write each row's outcome into the table")
    run_parser.add_argument("--jobs", type=int, default=1, help="rows built and run at once, two cores each")
    run_parser.add_argument("--slot", default=os.environ.get("BSP_BUILD_SLOT", ""),
                            help="command that wraps every top-level testbench build")
    equiv_parser = sub.add_parser("equiv", help="try to prove surviving rows equivalent with eqy")
    equiv_parser.add_argument("--ids", nargs="+", required=True)
    equiv_parser.add_argument("--tree", default=ROOT)
    equiv_parser.add_argument("--work", default=os.path.join(ROOT, "build", "mut"))
    args = parser.parse_args()
    return {"draw": cmd_draw, "sync": cmd_sync, "run": cmd_run, "equiv": cmd_equiv}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
