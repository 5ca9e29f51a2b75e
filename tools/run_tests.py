#!/usr/bin/env python3
"""Runs the test list on the simulator and under Verilator."""

import argparse
import concurrent.futures as cf
import hashlib
import json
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
ERROR_LIMIT = 20
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user"]
LINE_GOAL = 90
BRANCH_GOAL = 90
RUNS_FILE = "coverage-runs.json"
PLAN = ROOT / "doc" / "verification.rst"


class Problem(str):
    """A failure text with its kind: build, timeout, crash or fail."""

    def __new__(cls, kind, text):
        problem = super().__new__(cls, text)
        problem.kind = kind
        return problem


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
        self.sources = filelist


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


def flatten(path, rtl=None, seen=()):
    """Reads a file list with its nested lists into absolute words, moving rtl/ to rtl."""
    words = []
    base = path.parent
    where = path.relative_to(ROOT) if path.is_relative_to(ROOT) else path

    def place(word):
        full = Path(os.path.normpath(base / word))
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
        elif token in ("-y", "-v"):
            words += [token, str(place(next(tokens, "")))]
        elif token.startswith("+incdir+"):
            words += ["+incdir+" + "+".join(str(place(part)) for part in token[8:].split("+") if part)]
        elif token.startswith("+define+"):
            words.append(token)
        elif token.startswith(("-", "+")):
            raise ValueError(f"{where}: cannot read {token}")
        else:
            words.append(str(place(token)))
    return words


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


def judge(code, text, limit, log_path):
    see = f", see {log_path.relative_to(ROOT)}"
    if code is None:
        return Problem("timeout", f"wall-clock limit of {limit:.0f} s reached{see}")
    if code < 0:
        return Problem("crash", f"ended by signal {-code}{see}")
    if code != 0:
        return Problem("fail", f"exit code {code}{see}")
    if FAIL_LINE.search(text):
        return Problem("fail", f"testbench reported TEST FAILED{see}")
    if not PASS_LINE.search(text):
        return Problem("fail", f"no TEST PASSED line{see}")
    return None


def build_problem(code, limit, log_path):
    if code is None:
        return Problem("timeout", f"build hit the wall-clock limit of {limit:.0f} s")
    if code != 0:
        return Problem("build", f"build failed, see {log_path.relative_to(ROOT)}")
    return None


def run_poppy(test, folder, limit, elaborate):
    sources = ["-F", test.sources, "--top", test.top]
    # A changed RTL copy is elaborated first, so a build error is not taken for a failing test
    if elaborate:
        code, _ = run(["poppy", "elab"] + sources, folder, "elab.log", limit)
        problem = build_problem(code, limit, folder / "elab.log")
        if problem:
            return problem
    # A fault that fires a checker every cycle would otherwise fill the disk
    command = ["poppy", "sim"] + sources + ["--seed", SEED, "--threads", "1",
                                            "--stop-after-errors", str(ERROR_LIMIT)]
    if test.random_module:
        command += [f"--two-state=random:{SEED}", "--two-state-module", test.random_module]
    code, text = run(command + test.plusargs, folder, "run.log", limit)
    return judge(code, text, limit, folder / "run.log")


def coverage_control(sources, folder):
    """Writes a control file that keeps line and branch points out of everything but rtl/.

    Cover points of the testbench stay, and the testbench runs uninstrumented.
    """
    lines = ["`verilator_config"]
    for word in flatten(sources):
        if word.startswith("+incdir+"):
            names = [path for part in word[8:].split("+") if part
                     for path in sorted(Path(part).iterdir()) if path.is_file()]
        elif word.startswith(("+", "-")):
            continue
        else:
            names = [Path(word)]
        for name in names:
            if not name.is_relative_to(ROOT / "rtl"):
                lines.append(f'coverage_off -file "{name}"')
    folder.mkdir(parents=True, exist_ok=True)
    control = folder / "coverage.vlt"
    control.write_text("\n".join(lines) + "\n")
    return control


def build_verilator(sources, top, folder, limit, build_jobs, options):
    if options:
        options = [*options, str(coverage_control(sources, folder))]
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
               "--x-assign", "unique", "--x-initial", "unique", *options,
               "--top-module", top, "-F", sources, "-Mdir", "obj", "-o", "sim",
               "--build-jobs", str(build_jobs)]
    code, _ = run(command, folder, "build.log", limit)
    return build_problem(code, limit, folder / "build.log")


