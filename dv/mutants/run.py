#!/usr/bin/env python3
"""Runs each mutant of the table against its test, on a copy of rtl/."""

import argparse
import concurrent.futures as cf
import json
import os
import shutil
import signal
import subprocess
import sys

from table import ROOT, TABLE, read_list, read_table, write_table

RUNNER = ROOT / "tools" / "run_tests.py"
MOST_WAIVED = 2
PROOF_LIMIT = 1800


def run_test(test, rtl, folder, options):
    """Runs one test on an RTL copy; returns no-build, killed, crash, timeout, passed or an error."""
    results = folder / "results.json"
    results.unlink(missing_ok=True)
    command = [sys.executable, str(RUNNER), "--rtl", str(rtl), "--build", str(folder / "test"),
               "--results", str(results), *options, test]
    with open(folder / "run.log", "w") as log:
        subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL)
    if not results.is_file():
        return f"error: no results, see {(folder / 'run.log').relative_to(ROOT)}"
    outcomes = json.loads(results.read_text())
    if not outcomes:
        return f"error: no run, see {(folder / 'run.log').relative_to(ROOT)}"
    if any(item["status"] in ("KNOWN", "XPASS") for item in outcomes):
        return f"error: {test} is a known issue"
    kinds = {item["kind"] for item in outcomes}
    for kind, status in (("build", "no-build"), ("fail", "killed"), ("crash", "crash"),
                         ("timeout", "timeout")):
        if kind in kinds:
            return status
    return "passed"


def prove(config, folder, jobs):
    """Runs an equivalence proof of the copy in folder/rtl against rtl/, with at most jobs
    partitions at once; returns equivalent, survived or an error."""
    if not (ROOT / config).is_file():
        return f"error: no proof {config}"
    shutil.copytree(ROOT / "rtl", folder / "gold")
    log_path = folder / "eqy.log"
    where = log_path.relative_to(ROOT)
    command = ["eqy", "-f", "-j", str(jobs), "-d", "eqy", str(ROOT / config)]
    try:
        with open(log_path, "w") as log:
            process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True,
                                       env=dict(os.environ, TMPDIR="/tmp"))
            try:
                process.wait(timeout=PROOF_LIMIT)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return f"error: proof hit the wall-clock limit of {PROOF_LIMIT} s, see {where}"
    except OSError as error:
        return f"error: cannot run eqy: {error}"
    text = log_path.read_text(errors="replace")
    if process.returncode == 0 and "DONE (PASS" in text:
        return "equivalent"
    if "DONE (FAIL" in text:
        return "survived"
    return f"error: proof did not finish, see {where}"


def line_holds(root, row):
    path = root / row["file"]
    lines = path.read_text().split("\n") if path.is_file() else []
    number = int(row["line"])
    return 0 < number <= len(lines) and lines[number - 1] == row["old"], lines


def holders(row):
    """Numbers of the lines of the row's file that hold its old text."""
    lines = line_holds(ROOT, row)[1]
    return [number for number, line in enumerate(lines, 1) if line == row["old"]]


def prepare(folder, row=None):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    if row:
        holds, lines = line_holds(folder, row)
        if not holds:
            return False
        lines[int(row["line"]) - 1] = row["new"]
        (folder / row["file"]).write_text("\n".join(lines))
    return True


def mutant(row, build, options, jobs):
    folder = build / row["id"]
    if not prepare(folder, row):
        return "line gone"
    if row["test"].endswith(".eqy"):
        return prove(row["test"], folder, jobs)
    status = run_test(row["test"], folder / "rtl", folder, options)
    return "survived" if status == "passed" else status


