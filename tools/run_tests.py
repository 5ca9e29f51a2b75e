#!/usr/bin/env python3
"""Runs the test list on the simulator and under Verilator."""

import argparse
import concurrent.futures as cf
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SIMULATORS = ("poppy", "verilator")
PASS_LINE = re.compile(r"^\s*TEST PASSED\b", re.M)
FAIL_LINE = re.compile(r"^\s*TEST FAILED\b", re.M)
SEED = "1"


class Test:
    def __init__(self, name, filelist, top, options, plusargs):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.random_module = options.pop("random", None)
        self.limit = float(options.pop("limit", 0)) or None
        if options:
            raise ValueError(f"unknown option {', '.join(options)}")
        self.plusargs = plusargs


def read_tests(path):
    tests = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path.relative_to(ROOT)}:{number}"
        if len(words) < 3:
            raise ValueError(f"{where}: expected a name, a file list and a top")
        name, filelist, top, *rest = words
        if not re.fullmatch(r"\w+", name):
            raise ValueError(f"{where}: test names take letters, digits and underscores only")
        options = dict(word.split("=", 1) for word in rest if "=" in word and not word.startswith("+"))
        plusargs = [word for word in rest if word.startswith("+")]
        stray = [word for word in rest if not word.startswith("+") and "=" not in word]
        if stray:
            raise ValueError(f"{where}: cannot read {' '.join(stray)}")
        if name in tests:
            raise ValueError(f"{where}: test {name} listed twice")
        if not (ROOT / filelist).is_file():
            raise ValueError(f"{where}: no file list {filelist}")
        try:
            tests[name] = Test(name, ROOT / filelist, top, options, plusargs)
        except ValueError as error:
            raise ValueError(f"{where}: {error}") from None
    return tests


def read_known(path):
    known = {}
    if path.is_file():
        for number, line in enumerate(path.read_text().splitlines(), 1):
            words = line.split("#", 1)[0].split(None, 1)
            if len(words) == 1:
                raise ValueError(f"{path.relative_to(ROOT)}:{number}: {words[0]} has no reason")
            if words:
                known[words[0]] = words[1].strip()
    return known


def run(command, folder, log_name, limit):
    """Runs a command into its log; returns (exit code or None on time-out, log text)."""
    folder.mkdir(parents=True, exist_ok=True)
    log_path = folder / log_name
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(str(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, log_path.read_text(errors="replace")


def judge(code, text, limit):
    if code is None:
        return f"wall-clock limit of {limit:.0f} s reached"
    if code != 0:
        return f"exit code {code}"
    if FAIL_LINE.search(text):
        return "testbench reported TEST FAILED"
    if not PASS_LINE.search(text):
        return "no TEST PASSED line"
    return None


def run_poppy(test, folder, limit):
    command = ["poppy", "sim", "-F", test.filelist, "--top", test.top, "--seed", SEED,
               "--threads", "1"]
    if test.random_module:
        command += [f"--two-state=random:{SEED}", "--two-state-module", test.random_module]
    code, text = run(command + test.plusargs, folder, "run.log", limit)
    problem = judge(code, text, limit)
    return problem and f"{problem}, see {(folder / 'run.log').relative_to(ROOT)}"


def build_verilator(filelist, top, folder, limit, build_jobs):
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
               "--x-assign", "unique", "--x-initial", "unique",
               "--top-module", top, "-F", filelist, "-Mdir", "obj", "-o", "sim",
               "--build-jobs", str(build_jobs)]
    code, _ = run(command, folder, "build.log", limit)
    if code is None:
        return f"build hit the wall-clock limit of {limit:.0f} s"
    if code != 0:
        return f"build failed, see {(folder / 'build.log').relative_to(ROOT)}"
    return None


def run_verilator(test, model, folder, limit):
    command = [model / "obj" / "sim", f"+verilator+seed+{SEED}"]
    if test.random_module:
        command.append("+verilator+rand+reset+2")
    code, text = run(command + test.plusargs, folder, "run.log", limit)
    problem = judge(code, text, limit)
    return problem and f"{problem}, see {(folder / 'run.log').relative_to(ROOT)}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--run-limit", type=float, default=600)
    parser.add_argument("--build-limit", type=float, default=1200)
    parser.add_argument("--simulators", default=",".join(SIMULATORS))
    parser.add_argument("tests", nargs="*", help="run only these")
    args = parser.parse_args()

    try:
        tests = read_tests(ROOT / args.list)
        known = read_known(ROOT / args.known)
    except (OSError, ValueError) as error:
        print(f"lists: {error}")
        print("0 passed, 1 failed")
        return 1
    missing = [name for name in args.tests if name not in tests]
    if missing:
        print(f"test list: no test {' '.join(missing)}")
        print("0 passed, 1 failed")
        return 1
    if args.tests:
        tests = {name: tests[name] for name in args.tests}
    if not tests:
        print(f"test list: {args.list} names no test")
        print("0 passed, 1 failed")
        return 1
    simulators = args.simulators.split(",")
    if not set(simulators) <= set(SIMULATORS):
        print(f"simulators: choose from {', '.join(SIMULATORS)}")
        print("0 passed, 1 failed")
        return 1
    build = (ROOT / args.build).resolve()

    # Verilator models shared by tests of the same list and top
    models = {}
    for test in tests.values():
        key = (test.filelist, test.top)
        if key not in models:
            label = str(test.filelist.relative_to(ROOT)).replace("/", "_").removesuffix(".f")
            models[key] = build / "verilator-models" / f"{label}__{test.top}"
    build_jobs = max(1, args.jobs // max(1, len(models)))

    results = []

    def report(simulator, test, problem, seconds):
        if problem is None:
            status = "XPASS" if test.name in known else "PASS"
            note = "listed as a known issue" if test.name in known else ""
        else:
            status = "KNOWN" if test.name in known else "FAIL"
            note = problem + (f" (known issue: {known[test.name]})" if test.name in known else "")
        results.append(status)
        print(f"{status:5}  {simulator:9}  {test.name:32}  {seconds:7.1f} s  {note}".rstrip(),
              flush=True)

    with cf.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {}

        def timed(function, *words):
            started = time.monotonic()
            return function(*words), time.monotonic() - started

        def submit(label, function, *words):
            pending[pool.submit(timed, function, *words)] = label

        for test in tests.values():
            if "poppy" in simulators:
                folder = build / test.name / "poppy"
                submit(("poppy", test), run_poppy, test, folder, test.limit or args.run_limit)
        if "verilator" in simulators:
            for (filelist, top), folder in models.items():
                submit(("model", (filelist, top)), build_verilator, filelist, top, folder,
                       args.build_limit, build_jobs)

        while pending:
            done, _ = cf.wait(pending, return_when=cf.FIRST_COMPLETED)
            for future in done:
                kind, subject = pending.pop(future)
                try:
                    problem, seconds = future.result()
                except Exception as error:  # a crash of the runner is a failure too
                    problem, seconds = f"runner error: {error}", 0.0
                if kind == "model":
                    for test in tests.values():
                        if (test.filelist, test.top) != subject:
                            continue
                        if problem:
                            report("verilator", test, problem, seconds)
                        else:
                            folder = build / test.name / "verilator"
                            submit(("verilator", test), run_verilator, test, models[subject],
                                   folder, test.limit or args.run_limit)
                else:
                    report(kind, subject, problem, seconds)

    failed = results.count("FAIL")
    passed = results.count("PASS") + results.count("XPASS")
    print(f"known issues: {results.count('KNOWN')} failed as listed, "
          f"{results.count('XPASS')} passed though listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
