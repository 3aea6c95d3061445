#!/usr/bin/env python3
"""Runs the unit and top-level test suites in parallel and judges each test by its log."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

TARGET_LINE = re.compile(r"^TARGET\s+(\S+)\s+(\S+)\s+(\S+)\s+(PASS|MISS)\s*$")


class Test:
    def __init__(self, suite, name, seed, build, plusargs):
        self.suite = suite
        self.name = name
        self.seed = seed
        self.build = build
        self.plusargs = plusargs
        self.status = "FAIL"
        self.reason = ""
        self.seconds = 0.0
        self.targets = []

    @property
    def ident(self):
        return f"{self.suite.name}/{self.name}"


class Suite:
    def __init__(self, name, folder, top, has_build):
        self.name = name
        self.folder = folder
        self.top = top
        self.has_build = has_build
        self.tests = []
        self.problems = []


def read_suite(entry, builds):
    folder = Path("dv") / entry
    is_top = entry == "top"
    suite = Suite(folder.name, folder, "tb_top" if is_top else "tb", is_top)
    for number, raw in enumerate((folder / "tests.txt").read_text().splitlines(), 1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        # A unit test may name a build after its seed, and then takes that build's parameter
        # overrides (not its file lists).
        unit_build = not is_top and len(words) > 2 and not words[2].startswith("+")
        fixed = 3 if is_top or unit_build else 2
        where = f"{folder}/tests.txt:{number}"
        if len(words) < fixed or not words[1].isdigit():
            suite.problems.append(f"{where}: expected name, seed{', build' if is_top else ''}")
            continue
        build = words[2] if fixed == 3 else "unit"
        if build != "unit" and build not in builds:
            suite.problems.append(f"{where}: unknown build {build}")
            continue
        if any(test.name == words[0] for test in suite.tests):
            suite.problems.append(f"{where}: test name {words[0]} used twice")
            continue
        suite.tests.append(Test(suite, words[0], words[1], build, words[fixed:]))
    return suite


def read_known_issues(path):
    known = {}
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2:
            sys.exit(f"{path}:{number}: a known issue needs a reason")
        known[words[0]] = words[1]
    return known


def run_command(command, log_path, timeout):
    started = time.monotonic()
    with open(log_path, "a") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - started


def judge(test, code, log_path, timeout):
    lines = log_path.read_text(errors="replace").splitlines()
    passed = sum(1 for line in lines if line.strip() == "TEST PASSED")
    failed = [line.strip() for line in lines if line.strip().startswith("TEST FAILED")]
    for line in lines:
        if line.startswith("TARGET"):
            match = TARGET_LINE.match(line.strip())
            if not match:
                return "FAIL", f"unparsed target line: {line.strip()}"
            test.targets.append(match.groups())
    if code is None:
        return "TIMEOUT", f"no end after {timeout} s"
    if failed:
        return "FAIL", failed[0]
    if code != 0:
        return "FAIL", f"simulator exit code {code}"
    if passed != 1:
        return "FAIL", f"'TEST PASSED' printed {passed} times"
    missed = [target[0] for target in test.targets if target[3] == "MISS"]
    if missed:
        return "FAIL", "target missed: " + ", ".join(missed)
    return "PASS", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", required=True, help="simulator compile-only command template")
    parser.add_argument("--run", required=True, help="simulator run command template")
    parser.add_argument("--param", required=True, help="template of one parameter override")
    parser.add_argument("--random-state", required=True, help="template for +random_state=MODULE")
    parser.add_argument("--build", nargs=3, action="append", default=[],
                        metavar=("NAME", "LISTS", "PARAMS"),
                        help="top-level build: name, file lists, overrides name=value")
    parser.add_argument("--suites", type=Path, default=Path("dv/suites.txt"))
    parser.add_argument("--known", type=Path, default=Path("dv/known_issues.txt"))
    parser.add_argument("--out", type=Path, default=Path("build/test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a test")
    parser.add_argument("--only", nargs="*", default=[], help="suite/test names to run")
    args = parser.parse_args()

    builds = {name: (lists.split(), params.split()) for name, lists, params in args.build}
    entries = [line.split("#", 1)[0].strip() for line in args.suites.read_text().splitlines()]
    entries = [entry for entry in entries if entry]
    found = ["top"] if Path("dv/top").is_dir() else []
    found += sorted(f"unit/{path.name}" for path in Path("dv/unit").glob("*") if path.is_dir())
    for entry in found:
        if entry not in entries:
            print(f"note: suite dv/{entry} is not in {args.suites}, run anyway")
            entries.append(entry)

    suites = []
    for entry in entries:
        if not (Path("dv") / entry).is_dir():
            print(f"skip: suite dv/{entry} does not exist yet")
        elif not (Path("dv") / entry / "tests.txt").exists():
            suites.append(Suite(Path(entry).name, Path("dv") / entry, "", False))
            suites[-1].problems.append("no tests.txt")
        else:
            suites.append(read_suite(entry, builds))

    tests = [test for suite in suites for test in suite.tests]
    if args.only:
        unknown = set(args.only) - {test.ident for test in tests}
        if unknown:
            sys.exit("no such test: " + ", ".join(sorted(unknown)))
        tests = [test for test in tests if test.ident in args.only]
        suites = [suite for suite in suites if any(test.suite is suite for test in tests)]
    known = read_known_issues(args.known)

    # one compile check per suite and build
    def sources(suite, build):
        out_dir = args.out / suite.name
        out_dir.mkdir(parents=True, exist_ok=True)
        if suite.has_build:
            lists, params = builds[build]
        else:
            lists, params = [], builds[build][1] if build in builds else []
        file_list = out_dir / f"{build}.f"
        file_list.write_text("".join(f"-f {name}\n" for name in lists + [f"{suite.folder}/tb.f"]))
        overrides = []
        for param in params:
            name, value = param.split("=", 1)
            overrides += shlex.split(args.param.format(name=name, value=value))
        return file_list, overrides

    def check(key):
        suite, build = key
        file_list, overrides = sources(suite, build)
        log_path = args.out / suite.name / f"compile_{build}.log"
        log_path.unlink(missing_ok=True)
        command = shlex.split(args.check.format(files=file_list, top=suite.top))
        code, _ = run_command(command + overrides, log_path, args.timeout)
        return key, (code == 0, log_path, file_list, overrides)

    keys = sorted({(test.suite, test.build) for test in tests}, key=lambda k: (k[0].name, k[1]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        compiled = dict(pool.map(check, keys))

    def run(test):
        good, compile_log, file_list, overrides = compiled[(test.suite, test.build)]
        if not good:
            test.status, test.reason = "BUILD_ERROR", f"suite does not compile, see {compile_log}"
            return test
        log_path = args.out / test.suite.name / f"{test.name}.log"
        log_path.unlink(missing_ok=True)
        options = []
        plusargs = []
        for word in test.plusargs:
            if word.startswith("+random_state="):
                module = word.split("=", 1)[1]
                options += shlex.split(args.random_state.format(module=module, seed=test.seed))
            plusargs.append(word)
        cache = args.out / test.suite.name / f"cache_{test.build}"
        command = shlex.split(args.run.format(files=file_list, top=test.suite.top, seed=test.seed,
                                              cache=cache))
        code, test.seconds = run_command(command + overrides + options + plusargs, log_path,
                                         args.timeout)
        test.status, test.reason = judge(test, code, log_path, args.timeout)
        if test.status != "PASS":
            test.reason += f" ({log_path})"
        return test

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for done in concurrent.futures.as_completed([pool.submit(run, test) for test in tests]):
            test = done.result()
            if test.status == "PASS":
                print(f"PASS  {test.ident} ({test.seconds:.0f} s)", flush=True)
            elif test.ident in known:
                print(f"KNOWN {test.ident}: {test.status.lower()}, {test.reason}", flush=True)
            else:
                print(f"FAIL  {test.ident}: {test.status.lower()}, {test.reason}", flush=True)

    # results
    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "results.tsv", "w") as results:
        for test in tests:
            results.write(f"{test.ident}\t{test.status}\t{test.reason}\n")
    with open(args.out / "targets.txt", "w") as targets:
        for test in tests:
            for target in test.targets:
                targets.write(f"{test.ident} " + " ".join(target) + "\n")
    if any(test.targets for test in tests):
        print("\ntargets (test, name, measured, limit, result):")
        print((args.out / "targets.txt").read_text(), end="")

    problems = [f"{suite.folder}: {problem}" for suite in suites for problem in suite.problems]
    for problem in problems:
        print(f"FAIL  {problem}")
    listed_pass = [t.ident for t in tests if t.status == "PASS" and t.ident in known]
    known_fail = [t for t in tests if t.status != "PASS" and t.ident in known]
    passed = sum(1 for test in tests if test.status == "PASS")
    failed = sum(1 for t in tests if t.status != "PASS" and t.ident not in known) + len(problems)
    if not tests:
        print("no test ran")
    print()
    for ident in listed_pass:
        print(f"note: {ident} is listed as a known issue but passed")
    print(f"{len(known_fail)} known issues failed as listed, {len(listed_pass)} listed passed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
