#!/usr/bin/env python3
"""Runs every SymbiYosys task of the proofs, or the simulation twins, and judges each property."""

import argparse
import concurrent.futures
import csv
import io
import os
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

# unit testbench runs that carry the twins: suite, checker lists, test and plusargs
TWIN_RUNS = [
    # the tracker's twin is in its unit testbench's own file list
    ("np_tracker", [], "expiry", 7, ["+test=expiry"]),
    ("np_tracker", [], "quarantine", 9, ["+test=quarantine"]),
    ("np_tracker", [], "random", 13, ["+test=random"]),
    ("xlat", ["formal/sim/nk_xlat_formal_chk.sv"], "track", 7, ["+test=track"]),
    ("xlat", ["formal/sim/nk_xlat_formal_chk.sv"], "random", 8, ["+test=random"]),
    ("binmap", ["formal/sim/formal_chk_trk.f"], "smoke", 1, ["+test=smoke"]),
    ("binmap", ["formal/sim/formal_chk_trk.f"], "same_region", 3, ["+test=same_region"]),
    ("binmap", ["formal/sim/formal_chk_trk.f"], "rate", 2, ["+test=rate"]),
    ("tracker", ["formal/sim/nk_epoch_formal_chk.sv", "formal/sim/nk_cut_timer_formal_chk.sv"],
     "timer", 9, ["+TEST=timer"]),
    ("tracker", ["formal/sim/nk_epoch_formal_chk.sv", "formal/sim/nk_cut_timer_formal_chk.sv"],
     "random", 12, ["+TEST=random"]),
    ("egress_q", ["formal/sim/nk_egress_q_formal_chk.sv"], "stamps", 3, ["+test=stamps"]),
    ("egress_q", ["formal/sim/nk_egress_q_formal_chk.sv"], "length_mismatch", 17,
     ["+test=length_mismatch"]),
    ("egress_q", ["formal/sim/nk_egress_q_formal_chk.sv"], "containment", 18,
     ["+test=containment"]),
    ("egress_q", ["formal/sim/nk_egress_q_formal_chk.sv"], "random_a", 12,
     ["+test=random", "+count=1500"]),
    ("egress_q", ["formal/sim/nk_egress_q_formal_chk.sv"], "random_c", 14,
     ["+test=random", "+count=1500", "+side=c"]),
]


def run_command(command, log_path, timeout):
    """exit code (None on time-out), wall seconds and CPU seconds of the command and its
    children"""
    started = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        code = None
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.monotonic() - started > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                break
            time.sleep(0.2)
        process.returncode = code
    return code, time.monotonic() - started, usage.ru_utime + usage.ru_stime


def read_known(path):
    known = {}
    if path.exists():
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                sys.exit(f"{path}:{number}: a known failure needs a reason")
            known[words[0]] = words[1]
    return known


def sby_options(sby, task):
    """mode and depth of one task, from the preprocessed configuration"""
    text = subprocess.run(["sby", "--dumpcfg", str(sby), task], capture_output=True, text=True,
                          check=True).stdout
    mode, depth, section = "", "", ""
    for line in text.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
        elif section == "[options]" and line.split()[:1] == ["mode"]:
            mode = line.split()[1]
        elif section == "[options]" and line.split()[:1] == ["depth"]:
            depth = line.split()[1]
    return mode, depth


