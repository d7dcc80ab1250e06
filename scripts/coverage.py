#!/usr/bin/env python3
"""RTL coverage of the top-level tests"""
import argparse
import collections
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
TEST_LIST = os.path.join(ROOT, "dv", "tests", "list.txt")
KNOWN = os.path.join(ROOT, "dv", "known_issues.txt")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
KNOWN_MISSES = os.path.join(ROOT, "dv", "coverage_known_misses.txt")


def tests():
    found = []
    with open(TEST_LIST) as handle:
        for text in handle:
            fields = text.split()
            if fields and not fields[0].startswith("#"):
                found.append((fields[0], fields[1] if len(fields) > 1 else "1"))
    return found


def known_issues():
    with open(KNOWN) as handle:
        return {text.split()[0] for text in handle if text.strip() and not text.startswith("#")}


def run_test(binary, data, logs, name, seed, random_init):
    log = os.path.join(logs, f"{name}.{seed}.log")
    start = time.time()
    command = [binary, f"+TEST={name}", f"+SEED={seed}",
               f"+verilator+coverage+file+{os.path.join(data, f'{name}.{seed}.dat')}"]
    if random_init:
        command += [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    with open(log, "w") as handle:
        subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                       cwd=ROOT)
    with open(log) as handle:
        passed = any(text.rstrip("\n") == f"PASS {name}" for text in handle)
    return name, seed, passed, time.time() - start


def read_exclusions():
    """Each rule names a file, a kind and the first line of a block, which runs to its end"""
    rules = []
    with open(EXCLUSIONS) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 4 or fields[1] not in ("line", "branch", "all") or not fields[3]:
                sys.exit(f"coverage: {EXCLUSIONS}:{number} needs a file, a kind, a first line and a reason")
            path, kind, anchor, _ = fields
            with open(os.path.join(ROOT, path)) as source:
                lines = source.read().split("\n")
            starts = [index for index, code in enumerate(lines) if code.strip() == anchor]
            if len(starts) != 1:
                sys.exit(f"coverage: {EXCLUSIONS}:{number} matches {len(starts)} lines of {path}")
            first = starts[0]
            indent = len(lines[first]) - len(lines[first].lstrip())
            last = first
            for index in range(first + 1, len(lines)):
                code = lines[index]
                if not code.strip():
                    continue
                if len(code) - len(code.lstrip()) <= indent:
                    closing = code.strip().startswith("end") and "else" not in code
                    last = index if closing and last > first else last
                    break
                last = index
            rules.append((path, first + 1, last + 1, kind))
    return rules


def excluded(rules, path, line, kind):
    return any(path == rule_path and first <= line <= last and rule_kind in ("all", kind)
               for rule_path, first, last, rule_kind in rules)


def parse_points(merged):
    """Sum the counts of every point over the instances that share its source position"""
    points = collections.defaultdict(int)
    for text in open(merged, errors="replace"):
        match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        path = os.path.relpath(os.path.abspath(os.path.join(ROOT, fields["f"])), ROOT)
        page = fields.get("page", "").split("/")[0]
        key = (page, path, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""),
               fields.get("S", ""))
        points[key] += int(match.group(2))
    return points


def line_set(span, line):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def report(points, rules):
    # Collect lines, branches and cover points of the RTL
    lines = collections.defaultdict(lambda: collections.defaultdict(bool))
    branches = collections.defaultdict(lambda: collections.defaultdict(bool))
    covers = {}
    dropped = collections.Counter()
    for (page, path, line, column, comment, span), count in points.items():
        if not path.startswith("rtl/"):
            continue
        if page == "v_user":
            covers[f"{path}:{line} {comment}"] = count
        elif page == "v_line":
            for number in line_set(span, line):
                if excluded(rules, path, number, "line"):
                    dropped["line"] += 1
                    continue
                lines[path][number] |= count > 0
        elif page == "v_branch":
            if excluded(rules, path, line, "branch"):
                dropped["branch"] += 1
                continue
            branches[path][(line, column, comment)] |= count > 0

    # Total per unit
    units = sorted({path.split("/")[1] for path in list(lines) + list(branches)})
    total = [0, 0, 0, 0]
    print(f"{'unit':<10} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    for unit in units:
        hit = [0, 0, 0, 0]
        for path in lines:
            if path.split("/")[1] == unit:
                hit[0] += sum(lines[path].values())
                hit[1] += len(lines[path])
        for path in branches:
            if path.split("/")[1] == unit:
                hit[2] += sum(branches[path].values())
                hit[3] += len(branches[path])
        total = [a + b for a, b in zip(total, hit)]
        print(f"{unit:<10} {hit[0]:>7}/{hit[1]:<7} {percent(hit[0], hit[1]):>6.1f}% "
              f"{hit[2]:>7}/{hit[3]:<7} {percent(hit[2], hit[3]):>6.1f}%")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':<10} {total[0]:>7}/{total[1]:<7} {line_total:>6.1f}% "
          f"{total[2]:>7}/{total[3]:<7} {branch_total:>6.1f}%")
    print(f"coverage: {dropped['line']} lines and {dropped['branch']} branches excluded "
          f"by {os.path.relpath(EXCLUSIONS, ROOT)}")

    # List cover points
    missed = [name for name, count in covers.items() if count == 0]
    for name, count in sorted(covers.items()):
        print(f"cover {'HIT ' if count else 'MISS'} {count:>9} {name}")
    print(f"coverage: {len(covers) - len(missed)} of {len(covers)} cover points hit")
    return line_total, branch_total, missed, lines, branches


