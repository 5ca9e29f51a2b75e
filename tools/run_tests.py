#!/usr/bin/env python3
"""Runs the test list on poppy and under Verilator, and merges Verilator's coverage."""

import argparse
import hashlib
import itertools
import json
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SIMULATORS = ("poppy", "verilator")
SEED = "1"
ERROR_LIMIT = 20
RUN_LIMIT = 1800
BUILD_LIMIT = 1800
GOAL = 90
RUNS_FILE = "coverage-runs.json"
PLAN = ROOT / "doc" / "verification.rst"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
KNOWN = ROOT / "dv" / "known_issues.list"
# Problems that a line of the known-issues list can excuse. A failed build and
# a crash never are, because they are faults of the tools or the runner.
EXCUSABLE = ("fail", "timeout")


class Problem(str):
    """A failure text with its kind: build, timeout, crash or fail."""

    def __new__(cls, kind, text):
        problem = super().__new__(cls, text)
        problem.kind = kind
        return problem


class Test:
    def __init__(self, name, filelist, top, words):
        self.name = name
        self.filelist = self.sources = ROOT / filelist
        self.top = top
        self.plusargs = [word for word in words if word.startswith("+")]
        options = dict(word.split("=", 1) for word in words if "=" in word and word[0] != "+")
        self.random_module = options.pop("random", None)
        self.limit = float(options.pop("limit", RUN_LIMIT))
        self.optimize = options.pop("optimize", "1")
        if self.optimize not in ("0", "1"):
            raise ValueError(f"optimize={self.optimize}, expected 0 or 1")
        stray = [word for word in words if word[0] != "+" and "=" not in word] + list(options)
        if stray:
            raise ValueError(f"cannot read {' '.join(stray)}")


def read_tests(path):
    """The tests of the list, in its order."""
    tests = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path.relative_to(ROOT)}:{number}"
        try:
            if len(words) < 3 or not re.fullmatch(r"\w+", words[0]):
                raise ValueError("expected a name of letters, digits and underscores, a file list and a top")
            if words[0] in tests:
                raise ValueError(f"test {words[0]} listed twice")
            if not (ROOT / words[1]).is_file():
                raise ValueError(f"no file list {words[1]}")
            tests[words[0]] = Test(words[0], words[1], words[2], words[3:])
        except ValueError as error:
            raise ValueError(f"{where}: {error}") from None
    return tests


def read_known(path, tests):
    """The excused outcome and the reason of each listed test."""
    known = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split(None, 2)
        if not words:
            continue
        where = f"{path.relative_to(ROOT)}:{number}"
        if len(words) < 3:
            raise ValueError(f"{where}: expected a test, its outcome and the reason")
        name, outcome, reason = words
        if outcome not in EXCUSABLE:
            raise ValueError(f"{where}: unknown outcome {outcome}")
        if name not in tests:
            raise ValueError(f"{where}: no test {name}")
        if name in known:
            raise ValueError(f"{where}: {name} is listed twice")
        known[name] = (outcome, reason.strip())
    return known


def flatten(path, rtl=None, seen=()):
    """Reads a file list with its nested lists into absolute words, moving rtl/ to rtl."""
    words = []
    where = path.relative_to(ROOT) if path.is_relative_to(ROOT) else path

    def place(word):
        full = Path(os.path.normpath(path.parent / word))
        if rtl is not None and full.is_relative_to(ROOT / "rtl"):
            full = rtl / full.relative_to(ROOT / "rtl")
        if not full.exists():
            raise ValueError(f"{where}: no {word}")
        return full

    if path in seen:
        raise ValueError(f"{where}: reads itself")
    tokens = iter(" ".join(line.split("//", 1)[0] for line in path.read_text().splitlines()).split())
    for token in tokens:
        if token == "-F":
            words += flatten(place(next(tokens, "")), rtl, seen + (path,))
        elif token.startswith("+incdir+"):
            words.append("+incdir+" + "+".join(str(place(part)) for part in token[8:].split("+") if part))
        elif token.startswith("+define+"):
            words.append(token)
        elif token.startswith(("-", "+")):
            raise ValueError(f"{where}: cannot read {token}")
        else:
            words.append(str(place(token)))
    return words