def run_verilator(test, model, folder, limit, coverage):
    command = [model / "obj" / "sim", f"+verilator+seed+{SEED}"]
    if test.random_module:
        command.append("+verilator+rand+reset+2")
    if coverage:
        (folder / "coverage.dat").unlink(missing_ok=True)
        command.append("+verilator+coverage+file+coverage.dat")
    code, text = run(command + test.plusargs, folder, "run.log", limit)
    return judge(code, text, limit, folder / "run.log")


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


def repository_path(name):
    full = Path(os.path.normpath(name))
    return str(full.relative_to(ROOT)) if full.is_relative_to(ROOT) else str(full)


def read_coverage_waivers(path):
    """Returns (file, first line, last line, text, reason, where) for each exclusion."""
    waivers = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        where = f"{path.relative_to(ROOT)}:{number}"
        match = re.fullmatch(r'\s*(\S+)\s+(?:(\d+)(?:-(\d+))?|"([^"]+)")\s+(\S.*)', line)
        if not match:
            raise ValueError(f"{where}: expected a file, a line, lines or \"text\", then the reason")
        name, first, last, text, reason = match.groups()
        if not (ROOT / name).is_file():
            raise ValueError(f"{where}: no file {name}")
        first = int(first) if first else None
        waivers.append((name, first, int(last) if last else first, text, reason, where))
    return waivers