def read_known_misses():
    known = {}
    if os.path.exists(KNOWN_MISSES):
        with open(KNOWN_MISSES) as listing:
            for line in listing:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason
    return known


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


def write_misses(path, lines, branches):
    with open(path, "w") as handle:
        for source in sorted(set(lines) | set(branches)):
            for number, hit in sorted(lines[source].items()):
                if not hit:
                    handle.write(f"{source}:{number} line\n")
            for (number, column, comment), hit in sorted(branches[source].items()):
                if not hit:
                    handle.write(f"{source}:{number}:{column} branch {comment}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--data", help="folder of per-test data files, default OUT/data")
    parser.add_argument("--no-run", action="store_true",
                        help="merge the data files already written, for example by "
                             "make -f dv/tests.mk TB_COVERAGE=1 run")
    parser.add_argument("--random-init", action="store_true",
                        help="start every flop and RAM word from random values chosen by the seed")
    args = parser.parse_args()
    start = time.time()
    tb_dir = os.path.join(args.out, "tb")
    data = args.data or os.path.join(args.out, "data")
    logs = os.path.join(args.out, "logs")
    merged = os.path.join(args.out, "merged.dat")
    failed = []
    known = known_issues()
    for folder in (args.out, data, logs):
        os.makedirs(folder, exist_ok=True)

    if not args.no_run:
        # Build the testbench with coverage
        print(f"coverage: building the testbench in {os.path.relpath(tb_dir, ROOT)}", flush=True)
        build = subprocess.run(["make", "-s", "-f", "dv/tests.mk", f"TB_DIR={tb_dir}", "TB_COVERAGE=1",
                                f"TB_RANDOM_INIT={'1' if args.random_init else ''}", "tb-build"],
                               cwd=ROOT)
        if build.returncode:
            sys.exit("coverage: FAIL, the testbench did not build")
        print(f"coverage: built after {time.time() - start:.0f} s", flush=True)

        # Run every listed test
        for stale in glob.glob(os.path.join(data, "*.dat")):
            os.remove(stale)
        binary = os.path.join(tb_dir, "obj", "Vbsp_tb_top")
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            runs = [pool.submit(run_test, binary, data, logs, name, seed, args.random_init)
                    for name, seed in tests()]
            for run in concurrent.futures.as_completed(runs):
                name, seed, passed, seconds = run.result()
                note = "" if passed or name not in known else " (known issue)"
                print(f"{'PASS' if passed else 'FAIL'} {name} seed {seed} in {seconds:.0f} s{note}",
                      flush=True)
                if not passed and name not in known:
                    failed.append(name)

    # Merge the data of every test
    inputs = sorted(glob.glob(os.path.join(data, "*.dat")))
    absent = [f"{name}.{seed}" for name, seed in tests()
              if not os.path.exists(os.path.join(data, f"{name}.{seed}.dat"))]

    # A listed known issue that stops at an assertion writes no data, which is reported only
    absent_known = [run for run in absent if run.rsplit(".", 1)[0] in known]
    absent = [run for run in absent if run not in absent_known]
    if absent_known:
        print(f"coverage: no data from {len(absent_known)} known issues ({' '.join(absent_known)})",
              flush=True)
    print(f"coverage: merging {len(inputs)} data files from {os.path.relpath(data, ROOT)}", flush=True)
    if not inputs:
        sys.exit("coverage: FAIL, no data files to merge")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True, cwd=ROOT)
    subprocess.run(["verilator_coverage", "--write-info", merged[:-4] + ".info", merged],
                   check=True, cwd=ROOT)

    # Check the totals against the target
    line_total, branch_total, missed, lines, branches = report(parse_points(merged), read_exclusions())
    write_misses(os.path.join(args.out, "missed.txt"), lines, branches)
    print(f"coverage: uncovered lines and branches listed in {os.path.relpath(args.out, ROOT)}/missed.txt")
    print(f"coverage: finished in {time.time() - start:.0f} s")
    problems = []
    if line_total < TARGET:
        problems.append(f"line coverage {line_total:.1f}% is below {TARGET:.0f}%")
    if branch_total < TARGET:
        problems.append(f"branch coverage {branch_total:.1f}% is below {TARGET:.0f}%")
    # Cover points are named by file, line and label, and listed by label
    known = read_known_misses()
    missed_labels = [name.split()[-1] for name in missed]
    for label in missed_labels:
        if label in known:
            print(f"coverage: cover point {label} not hit, listed as a known issue: {known[label]}")
    for label in known:
        if label not in missed_labels:
            print(f"coverage: cover point {label} is listed as a known miss but was hit or does not exist")
    unlisted = [name for name in missed if name.split()[-1] not in known]
    if unlisted:
        problems.append(f"{len(unlisted)} cover points not hit ({' '.join(unlisted)})")
    if failed:
        problems.append(f"{len(failed)} tests failed ({' '.join(failed)})")
    if absent:
        problems.append(f"{len(absent)} listed tests wrote no data ({' '.join(absent)})")
    for problem in problems:
        print(f"coverage: FAIL, {problem}")
    if not problems:
        print("coverage: PASS")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