def source_files(words):
    """The files named by flattened words, include folders read whole."""
    for word in words:
        if word.startswith("+incdir+"):
            for part in filter(None, word[8:].split("+")):
                yield from sorted(path for path in Path(part).iterdir() if path.is_file())
        elif not word.startswith(("+", "-")):
            yield Path(word)


def run(command, folder, log_name, limit):
    """Runs a command into its log; returns the exit code (None on time-out), the
    processor seconds of the command and its children, and the log text."""
    folder.mkdir(parents=True, exist_ok=True)
    log_path = folder / log_name
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(str(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen([str(word) for word in command], cwd=folder, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(limit, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    code = None if expired.is_set() else process.returncode
    return code, usage.ru_utime + usage.ru_stime, log_path.read_text(errors="replace")


def verdict(code, text, limit, log_path, kind="fail"):
    """None for a pass, else the problem. A build passes on exit code 0 alone."""
    see = f", see {log_path.relative_to(ROOT)}"
    if code is None:
        return Problem("timeout", f"wall-clock limit of {limit:.0f} s reached{see}")
    if code < 0:
        return Problem("crash", f"ended by signal {-code}{see}")
    if code != 0:
        return Problem(kind, f"{'build failed' if kind == 'build' else f'exit code {code}'}{see}")
    if kind == "build":
        return None
    if re.search(r"^\s*TEST FAILED\b", text, re.M):
        return Problem("fail", f"testbench reported TEST FAILED{see}")
    if not re.search(r"^\s*TEST PASSED\b", text, re.M):
        return Problem("fail", f"no TEST PASSED line{see}")
    return None


def run_poppy(test, folder, elaborate, cache):
    sources = ["-F", test.sources, "--top", test.top]
    cpu = 0.0
    # A changed RTL copy is elaborated first, so a build error is not taken for a failing test
    if elaborate:
        code, cpu, text = run(["poppy", "elab", *sources], folder, "elab.log", BUILD_LIMIT)
        problem = verdict(code, text, BUILD_LIMIT, folder / "elab.log", "build")
        if problem:
            return problem, cpu
    # One thread each, since its build threads otherwise take a second core. A
    # fault that fires a checker every cycle would otherwise fill the disk. The
    # runs of one build share a cache, so a design is compiled once, not per test.
    command = ["poppy", "sim", *sources, "--seed", SEED, "--threads", "1", "--build-threads", "1",
               "--cache", cache, "--stop-after-errors", str(ERROR_LIMIT)]
    if test.random_module:
        command += [f"--two-state=random:{SEED}", "--two-state-module", test.random_module]
    code, seconds, text = run(command + test.plusargs, folder, "run.log", test.limit)
    return verdict(code, text, test.limit, folder / "run.log"), cpu + seconds


def build_verilator(sources, top, folder, jobs, coverage, optimize):
    options = []
    if coverage:
        # Line and branch points of all but the shipped RTL (the testbench and the
        # macro models) are left out, and the cover points stay. Verilator names a
        # file by the path it was read from, with the ".." of the nested lists in
        # it, so each file is matched by its folder and name.
        shipped = set(source_files(flatten(ROOT / "rtl" / "utm_top.f")))
        folder.mkdir(parents=True, exist_ok=True)
        control = folder / "coverage.vlt"
        control.write_text("`verilator_config\n" + "".join(
            f'coverage_off -file "*/{path.parent.name}/{path.name}"\n'
            for path in source_files(flatten(sources)) if path not in shipped))
        options = ["--coverage-line", "--coverage-user", control]
    # The C++ is compiled at -O1, which took two thirds of the processor time of
    # the default -Os for the top-level model and ran its tests as fast. Models
    # whose tests run for seconds are built at -O0 in less than half the time.
    # Every model compiles the same runtime library, so ccache keeps it for the next.
    makeflags = f"OPT_FAST=-O{optimize}" + (" OBJCACHE=ccache" if shutil.which("ccache") else "")
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--x-assign", "unique",
               "--x-initial", "unique", *options, "--top-module", top, "-F", sources, "-Mdir", "obj",
               "-o", "sim", "--build-jobs", str(jobs), "-MAKEFLAGS", makeflags]
    code, cpu, text = run(command, folder, "build.log", BUILD_LIMIT)
    return verdict(code, text, BUILD_LIMIT, folder / "build.log", "build"), cpu


def run_verilator(test, model, folder, coverage):
    command = [model / "obj" / "sim", f"+verilator+seed+{SEED}"]
    if test.random_module:
        command.append("+verilator+rand+reset+2")
    if coverage:
        (folder / "coverage.dat").unlink(missing_ok=True)
        command.append("+verilator+coverage+file+coverage.dat")
    code, seconds, text = run(command + test.plusargs, folder, "run.log", test.limit)
    return verdict(code, text, test.limit, folder / "run.log"), seconds


def schedule(jobs, workers):
    """Runs jobs (rank, function, words, then) on a few threads, lowest rank first.
    then(result, seconds) returns the jobs that the result makes ready."""
    ready = queue.PriorityQueue()
    numbers = itertools.count()
    for job in jobs:
        ready.put((job[0], next(numbers), job))

    def worker():
        while (job := ready.get()[2]) is not None:
            started = time.monotonic()
            try:
                result = job[1](*job[2])
            except Exception as error:  # a crash of the runner is a failure too
                result = (Problem("crash", f"runner error: {error}"), 0.0)
            try:
                for new in job[3](result, time.monotonic() - started):
                    ready.put((new[0], next(numbers), new))
            finally:
                ready.task_done()

    threads = [threading.Thread(target=worker) for _ in range(max(1, workers))]
    for thread in threads:
        thread.start()
    ready.join()
    for thread in threads:
        ready.put(((9,), next(numbers), None))
    for thread in threads:
        thread.join()


def fingerprint(tests):
    """Digest of all that a Verilator run depends on: sources, list entries, runner and version."""
    digest = hashlib.sha256(Path(__file__).read_bytes())
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, timeout=60)
    digest.update(version.stdout.encode())
    files = set()
    for test in sorted(tests.values(), key=lambda item: item.name):
        entry = (test.name, str(test.filelist.relative_to(ROOT)), test.top, test.random_module,
                 test.plusargs, SEED)
        digest.update(repr(entry).encode())
        words = flatten(test.filelist)
        digest.update("".join(word for word in words if word.startswith("+define+")).encode())
        files.update(source_files(words))
    for path in sorted(files):
        digest.update(str(path.relative_to(ROOT) if path.is_relative_to(ROOT) else path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def percent(hit, total):
    return "-" if not total else f"{int(1000 * hit / total) / 10:.1f}%"


def repository_path(name):
    full = Path(os.path.normpath(name))
    return str(full.relative_to(ROOT)) if full.is_relative_to(ROOT) else str(full)


def read_points(path):
    """Reads a Verilator coverage file into (fields, count) pairs."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ValueError(f"{path.name}:{number}: cannot read the line")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        if "f" in fields:
            fields["f"] = repository_path(fields["f"])
        points.append((fields, int(match.group(2))))
    return points


def read_waivers(sources, measured):
    """The excluded lines of each shipped file, and the problems of the exclusion list."""
    waived = {name: set() for name in sources}
    problems = []
    for number, line in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        where = f"{WAIVERS.relative_to(ROOT)}:{number}"
        match = re.fullmatch(r'\s*(\S+)\s+(?:(\d+)(?:-(\d+))?|"([^"]+)")\s+(\S.*)', line)
        if not match:
            raise ValueError(f"{where}: expected a file, a line, lines or \"text\", then the reason")
        name, first, last, text = match.groups()[:4]
        if name not in sources:
            raise ValueError(f"{where}: {name} is not shipped RTL")
        if text:
            chosen = {at for at in measured[name] if text in sources[name][at - 1]}
        else:
            chosen = measured[name] & set(range(int(first), int(last or first) + 1))
        if not chosen:
            problems.append(f"{where}: the exclusion matches no measured line")
        waived[name] |= chosen
    return waived, problems


def report_coverage(tests, runs, build, status):
    """Merges the coverage of the runs in runs into build; returns whether the goals are met."""
    problems = []
    notes = []

    # Coverage files of the runs
    failed = sorted(name for name, state in status.items() if state == "FAIL")
    if failed:
        problems.append(f"{len(failed)} runs failed ({' '.join(failed)})")
    data = []
    silent = []
    for name in tests:
        path = runs / name / "verilator" / "coverage.dat"
        if path.is_file():
            data.append(path)
        elif status.get(name) == "KNOWN":
            notes.append(f"{name} left no coverage data and is a known issue")
        else:
            silent.append(name)
    if not data:
        raise ValueError("no run left coverage data")

    # Merge, and the line view of the merge
    merged = build / "coverage.dat"
    info = build / "coverage.info"
    for command in (["verilator_coverage", "--write", merged, *data],
                    ["verilator_coverage", "--write-info", info, merged]):
        done = subprocess.run([str(word) for word in command], cwd=build, capture_output=True,
                              text=True, timeout=600)
        if done.returncode != 0:
            raise ValueError(f"{command[1]} failed: {(done.stdout + done.stderr).strip()}")

    # Shipped RTL, and that every file of it is simulated
    shipped = [repository_path(word) for word in flatten(ROOT / "rtl" / "utm_top.f")]
    simulated = {repository_path(word) for test in tests.values() for word in flatten(test.filelist)}
    problems += [f"{name} is in no test's file list" for name in shipped if name not in simulated]

    # Lines as the info file gives them, hit if any instance ran them
    lines = {name: {} for name in shipped}
    current = None
    for number, line in enumerate(info.read_text().splitlines(), 1):
        if line.startswith("SF:"):
            current = lines.get(repository_path(line[3:]))
        elif line.startswith("DA:") and current is not None:
            match = re.fullmatch(r"DA:(\d+),(\d+)(?:,.*)?", line)
            if not match:
                raise ValueError(f"{info.name}:{number}: cannot read the line")
            at = int(match.group(1))
            current[at] = max(current.get(at, 0), int(match.group(2)))

    # Branches and cover points, merged over instances and tests
    branches = {name: {} for name in shipped}
    covers = {}
    groups = set()
    for fields, count in read_points(merged):
        key = tuple(sorted((name, value) for name, value in fields.items() if name != "h"))
        if fields.get("t") == "branch" and fields.get("f") in branches:
            found = branches[fields["f"]]
            found[key] = (int(fields.get("l", 0)), fields.get("o", ""), found.get(key, (0, "", 0))[2] + count)
        elif fields.get("t") in ("user", "covergroup"):
            label = fields.get("o") or fields.get("page", "").split("/", 1)[-1]
            if fields.get("t") == "covergroup":
                groups.add(label.removeprefix("__vlAnonCG_"))
            if fields.get("bin"):
                label += "." + fields["bin"]
            label = f"{label} ({fields.get('f', '?')}:{fields.get('l', '?')})"
            covers[label] = covers.get(label, 0) + count
    if not covers:
        problems.append("the testbenches hold no cover point")
    text = PLAN.read_text()
    table = text.split(".. table:: Covergroups", 1)[1].split("\n\n", 2)[1] if ".. table:: Covergroups" in text else ""
    planned = re.findall(r"^\s+(\w+_cg)\s", table, re.M)
    if not planned:
        raise ValueError(f"cannot read the Covergroups table of {PLAN.relative_to(ROOT)}")
    problems += [f"covergroup {group} of the test plan left no data" for group in planned if group not in groups]

    # Exclusions
    sources = {name: (ROOT / name).read_text(errors="replace").splitlines() for name in shipped}
    measured = {name: set(lines[name]) | {at for at, _, _ in branches[name].values()} for name in shipped}
    waived, waiver_problems = read_waivers(sources, measured)
    problems += waiver_problems

    # Figures of each file
    table = [("file", "lines", "", "branches", "", "excluded")]
    missed = []
    empty = []
    totals = [0, 0, 0, 0, 0]
    for name in shipped:
        kept_lines = {at: count for at, count in lines[name].items() if at not in waived[name]}
        kept_branches = [item for item in branches[name].values() if item[0] not in waived[name]]
        figures = [sum(1 for count in kept_lines.values() if count), len(kept_lines),
                   sum(1 for item in kept_branches if item[2]), len(kept_branches), len(waived[name])]
        if not figures[1] and not figures[3]:
            empty.append(name)
            continue
        totals = [a + b for a, b in zip(totals, figures)]
        table.append((name, f"{figures[0]}/{figures[1]}", percent(figures[0], figures[1]),
                      f"{figures[2]}/{figures[3]}", percent(figures[2], figures[3]), str(figures[4])))
        missed += [f"{name}:{at}: line   {sources[name][at - 1].strip()}"
                   for at in sorted(at for at, count in kept_lines.items() if not count)]
        missed += [f"{name}:{at}: {kind:6} {sources[name][at - 1].strip()}"
                   for at, kind, count in sorted(kept_branches) if not count]
    table.append(("total", f"{totals[0]}/{totals[1]}", percent(totals[0], totals[1]),
                  f"{totals[2]}/{totals[3]}", percent(totals[2], totals[3]), str(totals[4])))
    table.append(("goal", "", f"{GOAL}%", "", f"{GOAL}%", ""))
    if not totals[1] or not totals[3]:
        problems.append("no line or branch of the RTL was measured")
    if totals[0] * 100 < GOAL * totals[1]:
        problems.append(f"line coverage {percent(totals[0], totals[1])} is below {GOAL}%")
    if totals[2] * 100 < GOAL * totals[3]:
        problems.append(f"branch coverage {percent(totals[2], totals[3])} is below {GOAL}%")
    never = sorted(label for label, count in covers.items() if not count)

    # Reports
    widths = [max(len(row[column]) for row in table) for column in range(6)]
    summary = [f"Line and branch coverage of the RTL over {len(data)} runs, "
               f"exclusions from {WAIVERS.relative_to(ROOT)}", ""]
    summary += ["  ".join(cell.rjust(width) if column else cell.ljust(width)
                          for column, (cell, width) in enumerate(zip(row, widths))).rstrip()
                for row in table]
    if empty:
        summary += ["", "No line or branch measured in " + ", ".join(empty)]
    summary += ["", f"Cover points: {len(covers) - len(never)} of {len(covers)} hit", ""]
    summary += notes + problems + [f"{name} left no coverage data" for name in silent]
    summary += [f"cover point {label} was never hit" for label in never]
    brief = list(problems)
    if silent:
        brief.append(f"{len(silent)} runs left no coverage data ({' '.join(silent)})")
    if never:
        brief.append(f"{len(never)} cover points never hit")
    figures = (f"lines {percent(totals[0], totals[1])}, branches {percent(totals[2], totals[3])}, "
               f"{len(covers) - len(never)} of {len(covers)} cover points")
    summary.append(f"coverage: NOT met ({figures}): " + "; ".join(brief) if brief else
                   f"coverage: met, {figures}")
    (build / "summary.txt").write_text("\n".join(summary) + "\n")
    (build / "missed.txt").write_text("".join(line + "\n" for line in missed))
    (build / "cover_points.txt").write_text(
        "".join(f"{count:10}  {label}\n" for label, count in sorted(covers.items())))
    print("\n".join(summary[:-1]))
    print(f"see {(build / 'missed.txt').relative_to(ROOT)} and {(build / 'cover_points.txt').relative_to(ROOT)}")
    print(summary[-1])
    return not brief


def judged(simulator, name, problem, kind, seconds, cpu, known):
    """The outcome of one run against the known-issues list, printed as it comes.
    A failure of a listed test is excused only for the kind that its line names."""
    excused, reason = known.get(name, (None, None))
    where = KNOWN.relative_to(ROOT)
    if problem is None:
        status = "XPASS" if excused else "PASS"
        note = f"listed in {where}" if excused else ""
    elif kind == excused:
        status = "KNOWN"
        note = f"{problem} (known issue, {kind}: {reason})"
    else:
        status = "FAIL"
        note = problem + (f" ({where} excuses only its {excused})" if excused else "")
    print(f"{status:5}  {simulator:9}  {name:32}  {seconds:7.1f} s  {cpu:7.1f} s cpu  {note}".rstrip(),
          flush=True)
    return {"test": name, "simulator": simulator, "status": status, "kind": kind if problem else "pass",
            "problem": problem, "note": note, "seconds": round(seconds, 1), "cpu": round(cpu, 1)}


def tally(outcomes, coverage):
    """Prints the closing counts; those of the coverage target are marked, so the
    CI log's last count is that of the test target."""
    count = {status: sum(1 for item in outcomes if item["status"] == status)
             for status in ("PASS", "XPASS", "KNOWN", "FAIL")}

    # A listed test that passes on every simulator fails, so that its line goes.
    # Passing on one alone is only reported, since it may fail on the other.
    runs = {}
    for item in outcomes:
        runs.setdefault(item["test"], []).append(item)
    cleared = sorted(name for name, items in runs.items()
                     if {item["simulator"] for item in items} == set(SIMULATORS)
                     and all(item["status"] == "XPASS" for item in items))
    for name in cleared:
        print(f"{name} passed on every simulator, so its line in {KNOWN.relative_to(ROOT)} must go")
    wrong = len(cleared) * len(SIMULATORS)

    print(f"known issues: {count['KNOWN']} failed as listed, {count['XPASS']} passed though listed")
    print(f"{'coverage runs: ' if coverage else ''}{count['PASS'] + count['XPASS'] - wrong} passed, "
          f"{count['FAIL'] + wrong} failed")
    return count["FAIL"] + wrong


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--simulators", default=",".join(SIMULATORS))
    parser.add_argument("--rtl", help="run against this copy of rtl/")
    parser.add_argument("--results", help="write each run's outcome to this JSON file")
    parser.add_argument("--coverage", action="store_true", help="Verilator only, and merge its coverage")
    parser.add_argument("--reuse", metavar="DIR",
                        help="with --coverage, merge the Verilator runs recorded in DIR when they "
                             "match the sources, else run the tests")
    parser.add_argument("tests", nargs="*", help="run only these")
    args = parser.parse_args()
    simulators = ["verilator"] if args.coverage else args.simulators.split(",")
    build = (ROOT / args.build).resolve()
    os.environ.setdefault("CCACHE_DIR", str(build / "ccache"))

    def refuse(text):
        print(text)
        print("0 passed, 1 failed")
        return 1

    # Lists, and the runs of rtl/ itself keep coverage for the coverage target
    try:
        tests = read_tests(ROOT / "dv" / "tests.list")
        known = read_known(KNOWN, tests)
        missing = [name for name in args.tests if name not in tests]
        if missing:
            raise ValueError(f"no test {' '.join(missing)}")
        if args.tests:
            tests = {name: test for name, test in tests.items() if name in args.tests}
        if not tests:
            raise ValueError("the list names no test")
        if not set(simulators) <= set(SIMULATORS) or (args.rtl and args.coverage):
            raise ValueError(f"choose simulators from {', '.join(SIMULATORS)}, and no --rtl with --coverage")
        collect = not args.rtl and "verilator" in simulators
        digest = fingerprint(tests) if collect else ""
    except (OSError, ValueError, subprocess.SubprocessError) as error:
        return refuse(f"tests: {error}")

    # Recorded runs of the test target stand for new ones when nothing changed
    if args.coverage and args.reuse:
        record_path = (ROOT / args.reuse).resolve() / RUNS_FILE
        record = json.loads(record_path.read_text()) if record_path.is_file() else {}
        runs = record.get("runs", {})
        if record.get("fingerprint") == digest and set(tests) <= set(runs):
            print(f"coverage: merging the Verilator runs recorded in {args.reuse}", flush=True)
            outcomes = [judged("verilator", name, runs[name]["note"], runs[name]["kind"],
                               runs[name]["seconds"], runs[name].get("cpu", 0.0), known) for name in tests]
            tally(outcomes, True)
            return coverage_verdict(tests, record_path.parent, build, outcomes)
        why = "it does not exist" if not record else "the sources or the list changed since"
        print(f"coverage: running the tests, because of {args.reuse}/{RUNS_FILE}: {why}", flush=True)
    (build / RUNS_FILE).unlink(missing_ok=True)

    # File lists moved onto the RTL copy
    if args.rtl:
        rtl = (ROOT / args.rtl).resolve()
        try:
            if not (rtl / "utm_top.f").is_file():
                raise ValueError(f"{args.rtl} holds no utm_top.f")
            for test in tests.values():
                test.sources = build / "filelists" / str(test.filelist.relative_to(ROOT)).replace("/", "_")
                test.sources.parent.mkdir(parents=True, exist_ok=True)
                test.sources.write_text("\n".join(flatten(test.filelist, rtl)) + "\n")
        except (OSError, ValueError) as error:
            return refuse(f"rtl copy: {error}")

    # Jobs in the order of the list, which puts the longest tests first. A Verilator
    # model is built once for each file list and top, the most used first, and a
    # ready Verilator run goes ahead of the poppy run of the same test.
    order = {name: index for index, name in enumerate(tests)}
    models = {}
    for test in tests.values():
        models.setdefault((test.filelist, test.top), []).append(test)
    mixed = [users[0].name for users in models.values() if len({test.optimize for test in users}) > 1]
    if mixed:
        return refuse(f"tests: the tests that share a model with {' '.join(mixed)} differ in optimize=")
    outcomes = []

    def finished(simulator, test):
        def then(result, seconds):
            problem, cpu = result
            outcomes.append(judged(simulator, test.name, problem, getattr(problem, "kind", "fail"),
                                   seconds, cpu, known))
            return []
        return then

    def built(users, folder):
        def then(result, seconds):
            problem, cpu = result
            print(f"BUILD  verilator  {folder.name:32}  {seconds:7.1f} s  "
                  f"{cpu:7.1f} s cpu  {problem or ''}".rstrip(), flush=True)
            if problem:
                for test in users:
                    finished("verilator", test)((problem, 0.0), 0.0)
                return []
            return [((1, order[test.name], 0), run_verilator,
                     (test, folder, build / test.name / "verilator", collect), finished("verilator", test))
                    for test in users]
        return then

    jobs = []
    if "verilator" in simulators:
        for (filelist, top), users in sorted(models.items(), key=lambda item: -len(item[1])):
            label = str(filelist.relative_to(ROOT)).replace("/", "_").removesuffix(".f")
            folder = build / "verilator-models" / f"{label}__{top}"
            # The top-level model is the longest step, so it takes half the cores
            jobs.append(((0, -len(users)), build_verilator,
                         (users[0].sources, top, folder, max(1, args.jobs // 2), collect,
                          users[0].optimize),
                         built(users, folder)))
    if "poppy" in simulators:
        jobs += [((1, order[test.name], 1), run_poppy,
                  (test, build / test.name / "poppy", bool(args.rtl), build / "poppy-cache"),
                  finished("poppy", test)) for test in tests.values()]
    schedule(jobs, args.jobs)

    # Outcomes, and a failure for any run that left none
    done = {(item["test"], item["simulator"]) for item in outcomes}
    outcomes += [judged(simulator, name, Problem("crash", "the runner recorded no outcome"), "crash",
                        0.0, 0.0, known)
                 for name in tests for simulator in simulators if (name, simulator) not in done]
    outcomes.sort(key=lambda item: (order[item["test"]], item["simulator"]))
    if collect:
        runs = {item["test"]: {key: item[key] for key in ("kind", "seconds", "cpu")} | {"note": item["problem"]}
                for item in outcomes if item["simulator"] == "verilator"}
        if set(runs) == set(tests):
            (build / RUNS_FILE).write_text(json.dumps({"fingerprint": digest, "runs": runs}, indent=1) + "\n")
            print(f"Verilator runs with coverage data recorded in {args.build}/{RUNS_FILE}")
    failed = tally(outcomes, args.coverage)
    if args.results:
        (ROOT / args.results).parent.mkdir(parents=True, exist_ok=True)
        (ROOT / args.results).write_text(json.dumps(outcomes, indent=1) + "\n")
    if args.coverage:
        return coverage_verdict(tests, build, build, outcomes) or int(bool(failed))
    return 1 if failed else 0


def coverage_verdict(tests, runs, build, outcomes):
    """0 when the coverage of the runs in runs, reported into build, meets the goals."""
    status = {item["test"]: item["status"] for item in outcomes if item["simulator"] == "verilator"}
    try:
        build.mkdir(parents=True, exist_ok=True)
        return 0 if report_coverage(tests, runs, build, status) else 1
    except (OSError, ValueError, subprocess.SubprocessError) as error:
        print(f"coverage: NOT met: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
