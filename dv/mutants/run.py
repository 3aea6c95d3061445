#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of rtl/ and runs the row's test against it.

A mutant is killed when its test fails, the cycle watchdog included. A build error or a
wall-clock time-out is no kill, and neither is a test that already fails on the design. A row
that names the check that must catch it (last column) is killed only when the test's first
failure line contains that text.
"""

import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

from draw import read_table

ROOT = Path(__file__).resolve().parents[2]


def run_tests(runner, workdir, out, tests):
    command = shlex.split(runner) + ["--jobs", "1", "--known", str(out / "no_known_issues"),
                                     "--out", str(out), "--only"] + tests
    with open(out.parent / f"{out.name}.log", "w") as log:
        subprocess.run(command, cwd=workdir, stdout=log, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL)
    results = {}
    results_file = out / "results.tsv"
    if results_file.exists():
        for line in results_file.read_text().splitlines():
            ident, status, reason = line.split("\t", 2)
            results[ident] = (status, reason)
    return results


def apply(row, root, folder):
    """Copies rtl/ into the mutant's folder, links the testbench and twin checkers, and changes the row's line there."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(root / "rtl", folder / "rtl")
    (folder / "dv").symlink_to(root / "dv")
    (folder / "formal").symlink_to(root / "formal")
    path = folder / row["file"]
    if not path.exists():
        return "line gone: no file"
    lines = path.read_text().split("\n")
    number = int(row["line"])

    def code(line):
        return line.split("//", 1)[0].strip()

    # A deliberate test bug may span consecutive lines, written with a literal \n between them.
    olds = row["old"].split("\\n")
    news = row["new"].split("\\n")

    def fits(start):
        return start + len(olds) <= len(lines) and all(
            code(lines[start + offset]) == text for offset, text in enumerate(olds))

    if not (0 < number <= len(lines) and fits(number - 1)):
        matches = [index + 1 for index in range(len(lines)) if fits(index)]
        if len(matches) != 1:
            return "line gone" if not matches else "line not unique"
        number = matches[0]
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    comment = line[len(line.split("//", 1)[0]):]
    first = indent + news[0] + (" " + comment.lstrip() if comment else "")
    lines[number - 1:number - 1 + len(olds)] = [first] + [indent + text for text in news[1:]]
    path.write_text("\n".join(lines))
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runner", required=True, help="test runner command, without --out")
    parser.add_argument("--root", type=Path, default=ROOT, help="checkout that holds rtl/ and dv/")
    parser.add_argument("--table", type=Path, default=ROOT / "dv/mutants/table.tsv")
    parser.add_argument("--units", type=Path, help="file of units whose rows run (CI)")
    parser.add_argument("--only", nargs="*", default=[], help="row ids to run")
    parser.add_argument("--out", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.units:
        units = [line.split("#", 1)[0].strip() for line in args.units.read_text().splitlines()]
        units = [unit for unit in units if unit]
        if not units:
            print(f"skipped: no unit is listed in {args.units}, so no mutant runs")
            return 0
        for unit in units:
            if not any(row["unit"] == unit for row in rows):
                print(f"FAIL  unit {unit} is listed in {args.units} but has no row in the table")
                return 1
        rows = [row for row in rows if row["unit"] in units]
    if args.only:
        unknown = sorted(set(args.only) - {row["id"] for row in rows})
        if unknown:
            print(f"FAIL  no row {', '.join(unknown)} in {args.table}")
            return 1
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print(f"FAIL  no mutant to run in {args.table}")
        return 1

    # Each test must pass on the design before its mutants can count as killed.
    out = args.out.resolve()
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    tests = sorted({row["test"] for row in rows})
    root = args.root.resolve()

    def check_baseline(test):
        folder = out / "baseline" / test.replace("/", "_")
        folder.mkdir(parents=True)
        return test, run_tests(args.runner, root, folder / "test", [test]).get(test, ("", ""))[0]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = dict(pool.map(check_baseline, tests))

    def run(row):
        if baseline.get(row["test"]) != "PASS":
            return row, "not run", f"{row['test']} does not pass on the design"
        folder = out / row["id"]
        problem = apply(row, root, folder)
        if problem:
            return row, problem, ""
        status, reason = run_tests(args.runner, folder, folder / "test",
                                   [row["test"]]).get(row["test"], ("", ""))
        verdict = {"PASS": "survived", "FAIL": "killed", "TIMEOUT": "time-out",
                   "BUILD_ERROR": "build error"}.get(status, "no result")
        caught_by = row.get("caught_by", "")
        if verdict == "killed" and caught_by:
            if caught_by not in reason:
                return row, "caught elsewhere", reason
            return row, verdict, f"caught by {caught_by}"
        return row, verdict, ""

    counts = {}
    unwaived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, note in pool.map(run, rows):
            waiver = row.get("waiver", "")
            if verdict == "survived" and waiver:
                verdict = "survived, waived"
                note = waiver
            counts[verdict] = counts.get(verdict, 0) + 1
            if verdict not in ("killed", "survived, waived"):
                unwaived += 1
            text = f"{row['id']} {verdict:16} {row['unit']}/{row['operator']} {row['file']}:{row['line']}"
            print(text + f" ({row['test']})" + (f": {note}" if note else ""), flush=True)

    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    return 1 if unwaived else 0


if __name__ == "__main__":
    sys.exit(main())