def baseline(test, build, options):
    folder = build / "baseline" / test
    prepare(folder)
    return run_test(test, folder / "rtl", folder, options)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--joined", nargs="?", const="dv/mutants/joined.list",
                        help="run the units of this list, dv/mutants/joined.list if none is named")
    parser.add_argument("--ids", help="run only these rows, by id, comma separated")
    parser.add_argument("--table", default=str(TABLE.relative_to(ROOT)))
    parser.add_argument("--waivers", default="dv/mutants/waivers.list")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("-j", "--jobs", type=int, default=8, help="mutants run at once")
    parser.add_argument("--simulators", required=True,
                        help="passed to the test runner, the one that make mutants names")
    parser.add_argument("--update", action="store_true",
                        help="write the outcomes into the table, and drop rows that no longer build "
                             "or whose line is gone")
    parser.add_argument("--relocate", action="store_true",
                        help="move rows whose old text now stands on exactly one other line of "
                             "their file to that line, then stop without running")
    args = parser.parse_args()

    try:
        table_path = ROOT / args.table
        if not table_path.is_file():
            raise ValueError(f"no table {args.table}")
        rows = read_table(table_path)
        waivers = read_list(ROOT / args.waivers, reasons=True)
        units = set(args.units)
        if args.joined:
            joined = set(read_list(ROOT / args.joined, reasons=False))
            if not joined:
                raise ValueError(f"{args.joined} names no unit")
            units |= joined
        chosen = [row for row in rows if not units or row["unit"] in units]
        if args.ids:
            ids = set(args.ids.split(","))
            chosen = [row for row in chosen if row["id"] in ids]
        missing = units - {row["unit"] for row in rows}
        if missing:
            raise ValueError(f"the table has no row of {' '.join(sorted(missing))}")
        if not chosen:
            raise ValueError("no row chosen")
        stray = set(waivers) - {row["id"] for row in rows}
        if stray:
            raise ValueError(f"waivers name no row {' '.join(sorted(stray))}")
    except (OSError, ValueError) as error:
        print(f"mutants: {error}")
        return 1
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    options = ["-j", "1", "--simulators", args.simulators]
    jobs = max(1, args.jobs)

    # A line that moved keeps its row, and only a line whose text is gone leaves
    outcomes = {}
    moves = []
    for row in chosen:
        found = holders(row)
        if int(row["line"]) in found:
            continue
        if not found:
            outcomes[row["id"]] = "line gone"
        elif len(found) == 1 and args.relocate:
            moves.append(f"row {row['id']} moves from line {row['line']} to {found[0]} of {row['file']}")
            row["line"] = str(found[0])
        else:
            lines = ", ".join(str(number) for number in found)
            outcomes[row["id"]] = f"error: its text moved to line {lines}, relocate the row"
    if args.relocate:
        write_table(table_path, rows)
        for text in moves + [f"row {name}: {status}" for name, status in outcomes.items()]:
            print(text)
        print(f"{len(moves)} rows relocated in {args.table}")
        return 0

    # Every test first passes on an unchanged copy. The longest runs start first:
    # the proofs, then the tests in the order of the test list, which puts the
    # longest first.
    listed = [line.split()[0] for line in (ROOT / "dv" / "tests.list").read_text().splitlines()
              if line.split("#", 1)[0].strip()]

    def rank(test):
        return -1 if test.endswith(".eqy") else listed.index(test) if test in listed else len(listed)

    live = sorted((row for row in chosen if row["id"] not in outcomes), key=lambda row: rank(row["test"]))
    tests = sorted({row["test"] for row in live if not row["test"].endswith(".eqy")}, key=rank)
    with cf.ThreadPoolExecutor(max_workers=jobs) as pool:
        clean = dict(zip(tests, pool.map(lambda test: baseline(test, build, options), tests)))
        runnable = [row for row in live if clean.get(row["test"], "passed") == "passed"]
        outcomes.update(zip((row["id"] for row in runnable),
                            pool.map(lambda row: mutant(row, build, options, jobs), runnable)))
    for row in live:
        if row["id"] not in outcomes:
            outcomes[row["id"]] = f"error: {row['test']} fails on the unchanged RTL ({clean[row['test']]})"

    # Table of outcomes
    problems = []
    print("Deliberate test bugs, each applied to a copy of rtl/")
    for row in chosen:
        status = outcomes[row["id"]]
        if status == "survived" and row["id"] in waivers:
            status = "survived, waived"
        print(f"{row['id']:>4}  {row['unit']:8}  {row['kind']:7}  {row.where:30}  {row['test']:20}  "
              f"{status}")
        print(f"      - {row['old'].strip()}\n      + {row['new'].strip()}")
        if status == "survived":
            problems.append(f"{row['id']} survived, it needs a new test or a proof of equivalence")
        elif status in ("line gone", "no-build"):
            if not args.update:
                problems.append(f"{row['id']}: {status}, the row leaves the table (--update)")
        elif status not in ("killed", "equivalent", "survived, waived"):
            problems.append(f"{row['id']}: {status}")
    if len(waivers) > MOST_WAIVED:
        problems.append(f"{len(waivers)} survivors are waived, at most {MOST_WAIVED} may be")
    for name in waivers:
        if outcomes.get(name) == "killed":
            print(f"{name} is killed now, so its waiver can go")

    counts = {}
    for status in outcomes.values():
        counts[status.split(":")[0]] = counts.get(status.split(":")[0], 0) + 1
    print(f"{counts.get('killed', 0)} of {len(chosen)} killed, "
          + ", ".join(f"{count} {status}" for status, count in sorted(counts.items()) if status != "killed"))

    # Outcomes kept in the build folder, and in the table on request
    with open(build / "results.tsv", "w") as results:
        for row in chosen:
            results.write(f"{row['id']}\t{row['unit']}\t{row.where}\t{outcomes[row['id']]}\n")
    if args.update:
        kept = []
        for row in rows:
            status = outcomes.get(row["id"], row["status"])
            if status in ("line gone", "no-build"):
                print(f"row {row['id']} leaves the table: {status}")
                continue
            if status == "survived" and row["id"] in waivers:
                status = f"waived: {waivers[row['id']]}"
            if not status.startswith("error"):
                row["status"] = status
            kept.append(row)
        write_table(table_path, kept)

    for problem in problems:
        print(f"mutants: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