def fingerprint(tests):
    """Digest of everything a Verilator run depends on: sources, test list entries and runner."""
    digest = hashlib.sha256()
    digest.update(Path(__file__).read_bytes())
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, timeout=60)
    digest.update(version.stdout.encode())
    files = set()
    for test in sorted(tests.values(), key=lambda item: item.name):
        entry = (test.name, str(test.filelist.relative_to(ROOT)), test.top, test.random_module,
                 test.plusargs, SEED)
        digest.update(repr(entry).encode())
        for word in flatten(test.filelist):
            if word.startswith("+incdir+"):
                files.update(path for part in word[8:].split("+") if part
                             for path in Path(part).iterdir() if path.is_file())
            elif word.startswith(("+", "-")):
                digest.update(word.encode())
            else:
                files.add(Path(word))
    for path in sorted(files):
        digest.update(str(path.relative_to(ROOT) if path.is_relative_to(ROOT) else path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def record_runs(build, print_name, outcomes, tests, digest):
    """Keeps the outcome of every Verilator run of a complete list, for the coverage target."""
    runs = {item["test"]: {"kind": item["kind"], "note": item["problem"], "seconds": item["seconds"]}
            for item in outcomes if item["simulator"] == "verilator"}
    if set(runs) != set(tests):
        return
    (build / RUNS_FILE).write_text(json.dumps({"fingerprint": digest, "runs": runs}, indent=1) + "\n")
    print(f"Verilator runs with coverage data recorded in {print_name}/{RUNS_FILE}")


def recorded_runs(folder, tests, digest):
    """The recorded runs of a folder, or the reason they cannot stand for a new run."""
    path = folder / RUNS_FILE
    if not path.is_file():
        return None, f"{path.relative_to(ROOT)} does not exist"
    record = json.loads(path.read_text())
    if record.get("fingerprint") != digest:
        return None, f"the sources changed since the runs of {path.parent.relative_to(ROOT)}"
    missing = [name for name in tests if name not in record.get("runs", {})]
    if missing:
        return None, f"{path.parent.relative_to(ROOT)} has no run of {' '.join(missing)}"
    return record["runs"], ""


def percent(hit, total):
    return "-" if not total else f"{int(1000 * hit / total) / 10:.1f}%"


def planned_groups():
    """Covergroup names of the test plan's Covergroups table."""
    text = PLAN.read_text()
    if ".. table:: Covergroups" not in text:
        raise ValueError(f"{PLAN.relative_to(ROOT)} has no Covergroups table")
    table = text.split(".. table:: Covergroups", 1)[1].split("\n\n", 2)[1]
    groups = re.findall(r"^\s+(\w+_cg)\s", table, re.M)
    if not groups:
        raise ValueError(f"cannot read the Covergroups table of {PLAN.relative_to(ROOT)}")
    return groups


def report_coverage(tests, runs, build, waivers_path, outcomes):
    """Merges the runs' coverage, writes the reports and returns whether the goals are met."""
    problems = []
    notes = []

    # Coverage files of the runs
    status = {item["test"]: item["status"] for item in outcomes if item["simulator"] == "verilator"}
    failed = sorted(name for name, state in status.items() if state == "FAIL")
    if failed:
        problems.append(f"{len(failed)} runs failed ({' '.join(failed)})")
    data = []
    for test in tests.values():
        path = runs / test.name / "verilator" / "coverage.dat"
        if path.is_file():
            data.append(path)
        elif status.get(test.name) == "KNOWN":
            notes.append(f"{test.name} left no coverage data and is a known issue")
        else:
            problems.append(f"{test.name} left no coverage data")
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
    points = read_points(merged)

    # Shipped RTL, and that every file of it is simulated
    shipped = [repository_path(word) for word in flatten(ROOT / "rtl" / "utm_top.f")]
    simulated = set()
    for test in tests.values():
        simulated.update(repository_path(word) for word in flatten(test.filelist))
    for name in shipped:
        if name not in simulated:
            problems.append(f"{name} is in no test's file list")

    # Lines as Verilator's export gives them, hit if any instance ran them
    lines = {name: {} for name in shipped}
    current = None
    for number, line in enumerate(info.read_text().splitlines(), 1):
        if line.startswith("SF:"):
            current = lines.get(repository_path(line[3:]))
        elif line.startswith("DA:") and current is not None:
            match = re.fullmatch(r"DA:(\d+),(\d+)(?:,.*)?", line)
            if not match:
                raise ValueError(f"{info.name}:{number}: cannot read the line")
            at, count = int(match.group(1)), int(match.group(2))
            current[at] = max(current.get(at, 0), count)

    # Branches and cover points, merged over instances and tests
    branches = {name: {} for name in shipped}
    covers = {}
    groups = set()
    for fields, count in points:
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
    for group in planned_groups():
        if group not in groups:
            problems.append(f"covergroup {group} of the test plan left no data")

    # Exclusions
    if not waivers_path.is_file():
        raise ValueError(f"no exclusion list {waivers_path.relative_to(ROOT)}")
    waivers = read_coverage_waivers(waivers_path)
    sources = {name: (ROOT / name).read_text(errors="replace").splitlines() for name in shipped}
    waived = {name: set() for name in shipped}
    for name, first, last, text, reason, where in waivers:
        if name not in sources:
            raise ValueError(f"{where}: {name} is not shipped RTL")
        measured = set(lines[name]) | {at for at, _, _ in branches[name].values()}
        if text:
            chosen = {at for at in measured if text in sources[name][at - 1]}
        else:
            chosen = measured & set(range(first, last + 1))
        if not chosen:
            problems.append(f"{where}: the exclusion matches no measured line")
        waived[name] |= chosen

    # Per-file figures
    table = [("file", "lines", "", "branches", "", "excluded")]
    missed = []
    empty = []
    totals = [0, 0, 0, 0, 0]
    for name in shipped:
        kept_lines = {at: count for at, count in lines[name].items() if at not in waived[name]}
        kept_branches = [item for item in branches[name].values() if item[0] not in waived[name]]
        figures = [sum(1 for count in kept_lines.values() if count), len(kept_lines),
                   sum(1 for item in kept_branches if item[2]), len(kept_branches),
                   len(waived[name])]
        if not figures[1] and not figures[3]:
            empty.append(name)
            continue
        totals = [a + b for a, b in zip(totals, figures)]
        table.append((name, f"{figures[0]}/{figures[1]}", percent(figures[0], figures[1]),
                      f"{figures[2]}/{figures[3]}", percent(figures[2], figures[3]),
                      str(figures[4])))
        for at in sorted(at for at, count in kept_lines.items() if not count):
            missed.append(f"{name}:{at}: line   {sources[name][at - 1].strip()}")
        for at, kind, count in sorted(kept_branches):
            if not count:
                missed.append(f"{name}:{at}: {kind:6} {sources[name][at - 1].strip()}")
    table.append(("total", f"{totals[0]}/{totals[1]}", percent(totals[0], totals[1]),
                  f"{totals[2]}/{totals[3]}", percent(totals[2], totals[3]), str(totals[4])))
    table.append(("goal", "", f"{LINE_GOAL}%", "", f"{BRANCH_GOAL}%", ""))
    if not totals[1] or not totals[3]:
        problems.append("no line or branch of the RTL was measured")
    if totals[0] * 100 < LINE_GOAL * totals[1]:
        problems.append(f"line coverage {percent(totals[0], totals[1])} is below {LINE_GOAL}%")
    if totals[2] * 100 < BRANCH_GOAL * totals[3]:
        problems.append(f"branch coverage {percent(totals[2], totals[3])} is below {BRANCH_GOAL}%")

    # Cover points
    never = sorted(label for label, count in covers.items() if not count)
    for label in never:
        problems.append(f"cover point {label} was never hit")

    # Reports
    widths = [max(len(row[column]) for row in table) for column in range(6)]
    summary = [f"Line and branch coverage of the RTL over {len(data)} runs, "
               f"exclusions from {waivers_path.relative_to(ROOT)}", ""]
    summary += ["  ".join(cell.rjust(width) if column else cell.ljust(width)
                          for column, (cell, width) in enumerate(zip(row, widths))).rstrip()
                for row in table]
    if empty:
        summary += ["", "No line or branch measured in " + ", ".join(empty)]
    summary += ["", f"Cover points: {len(covers) - len(never)} of {len(covers)} hit"]
    figures = (f"lines {percent(totals[0], totals[1])}, branches {percent(totals[2], totals[3])}, "
               f"{len(covers) - len(never)} of {len(covers)} cover points")
    summary += [""] + notes + problems
    silent = [problem.split()[0] for problem in problems if problem.endswith(" left no coverage data")]
    brief = [problem for problem in problems
             if not problem.startswith("cover point ") and not problem.endswith(" left no coverage data")]
    if silent:
        brief.append(f"{len(silent)} runs left no coverage data ({' '.join(silent)})")
    if never:
        brief.append(f"{len(never)} cover points never hit")
    summary += [f"coverage: met, {figures}" if not problems else
                f"coverage: NOT met ({figures}): " + "; ".join(brief)]
    (build / "summary.txt").write_text("\n".join(summary) + "\n")
    (build / "missed.txt").write_text("".join(line + "\n" for line in missed))
    (build / "cover_points.txt").write_text(
        "".join(f"{count:10}  {label}\n" for label, count in sorted(covers.items())))
    print("\n".join(summary[:-1]))
    print(f"see {(build / 'missed.txt').relative_to(ROOT)} and "
          f"{(build / 'cover_points.txt').relative_to(ROOT)}")
    print(summary[-1])
    return not problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--run-limit", type=float, default=600)
    parser.add_argument("--build-limit", type=float, default=1200)
    parser.add_argument("--simulators", default=",".join(SIMULATORS))
    parser.add_argument("--rtl", help="run against this copy of rtl/")
    parser.add_argument("--results", help="write each run's outcome to this JSON file")
    parser.add_argument("--coverage", action="store_true",
                        help="line, branch and cover point coverage under Verilator")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--reuse", metavar="DIR",
                        help="with --coverage, merge the Verilator runs recorded in DIR when they "
                             "match the sources, else run the tests")
    parser.add_argument("tests", nargs="*", help="run only these")
    args = parser.parse_args()
    if args.coverage:
        args.simulators = "verilator"
        if args.rtl:
            parser.error("--coverage measures rtl/ itself, not a copy")
    elif args.reuse:
        parser.error("--reuse goes with --coverage")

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

    # Runs of rtl/ itself collect coverage, so the coverage target can merge
    # those of the test target instead of running the list again
    collect = not args.rtl and "verilator" in simulators
    try:
        digest = fingerprint(tests) if collect else ""
        runs, why = (recorded_runs((ROOT / args.reuse).resolve(), tests, digest)
                     if args.coverage and args.reuse else (None, ""))
    except (OSError, ValueError, subprocess.SubprocessError) as error:
        print(f"coverage runs: {error}")
        print("0 passed, 1 failed")
        return 1
    if why:
        print(f"coverage: running the tests, because {why}", flush=True)
    if runs is not None:
        print(f"coverage: merging the Verilator runs recorded in {args.reuse}", flush=True)
        return finish_coverage(args, tests, known, (ROOT / args.reuse).resolve(), build, runs)
    (build / RUNS_FILE).unlink(missing_ok=True)

    # File lists moved onto the RTL copy
    if args.rtl:
        rtl = (ROOT / args.rtl).resolve()
        try:
            if not (rtl / "utm_top.f").is_file():
                raise ValueError(f"{args.rtl} holds no utm_top.f")
            for test in tests.values():
                label = str(test.filelist.relative_to(ROOT)).replace("/", "_")
                test.sources = build / "filelists" / label
                test.sources.parent.mkdir(parents=True, exist_ok=True)
                test.sources.write_text("\n".join(flatten(test.filelist, rtl)) + "\n")
        except (OSError, ValueError) as error:
            print(f"rtl copy: {error}")
            print("0 passed, 1 failed")
            return 1

    # Verilator models shared by tests of the same list and top
    models = {}
    for test in tests.values():
        key = (test.filelist, test.top)
        if key not in models:
            label = str(test.filelist.relative_to(ROOT)).replace("/", "_").removesuffix(".f")
            models[key] = build / "verilator-models" / f"{label}__{test.top}"
    # Models are built first, the one most tests share first, each on half the
    # cores: the top-level model is the longest step of a run
    build_jobs = max(1, args.jobs // 2)

    results = []
    outcomes = []

    def report(simulator, test, problem, seconds):
        outcome = judged(simulator, test.name, problem, getattr(problem, "kind", "fail"), seconds, known)
        results.append(outcome["status"])
        outcomes.append(outcome)

    with cf.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {}

        def timed(function, *words):
            started = time.monotonic()
            return function(*words), time.monotonic() - started

        def submit(label, function, *words):
            pending[pool.submit(timed, function, *words)] = label

        if "verilator" in simulators:
            options = COVERAGE_OPTIONS if collect else []
            users = {key: sum(1 for test in tests.values() if (test.filelist, test.top) == key)
                     for key in models}
            for (filelist, top), folder in sorted(models.items(), key=lambda item: -users[item[0]]):
                sources = next(test.sources for test in tests.values()
                               if (test.filelist, test.top) == (filelist, top))
                submit(("model", (filelist, top)), build_verilator, sources, top, folder,
                       args.build_limit, build_jobs, options)
        for test in tests.values():
            if "poppy" in simulators:
                folder = build / test.name / "poppy"
                submit(("poppy", test), run_poppy, test, folder, test.limit or args.run_limit,
                       bool(args.rtl))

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
                                   folder, test.limit or args.run_limit, collect)
                else:
                    report(kind, subject, problem, seconds)

    if collect:
        record_runs(build, args.build, outcomes, tests, digest)
    failed = results.count("FAIL")
    passed = results.count("PASS") + results.count("XPASS")
    print(f"known issues: {results.count('KNOWN')} failed as listed, "
          f"{results.count('XPASS')} passed though listed")
    print(f"{passed} passed, {failed} failed")
    if args.results:
        results_path = ROOT / args.results
        results_path.parent.mkdir(parents=True, exist_ok=True)
        results_path.write_text(json.dumps(outcomes, indent=1) + "\n")
    if args.coverage:
        return coverage_verdict(tests, build, build, outcomes, args) or int(bool(failed))
    return 1 if failed else 0


def judged(simulator, name, problem, kind, seconds, known):
    """The outcome of one run against the known-issues list, printed as it comes."""
    if problem is None:
        status = "XPASS" if name in known else "PASS"
        note = "listed as a known issue" if name in known else ""
    else:
        status = "KNOWN" if name in known else "FAIL"
        note = problem + (f" (known issue: {known[name]})" if name in known else "")
    print(f"{status:5}  {simulator:9}  {name:32}  {seconds:7.1f} s  {note}".rstrip(), flush=True)
    return {"test": name, "simulator": simulator, "status": status,
            "kind": kind if problem else "pass", "problem": problem, "note": note,
            "seconds": round(seconds, 1)}


def coverage_verdict(tests, runs, build, outcomes, args):
    """Reports coverage of the runs in the folder runs into build; 0 when the goals are met."""
    try:
        build.mkdir(parents=True, exist_ok=True)
        covered = report_coverage(tests, runs, build, ROOT / args.waivers, outcomes)
    except (OSError, ValueError, subprocess.SubprocessError) as error:
        print(f"coverage: NOT met: {error}")
        covered = False
    return 0 if covered else 1


def finish_coverage(args, tests, known, runs, build, record):
    """Coverage from the recorded Verilator runs of the test target."""
    outcomes = [judged("verilator", name, record[name]["note"], record[name]["kind"],
                       record[name]["seconds"], known) for name in tests]
    failed = sum(1 for item in outcomes if item["status"] == "FAIL")
    passed = sum(1 for item in outcomes if item["status"] in ("PASS", "XPASS"))
    print(f"known issues: {sum(1 for item in outcomes if item['status'] == 'KNOWN')} failed as listed, "
          f"{sum(1 for item in outcomes if item['status'] == 'XPASS')} passed though listed")
    print(f"{passed} passed, {failed} failed")
    return coverage_verdict(tests, runs, build, outcomes, args)


if __name__ == "__main__":
    sys.exit(main())