def prove(args):
    known = read_known(args.known)
    jobs = []
    for sby in args.sby:
        sby = Path(sby)
        tasks = subprocess.run(["sby", "--dumptasks", str(sby)], capture_output=True, text=True,
                               check=True).stdout.split()
        for task in tasks:
            jobs.append((sby, task))

    def run(job):
        sby, task = job
        name = f"{sby.parent.name}.{task}"
        work = args.out / sby.parent.name / task
        work.parent.mkdir(parents=True, exist_ok=True)
        mode, depth = sby_options(sby, task)
        log = args.out / sby.parent.name / f"{task}.log"
        code, seconds, cpu = run_command(["sby", "-f", "-d", str(work), str(sby), task], log,
                                         args.timeout)
        status = subprocess.run(["sby", "-d", str(work), str(sby), "--statusfmt", "csv"],
                                capture_output=True, text=True).stdout
        rows = [row for row in csv.DictReader(io.StringIO(status)) if row.get("task_name") == task]
        final = {}
        for row in rows:
            final[row["name"].split(".", 1)[-1].lstrip("\\")] = row
        verdict = (work / "status").read_text().split()[0] if (work / "status").exists() else ""
        return name, mode, depth, code, seconds, cpu, verdict, final, log

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for done in concurrent.futures.as_completed([pool.submit(run, job) for job in jobs]):
            results.append(done.result())

    # A task named <task>_step runs the induction step alone, for a bmc task <task> of the
    # same model that serves as its base case. Together they prove what the bmc task bounds,
    # if the base case is at least as deep as the step.
    steps = {}
    for name, mode, depth, code, seconds, cpu, verdict, final, log in results:
        if name.endswith("_step"):
            work = args.out / name.split(".", 1)[0] / name.split(".", 1)[1]
            text = (work / "logfile.txt").read_text() if (work / "logfile.txt").exists() else ""
            steps[name[:-len("_step")]] = (depth, code is not None and
                                           "returned pass for induction" in text)

    passed = failed = 0
    seen = set()
    for name, mode, depth, code, seconds, cpu, verdict, final, log in sorted(results):
        if name.endswith("_step"):
            base = name[:-len("_step")]
            depths = {result[0]: result[2] for result in results}
            if base not in depths:
                print(f"{name}: induction step without a base case task {base}")
                failed += 1
            elif not depths[base] or int(depths[base]) < int(depth):
                print(f"{name}: base case {base} is shallower than the step at depth {depth}")
                failed += 1
            elif not steps[base][1]:
                print(f"{name}: induction step at depth {depth} not proved ({seconds:.0f} s, "
                      f"{cpu:.0f} s CPU), see {log}")
                failed += 1
            else:
                print(f"{name}: induction step at depth {depth} proved ({seconds:.0f} s, "
                      f"{cpu:.0f} s CPU)")
            continue
        if not final:
            print(f"{name}: {verdict.lower() or 'no result'}, no property status, see {log}")
            failed += 1
            continue
        for prop, row in sorted(final.items()):
            ident = f"{name}.{prop}"
            seen.add(ident)
            kind, status = row["kind"], row["status"]
            if kind == "COVER":
                good = status == "PASS"
                text = f"reached at step {row['depth']}" if good else "not reached"
            elif status == "PASS" and mode == "prove":
                good, text = True, "proved"
            elif status == "PASS" and mode == "bmc" and name in steps and steps[name][1] and \
                    int(depth) >= int(steps[name][0]):
                good = True
                text = f"proved (base case at depth {depth}, induction step at {steps[name][0]})"
            elif status == "PASS" and mode == "bmc":
                good, text = True, f"bounded at depth {depth}"
            elif status == "FAIL":
                good, text = False, f"failed at step {row['depth']}"
            else:
                good, text = False, "undecided"
            if ident in known:
                if good:
                    text += ", but listed as a known failure"
                    failed += 1
                else:
                    text += f" (known: {known[ident]})"
                    passed += 1
            elif good:
                passed += 1
            else:
                failed += 1
            print(f"{ident}: {text} ({seconds:.0f} s, {cpu:.0f} s CPU)")
        if verdict not in ("PASS", "FAIL") or code is None:
            print(f"{name}: sby ended {verdict or 'without a status'}, see {log}")
            failed += 1
    for ident in sorted(set(known) - seen):
        print(f"{ident}: listed as a known failure, but no task reported it")
        failed += 1
    print(f"formal: {passed} passed, {failed} failed, "
          f"{sum(result[5] for result in results):.0f} s CPU in all tasks")
    return 1 if failed or not results else 0


def twins(args):
    args.out.mkdir(parents=True, exist_ok=True)

    def run(entry):
        suite, lists, test, seed, plusargs = entry
        files = args.out / f"{suite}_{test}.f"
        lines = [f"-f dv/unit/{suite}/tb.f"]
        lines += [f"-f {name}" if name.endswith(".f") else name for name in lists]
        files.write_text("\n".join(lines) + "\n")
        command = shlex.split(args.run.format(files=files, top="tb", seed=seed,
                                              cache=args.out / f"cache_{suite}"))
        log = args.out / f"{suite}_{test}.log"
        code, seconds, _ = run_command(command + plusargs, log, args.timeout)
        text = log.read_text(errors="replace").splitlines()
        good = code == 0 and sum(line.strip() == "TEST PASSED" for line in text) == 1
        return f"{suite}/{test}", good, seconds, log

    passed = failed = 0
    # one run per suite first, so the suites' compiled images are cached before the rest
    first = {}
    for entry in TWIN_RUNS:
        first.setdefault(entry[0], entry)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run, first.values()))
        rest = [entry for entry in TWIN_RUNS if entry not in first.values()]
        results += list(pool.map(run, rest))
    for ident, good, seconds, log in results:
        print(f"twins {ident}: {'passed' if good else 'failed, see ' + str(log)} ({seconds:.0f} s)")
        passed += good
        failed += not good
    print(f"twins: {passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds a task")
    parser.add_argument("--known", type=Path, default=Path("formal/known_failures.txt"))
    parser.add_argument("--twins", action="store_true", help="run the simulation twins instead")
    parser.add_argument("--run", default="", help="simulator run command template")
    parser.add_argument("sby", nargs="*")
    args = parser.parse_args()
    if args.twins:
        if not args.run:
            sys.exit("--twins needs --run")
        return twins(args)
    if not args.sby:
        sys.exit("no .sby file given")
    return prove(args)


if __name__ == "__main__":
    sys.exit(main())
