#!/usr/bin/env python3
"""RTL line and branch coverage of the shipped builds under Verilator, and the test plan's
cover points. Builds one image per suite and build, runs every test of make test but those
that cov/tests.txt leaves out, merges their data with verilator_coverage, applies
cov/exclusions.txt and compares with the target."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
METRICS = ("line", "branch")
TARGET_LINE = re.compile(r"^TARGET\s+(\S+)\s+(\S+)\s+(\S+)\s+(PASS|MISS)\s*$")
SUMMARY_LINE = re.compile(r"^\s*(\w+)\s*:\s*([0-9.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
POINT_KINDS = ("block", "case", "if", "else", "elsif", "cond_then", "cond_else")


def fail(message):
    sys.exit(f"coverage: {message}")


def rows(path, fields):
    """Lines of a ' | '-separated list, with comments and blank lines left out."""
    result = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in raw.split(" | ")]
        if len(parts) != fields or not all(parts):
            fail(f"{path}:{number}: unparsed line, expected {fields} fields separated by ' | '")
        result.append((f"{path}:{number}", parts))
    return result


# tests, as dv/run_tests.py reads them
class Test:
    def __init__(self, suite, name, seed, build, plusargs):
        self.suite, self.name, self.seed, self.build, self.plusargs = (suite, name, seed, build,
                                                                        plusargs)
        self.status, self.reason, self.cpu, self.wall = "NOT RUN", "", 0.0, 0.0

    @property
    def ident(self):
        return f"{self.suite}/{self.name}"

    @property
    def image(self):
        return (self.suite, self.build)


def read_suite(suite):
    is_top = suite == "top"
    path = Path("dv/top/tests.txt") if is_top else Path("dv/unit") / suite / "tests.txt"
    if not path.exists():
        fail(f"no {path}")
    tests = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        # a unit test may name a build after its seed, as in dv/run_tests.py
        fixed = 3 if is_top or len(words) > 2 and not words[2].startswith("+") else 2
        if len(words) < fixed or not words[1].isdigit():
            fail(f"{path}:{number}: unparsed line")
        tests[words[0]] = Test(suite, words[0], words[1], words[2] if fixed == 3 else "unit",
                               words[fixed:])
    return tests


def read_selection(suites_path, left_out_path):
    """Every test of the suites of make test, and those of them that make coverage leaves out,
    with the reasons."""
    suites = [line.split("#", 1)[0].strip() for line in suites_path.read_text().splitlines()]
    tests = [test for entry in suites if entry for test in read_suite(Path(entry).name).values()]
    idents = {test.ident for test in tests}
    left_out = {}
    for where, (ident, reason) in rows(left_out_path, 2):
        if ident not in idents:
            fail(f"{where}: no test {ident}")
        left_out[ident] = reason
    return [test for test in tests if test.ident not in left_out], left_out


def expand_list(path, seen=None):
    """Source files named by a file list and the lists it includes."""
    seen = [] if seen is None else seen
    words = shlex.split(Path(path).read_text(), comments=True)
    index = 0
    while index < len(words):
        if words[index] == "-f":
            expand_list(words[index + 1], seen)
            index += 1
        elif not words[index].startswith(("-", "+")):
            seen.append(words[index])
        index += 1
    return seen


def run_logged(command, log_path, timeout):
    """Exit code (None on a time-out), wall seconds and CPU seconds of the command and all its
    children."""
    started = time.monotonic()
    with open(log_path, "a") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        code, usage = None, None
        while time.monotonic() - started < timeout:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            time.sleep(0.1)
        else:
            os.killpg(process.pid, signal.SIGKILL)
            _, _, usage = os.wait4(process.pid, 0)
        process.returncode = -1 if code is None else code
    return code, time.monotonic() - started, usage.ru_utime + usage.ru_stime


def judge(code, log_path, data_path, timeout):
    """As dv/run_tests.py judges a test, and a Verilator error or missing data fails too."""
    lines = [line.strip() for line in log_path.read_text(errors="replace").splitlines()]
    for line in lines:
        if line.startswith("TARGET") and not TARGET_LINE.match(line):
            return "FAIL", f"unparsed target line: {line}"
    failed = [line for line in lines if line.startswith("TEST FAILED")]
    errors = [line for line in lines if line.startswith("%Error")]
    missed = [m.group(1) for m in map(TARGET_LINE.match, lines) if m and m.group(4) == "MISS"]
    if code is None:
        return "TIMEOUT", f"no end after {timeout} s"
    if failed or errors:
        return "FAIL", (failed + errors)[0]
    if code != 0:
        return "FAIL", f"exit code {code}"
    if lines.count("TEST PASSED") != 1:
        return "FAIL", f"'TEST PASSED' printed {lines.count('TEST PASSED')} times"
    if missed:
        return "FAIL", "target missed: " + ", ".join(missed)
    if not data_path.exists() or data_path.stat().st_size == 0:
        return "FAIL", "no coverage data written"
    return "PASS", ""


def build_and_run(args, tests, builds):
    """Builds each image with part of the jobs, and runs each test as soon as its image is
    there. Every build and test holds job slots, so no more than --jobs run at once."""
    for folder in ("lists", "logs", "data"):
        shutil.rmtree(args.out / folder, ignore_errors=True)
        (args.out / folder).mkdir(parents=True)
    # The top-level images take longest and most tests wait on them, so they start first,
    # each compiling on a quarter of the jobs; a unit bench compiles on one.
    images = sorted({test.image for test in tests}, key=lambda image: (image[0] != "top", image))
    slots = threading.Semaphore(args.jobs)
    slot_lock = threading.Lock()
    built = {}
    ready = {image: threading.Event() for image in images}

    def build(image):
        suite, build_name = image
        build_jobs = max(1, args.jobs // 4) if suite == "top" else 1
        lists, params = builds[build_name] if suite == "top" else \
            ([], builds[build_name][1] if build_name in builds else [])
        tb_list = args.tb if suite == "top" else f"dv/unit/{suite}/tb.f"
        file_list = args.out / "lists" / f"{suite}_{build_name}.f"
        file_list.write_text("".join(f"-f {name}\n" for name in lists + [tb_list]))
        # The image folder sits below obj/, because the generated makefile also looks in the
        # folder above it for sources and would make 'default' out of a default.f there.
        folder = args.out / "obj" / f"{suite}_{build_name}"
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        options = [args.options] + ([] if suite == "top" else [args.unit_options])
        command = ["verilator"] + [word for name in options for word in ("-f", name)] + [
                   "-f", str(file_list),
                   "--top-module", "tb_top" if suite == "top" else "tb", "-Mdir", str(folder),
                   "-o", "sim", "-j", str(build_jobs)] + [f"-G{param}" for param in params]
        log = args.out / "logs" / f"build_{suite}_{build_name}.log"
        log.unlink(missing_ok=True)
        with slot_lock:
            for _ in range(build_jobs):
                slots.acquire()
        try:
            code, wall, cpu = run_logged(command, log, args.timeout)
        finally:
            for _ in range(build_jobs):
                slots.release()
        good = code == 0 and (folder / "sim").exists()
        built[image] = (good, folder / "sim", cpu, wall)
        print(f"{'BUILT' if good else 'FAIL '} {suite}/{build_name} ({wall:.0f} s, {cpu:.0f} s "
              f"CPU)" + ("" if good else f", see {log}"), flush=True)
        ready[image].set()

    def run(test):
        ready[test.image].wait()
        good, binary, _, _ = built[test.image]
        if not good:
            test.status, test.reason = "BUILD_ERROR", "image does not build"
            return test
        log = args.out / "logs" / f"{test.suite}_{test.name}.log"
        data = args.out / "data" / f"{test.suite}_{test.name}.dat"
        log.unlink(missing_ok=True)
        command = [str(binary), f"+verilator+seed+{test.seed}",
                   f"+verilator+coverage+file+{data}"]
        # the simulator's random two-state start of a module: Verilator randomizes every start
        if any(word.startswith("+random_state=") for word in test.plusargs):
            command.append("+verilator+rand+reset+2")
        with slots:
            code, test.wall, test.cpu = run_logged(command + test.plusargs, log, args.timeout)
        test.status, test.reason = judge(code, log, data, args.timeout)
        if test.status != "PASS":
            test.reason += f" ({log})"
        return test

    started = time.time()
    # a thread per build and test, so that tests of a built image never wait behind others
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(images) + len(tests)) as pool:
        builders = [pool.submit(build, image) for image in images]
        runs = [pool.submit(run, test) for test in tests]
        for done in concurrent.futures.as_completed(runs):
            test = done.result()
            if test.status == "PASS":
                print(f"PASS  {test.ident} ({test.wall:.1f} s, {test.cpu:.1f} s CPU)", flush=True)
            else:
                print(f"FAIL  {test.ident}: {test.status.lower()}, {test.reason}", flush=True)
        for builder in builders:
            builder.result()
    finished = time.time()
    with open(args.out / "results.tsv", "w") as results:
        results.write(f"time\t{started}\t{finished}\n")
        for image, (good, _, cpu, wall) in sorted(built.items()):
            results.write(f"build\t{'/'.join(image)}\t{'BUILT' if good else 'FAIL'}\t{cpu:.1f}\t"
                          f"{wall:.1f}\n")
        for test in tests:
            results.write(f"test\t{test.ident}\t{test.status}\t{test.cpu:.1f}\t{test.wall:.1f}\t"
                          f"{test.reason}\n")
    return built, started, finished


def read_results(out, tests):
    """Statuses and times of the last run in --out, to report again without running."""
    path = out / "results.tsv"
    if not path.exists():
        fail(f"no {path}: run the tests first")
    by_ident = {test.ident: test for test in tests}
    built, started, finished = {}, None, None
    for raw in path.read_text().splitlines():
        words = raw.split("\t")
        if words[0] == "time" and len(words) == 3:
            started, finished = float(words[1]), float(words[2])
        elif words[0] == "build" and len(words) == 5:
            built[tuple(words[1].split("/"))] = (words[2] == "BUILT", None, float(words[3]),
                                                 float(words[4]))
        elif words[0] == "test" and len(words) == 6:
            if words[1] in by_ident:
                test = by_ident.pop(words[1])
                test.status, test.cpu, test.wall, test.reason = (words[2], float(words[3]),
                                                                 float(words[4]), words[5])
        else:
            fail(f"{path}: unparsed line: {raw}")
    if by_ident or started is None:
        fail(f"{path} does not hold this selection: " + ", ".join(sorted(by_ident)[:5]))
    return built, started, finished


# coverage data
def read_points(path):
    """(fields, count) of every point of a verilator_coverage data file."""
    lines = Path(path).read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{path}: not a coverage data file")
    points = []
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            out.write("C '" + "".join(f"\x01{k}\x02{v}" for k, v in fields.items())
                      + f"' {count}\n")


def location(fields):
    """A point by its place in the source, the same in every instance and parameter set."""
    return (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields["o"])


def line_set(text):
    lines = set()
    for part in filter(None, (text or "").split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def collapse(points):
    """One point per source location, hit if any instance of it was hit."""
    merged = {}
    for fields, count in points:
        key = location(fields)
        if key not in merged:
            merged[key] = [count, line_set(fields.get("S"))]
        else:
            merged[key][0] += count
            merged[key][1] |= line_set(fields.get("S"))
    result = {}
    for key, (count, lines) in merged.items():
        fields = {"f": key[0], "l": str(key[1]), "n": str(key[2]), "t": key[3],
                  "page": f"v_{key[3]}/{Path(key[0]).stem}", "o": key[4]}
        if lines:
            fields["S"] = ",".join(str(line) for line in sorted(lines))
        fields["h"] = Path(key[0]).stem
        result[key] = (fields, count)
    return result


def source_line(path, number, cache={}):
    if path not in cache:
        cache[path] = Path(path).read_text(errors="replace").splitlines()
    lines = cache[path]
    return lines[number - 1].strip() if 0 < number <= len(lines) else None


def read_exclusions(path):
    rules = []
    for where, (glob, kind, text, reason) in rows(path, 4):
        if kind not in POINT_KINDS + ("*",):
            fail(f"{where}: the point must be one of {', '.join(POINT_KINDS)} or *")
        rules.append({"where": where, "glob": glob, "kind": kind, "text": text,
                      "reason": reason, "matched": []})
    return rules


def excluded_by(fields, rules):
    for rule in rules:
        if (fnmatch.fnmatch(fields["f"], rule["glob"]) and rule["kind"] in ("*", fields["o"])
                and rule["text"] in ("*", source_line(fields["f"], int(fields["l"])))):
            return rule
    return None


def ends_in_return(fields):
    """Verilator 5.052 counts an if, else or case item after its last statement, so it never
    counts one that ends in a return. Such points stay in the figures and are listed apart.
    The last statement may span several lines, so the lines are read back from the last one
    to the end of the statement before it."""
    lines = sorted(line_set(fields.get("S")), reverse=True)
    if fields["o"] not in ("if", "else", "elsif", "case"):
        return False
    for number in lines:
        text = source_line(fields["f"], number) or ""
        if number != lines[0] and text.endswith(";"):
            return False
        if re.search(r"\breturn\b", text):
            return True
    return False


def summary(path):
    """Line and branch figures of a data file as verilator_coverage counts them."""
    result = subprocess.run(["verilator_coverage", "--report", "summary", str(path)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"verilator_coverage --report summary {path}: {result.stderr.strip()}")
    figures = {}
    for line in result.stdout.splitlines()[1:]:
        match = SUMMARY_LINE.match(line)
        if not match:
            fail(f"unparsed line in the summary of {path}: {line}")
        figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    if not all(metric in figures for metric in METRICS):
        fail(f"no line and branch figures in the summary of {path}")
    return figures


def percent(hit, total):
    """No points at all read as 0%, so that a run without data never meets the target."""
    return 100.0 * hit / total if total else 0.0


def figure_text(hit, total):
    return f"{percent(hit, total):5.1f}% ({hit}/{total})" if total else "no points"


# cover points of the test plan
def cover_bins(points):
    """Hit counts of the covergroup bins by group.coverpoint.bin and of the bound checkers'
    cover properties by module.label, each summed over instances."""
    bins = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "covergroup":
            group = fields["page"].split("/", 1)[-1].replace("__vlAnonCG_", "")
            bins[f"{group}.{fields['h'].split('.', 1)[-1]}"] += count
        elif fields.get("t") == "user" and fields.get("page", "").startswith("v_user/"):
            bins[f"{fields['page'].split('/', 1)[-1]}.{fields['o']}"] += count
    return bins


def check_cover_points(path, bins):
    """Each plan point hit when every bin of each of its patterns was hit."""
    results = []
    for where, (group, point, patterns) in rows(path, 3):
        missing = []
        for pattern in patterns.split():
            names = [name for name in bins if fnmatch.fnmatchcase(name, pattern)]
            if not names:
                missing.append(f"{pattern} (no such bin)")
            missing += sorted(name for name in names if bins[name] == 0)
        results.append((f"{group}: {point}", missing))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", nargs=3, action="append", default=[],
                        metavar=("NAME", "LISTS", "PARAMS"),
                        help="shipped build: name, file lists, overrides name=value")
    parser.add_argument("--tb", default="dv/top/tb.f", help="top-level testbench file list")
    parser.add_argument("--options", default="cov/verilator.f")
    parser.add_argument("--unit-options", default="cov/verilator_unit.f")
    parser.add_argument("--exclusions", type=Path, default=Path("cov/exclusions.txt"))
    parser.add_argument("--cover-points", type=Path, default=Path("cov/cover_points.txt"))
    parser.add_argument("--known-misses", type=Path, default=Path("cov/known_misses.txt"))
    parser.add_argument("--suites", type=Path, default=Path("dv/suites.txt"))
    parser.add_argument("--tests", type=Path, default=Path("cov/tests.txt"),
                        help="tests left out, with the reasons")
    parser.add_argument("--known-issues", type=Path, default=Path("dv/known_issues.txt"))
    parser.add_argument("--out", type=Path, default=Path("build/coverage"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds a build or test")
    parser.add_argument("--report-only", action="store_true",
                        help="report again on the data of the last run in --out")
    args = parser.parse_args()

    for program in ("verilator", "verilator_coverage"):
        if not shutil.which(program):
            fail(f"{program} is not on PATH")
    builds = {name: (lists.split(), params.split()) for name, lists, params in args.build}
    tests, args.left_out = read_selection(args.suites, args.tests)
    args.issues = {}
    if args.known_issues.exists():
        lines = args.known_issues.read_text().splitlines()
        args.issues = dict(line.split(None, 1) for line in lines
                           if line.strip() and not line.startswith("#"))
    for test in tests:
        if test.build != "unit" and test.build not in builds:
            fail(f"{test.ident}: unknown build {test.build}")
    rules = read_exclusions(args.exclusions)
    known = {}
    if args.known_misses.exists():
        known = {metric: (best, reason) for _, (metric, best, reason) in
                 rows(args.known_misses, 3)}
    args.out.mkdir(parents=True, exist_ok=True)
    if args.report_only:
        built, started, finished = read_results(args.out, tests)
    else:
        built, started, finished = build_and_run(args, tests, builds)
    return report(args, tests, builds, built, rules, known, started, finished)


def report(args, tests, builds, built, rules, known, started, finished):
    passed = [test for test in tests if test.status == "PASS"]
    problems = [f"{test.ident} {test.status.lower()}: {test.reason}" for test in tests
                if test.status != "PASS" and test.ident not in args.issues]
    lines = [f"{len(passed)} of the {len(tests) + len(args.left_out)} tests of make test "
             f"counted; builds and tests took {finished - started:.0f} s wall, "
             f"{sum(b[2] for b in built.values()) + sum(t.cpu for t in tests):.0f} s CPU "
             f"({sum(b[2] for b in built.values()):.0f} s of it building)"]
    lines += [f"  {problem}" for problem in problems]
    lines += [f"  known issue, not counted: {test.ident} {test.status.lower()}: "
              f"{args.issues[test.ident]}" for test in tests
              if test.status != "PASS" and test.ident in args.issues]
    lines += [f"  left out: {ident}: {reason}" for ident, reason in args.left_out.items()]

    # The measured points are the RTL points of the shipped builds' images, as the data of
    # their top-level tests lists them; unit benches add hits to those points only.
    compiled = {name for lists, _ in builds.values() for file_list in lists
                for name in expand_list(file_list) if name.startswith("rtl/")}
    data = {test.ident: read_points(args.out / "data" / f"{test.suite}_{test.name}.dat")
            for test in passed}
    build_of = {test.ident: test.build for test in passed}
    shipped, own = {}, defaultdict(set)
    for name in builds:
        top = [ident for ident in data if ident.startswith("top/") and build_of[ident] == name]
        if not top:
            problems.append(f"no passing top-level test of the {name} build, so no data on it")
        for ident in top:
            found = collapse([(f, c) for f, c in data[ident]
                              if f["f"] in compiled and f["t"] in METRICS])
            shipped.update(found)
            own[name].update(found)
    merged = args.out / "merged.dat"
    merged.unlink(missing_ok=True)
    if passed:
        command = ["verilator_coverage", "--write", str(merged)]
        command += [str(args.out / "data" / f"{t.suite}_{t.name}.dat") for t in passed]
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode or not merged.exists():
            fail("verilator_coverage could not merge the data")
    points = read_points(merged) if passed else []
    hits = collapse([(f, c) for f, c in points if f["f"] in compiled and f["t"] in METRICS])
    unit_only = [key for key in hits if key not in shipped]
    measured = {key: (fields, hits[key][1]) for key, (fields, _) in shipped.items()}

    for rule in rules:
        rule["matched"] = []
    kept = []
    for key, (fields, count) in sorted(measured.items()):
        rule = excluded_by(fields, rules)
        if rule:
            rule["matched"].append((fields, count))
        else:
            kept.append((fields, count))
    for rule in rules:
        whole_files = rule["kind"] == "*" and rule["text"] == "*"
        if whole_files and any(fnmatch.fnmatch(name, rule["glob"]) for name in compiled):
            continue
        if not rule["matched"]:
            problems.append(f"exclusion {rule['where']} matches nothing")

    # figures, per unit folder and in total, as verilator_coverage counts them
    (args.out / "units").mkdir(exist_ok=True)
    for old in (args.out / "units").glob("*.dat"):
        old.unlink()
    units = defaultdict(list)
    for fields, count in kept:
        units[fields["f"].split("/")[1]].append((fields, count))
    figures = {}
    for unit, unit_points in sorted(units.items()):
        write_points(args.out / "units" / f"{unit}.dat", unit_points)
        figures[unit] = summary(args.out / "units" / f"{unit}.dat")
    total_path = args.out / "rtl.dat"
    write_points(total_path, kept)
    total = summary(total_path) if kept else {metric: (0, 0) for metric in METRICS}
    # each build alone: its own points, hit by its top-level tests and the unit benches
    alone = {}
    for name in builds:
        hit = collapse([(f, c) for ident in data if build_of[ident] in (name, "unit")
                        for f, c in data[ident] if f["f"] in compiled and f["t"] in METRICS])
        write_points(args.out / "units" / f"build_{name}.dat",
                     [(shipped[key][0], hit[key][1] if key in hit else 0)
                      for key in sorted(own[name]) if not excluded_by(shipped[key][0], rules)])
        alone[name] = summary(args.out / "units" / f"build_{name}.dat") if own[name] else \
            {metric: (0, 0) for metric in METRICS}
    shutil.rmtree(args.out / "annotated", ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                    "--annotate-min", "1", str(total_path)], stdout=subprocess.DEVNULL)

    lines += ["", f"{'unit':12} {'line':>22} {'branch':>22}"]
    for unit, figure in sorted(figures.items()):
        lines.append(f"{unit:12} {figure_text(*figure['line']):>22} "
                     f"{figure_text(*figure['branch']):>22}")
    lines.append(f"{'total':12} {figure_text(*total['line']):>22} "
                 f"{figure_text(*total['branch']):>22}")
    for name, figure in alone.items():
        lines.append(f"{name + ' only':12} {figure_text(*figure['line']):>22} "
                     f"{figure_text(*figure['branch']):>22}")
    if unit_only:
        lines.append(f"({len(unit_only)} points of unit benches' parameter sets that no shipped "
                     "build has are left out)")
    lines += ["", "excluded:"]
    for rule in rules:
        where = sorted({f"{f['f']}:{f['l']} {f['o']}" for f, _ in rule["matched"]})
        lines.append(f"  {', '.join(where) or rule['glob']}: {rule['reason']}")
    returns = [f for f, count in kept if count == 0 and ends_in_return(f)]
    if returns:
        counts = ", ".join(f"{sum(1 for f in returns if f['t'] == metric)} {metric}"
                           for metric in METRICS)
        lines += ["", f"not hit, as branches that end in a return, which Verilator 5.052 "
                  f"never counts ({counts}):"]
        lines += [f"  {f['f']}:{f['l']} {f['o']}" for f in returns]

    changed = sorted(name for name in compiled if Path(name).stat().st_mtime > started)
    if changed and not args.report_only:
        problems.append("RTL changed during the run, so the data may not match it: "
                        + ", ".join(changed))

    cover = check_cover_points(args.cover_points, cover_bins(points))
    lines += ["", "cover points of the test plan:"]
    for name, missing in cover:
        lines.append(f"  {'hit ' if not missing else 'MISS'} {name}"
                     + (f": not hit {' '.join(missing)}" if missing else ""))

    # the target, and the known misses
    results = [(metric, percent(*total[metric]) >= TARGET, f"{percent(*total[metric]):.1f}%")
               for metric in METRICS]
    results += [(f"{metric} of the {name} build", percent(*figure[metric]) >= TARGET,
                 f"{percent(*figure[metric]):.1f}%")
                for name, figure in alone.items() for metric in METRICS]
    results += [(f"cover {name}", not missing, "not hit" if missing else "hit")
                for name, missing in cover]
    lines.append("")
    for metric, good, value in results:
        if metric in known and good:
            problems.append(f"{metric} is listed in {args.known_misses} but reaches the target")
        elif metric in known:
            lines.append(f"KNOWN MISS {metric}: {value}, best {known[metric][0]}: "
                         f"{known[metric][1]}")
        elif not good:
            problems.append(f"{metric} misses the target: {value}")
    for metric in set(known) - {metric for metric, _, _ in results}:
        problems.append(f"{args.known_misses}: no metric {metric}")
    for metric in METRICS:
        value = percent(*total[metric])
        lines.append(f"TARGET coverage_{metric} {value:.1f} {TARGET:.0f} "
                     f"{'PASS' if value >= TARGET else 'MISS'}")
    lines += [f"coverage: {problem}" for problem in problems]
    (args.out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n" + "\n".join(lines))
    print(f"\nsummary in {args.out / 'summary.txt'}, annotated RTL in {args.out / 'annotated'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
