#!/usr/bin/env python3
"""Draws one-line RTL faults for the mutant table."""

import argparse
import re
import subprocess
import sys

from table import ROOT, TABLE, Row, read_table, write_table

CONTROL_WORDS = {"valid", "ready", "state", "enable", "en", "hold", "done"}
LVALUE = re.compile(r"[A-Za-z_]\w*(?:\[[^\[\]]*\]|\.\w+)*\s*$")
OPERAND = r"(?:[A-Za-z_][\w.]*(?:\[[^\[\]]*\])*|\d+(?:'[bdh][\da-fA-F_]+)?)"

# Declarations and loop headers take no fault, since a flipped loop bound hangs elaboration
# more often than it fails a test
SKIPPED = re.compile(r"(input|output|inout|logic|wire|reg|bit|int|localparam|parameter|typedef|"
                     r"module|endmodule|import|package|function|task|interface|modport|"
                     r"genvar|for)\b|`")

# Operators, each a pattern and what a match becomes
OPERATORS = [
    ("relational", r"==", "!="),
    ("relational", r"!=", "=="),
    ("relational", r"(?<![<>=!])<=(?!=)", ">"),
    ("relational", r"(?<![<>=!])>=", "<"),
    ("relational", r"(?<![<>=!-])<(?![<=])", ">="),
    ("relational", r"(?<![<>=-])>(?![>=])", "<="),
    ("logical", r"&&", "||"),
    ("logical", r"\|\|", "&&"),
    ("bitwise", r"(?<![&|~])&(?![&=])", "|"),
    ("bitwise", r"(?<![&|~])\|(?![|=])", "&"),
    ("constant", r"(?<=[+-] )1(?![\w'.])", "2"),
    ("constant", r"1'b1\b", "1'b0"),
    ("constant", r"1'b0\b", "1'b1"),
    ("constant", r"(?<![\w'])'1\b", "'0"),
    ("constant", r"(?<![\w'])'0\b", "'1"),
    ("drop-term", r"(?<=[\w)\]]) \+ " + OPERAND + r"(?=\s*[;,)\]}:?+-]|\s*$)", ""),
]


def closing(code, opening):
    depth = 0
    for at in range(opening, len(code)):
        depth += {"(": 1, ")": -1}.get(code[at], 0)
        if depth == 0:
            return at
    return None


def conditions(code):
    """Spans of the conditions of the if statements on a line."""
    spans = []
    for match in re.finditer(r"\bif\s*\(", code):
        end = closing(code, match.end() - 1)
        if end is not None:
            spans.append((match.end(), end))
    return spans


def assignments(code, spans):
    """Starts of the nonblocking assignment operators on a line."""
    starts = set()
    ends = {end for _, end in spans}
    for match in re.finditer(r"<=", code):
        before = code[:match.start()]
        lvalue = LVALUE.search(before)
        if not lvalue:
            continue
        ahead = before[:lvalue.start()].rstrip()
        if (not ahead or ahead.endswith(("begin", "else")) or len(ahead) - 1 in ends
                or re.search(r"(?<!:):$", ahead)):
            starts.add(match.start())
    return starts


def faults(line):
    """Every fault of the fixed list that applies to a line, as (operator, new line)."""
    code = line.split("//", 1)[0]
    stripped = code.strip()
    if not stripped or stripped.startswith(("/*", "*")) or SKIPPED.match(stripped):
        return []
    spans = conditions(code)
    taken = assignments(code, spans)
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if match.start() in taken:
                continue
            found.append((name, line[:match.start()] + replacement + line[match.end():]))
    for start, end in spans:
        found.append(("invert", line[:start] + "!(" + line[start:end] + ")" + line[end:]))
    return found


def is_control(line):
    code = line.split("//", 1)[0].strip()
    if re.search(r"\bif\s*\(", code) or re.match(r"(unique\s+|priority\s+)?case[zx]?\s*\(", code):
        return True
    lvalue = re.match(r"(?:[A-Za-z_]\w*\s*:(?!:)\s*)?(?:end\s+)?(?:else\s+)?(?:assign\s+)?"
                      r"([A-Za-z_][\w.]*)(?:\[[^\]]*\])*\s*<?=(?!=)", code)
    return bool(lvalue and CONTROL_WORDS & set(lvalue.group(1).split(".")[-1].lower().split("_")))


def reset_lines(lines):
    """Numbers of the lines inside reset branches."""
    inside = set()
    depth = 0
    for number, line in enumerate(lines, 1):
        code = line.split("//", 1)[0]
        if depth:
            for word in re.findall(r"\b(begin|end)\b", code):
                depth += 1 if word == "begin" else -1
                if not depth:
                    break
            if depth:
                inside.add(number)
        elif re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin\b", code):
            depth = 1
    return inside


def shuffle(words):
    done = subprocess.run(["shuf"], input="".join(word + "\n" for word in words),
                          capture_output=True, text=True, check=True)
    return done.stdout.splitlines()


def unit_test(unit, tests, fallback):
    if f"{unit}_unit" in tests:
        return f"{unit}_unit"
    for name in tests:
        if name.startswith(f"{unit}_"):
            return name
    if fallback is None:
        raise ValueError(f"{unit} has no test of its own in the test list, name one with --test")
    return fallback


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+",
                        help="unit, unit=rows or unit=rows:control, where control rows default to half")
    parser.add_argument("--rows", type=int, default=6, help="rows a unit, half on control")
    parser.add_argument("--test", help="test for units without a test of their own")
    parser.add_argument("--table", default=str(TABLE.relative_to(ROOT)))
    parser.add_argument("--list", default="dv/tests.list")
    args = parser.parse_args()

    try:
        table_path = ROOT / args.table
        rows = read_table(table_path)
        tests = [line.split()[0] for line in (ROOT / args.list).read_text().splitlines()
                 if line.split("#", 1)[0].strip()]
        if args.test and args.test not in tests:
            raise ValueError(f"{args.test} is not in {args.list}")
        taken = {row.where for row in rows}
        next_id = max((int(row["id"]) for row in rows), default=0) + 1
        added = []

        for item in args.units:
            unit, _, count = item.partition("=")
            count, _, control = count.partition(":")
            count = int(count) if count else args.rows
            control = int(control) if control else (count + 1) // 2
            if not 0 <= control <= count:
                raise ValueError(f"{item}: control rows must lie between 0 and the rows")
            test = unit_test(unit, tests, args.test)
            files = sorted(path for path in (ROOT / "rtl").glob(f"utm_{unit}*.sv")
                           if not path.name.endswith("_if.sv"))
            if not files:
                raise ValueError(f"no RTL file rtl/utm_{unit}*.sv")
            sources = {str(path.relative_to(ROOT)): path.read_text().splitlines() for path in files}
            resets = {name: reset_lines(lines) for name, lines in sources.items()}
            wanted = {"control": control, "data": count - control}

            # Lines drawn once, then kept where a fault applies
            candidates = [f"{name}:{number}" for name, lines in sources.items()
                          for number in range(1, len(lines) + 1)]
            for where in shuffle(candidates):
                if not any(wanted.values()):
                    break
                name, number = where.rsplit(":", 1)
                line = sources[name][int(number) - 1]
                kind = "control" if is_control(line) else "data"
                options = faults(line)
                if where in taken or not wanted[kind] or not options or "\t" in line:
                    continue
                # A data register is loaded before it is read, so its reset value is no fault
                if kind == "data" and int(number) in resets[name]:
                    continue
                choice = shuffle([str(index) for index in range(len(options))])[0]
                new = options[int(choice)][1]
                added.append(Row(id=str(next_id), unit=unit, file=name, line=number, kind=kind,
                                 old=line, new=new, test=test, status=""))
                taken.add(where)
                next_id += 1
                wanted[kind] -= 1
            if any(wanted.values()):
                short = ", ".join(f"{left} {kind}" for kind, left in wanted.items() if left)
                raise ValueError(f"{unit}: too few lines take a fault, {short} rows missing")
    except (OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"draw: {error}")
        return 1

    write_table(table_path, rows + added)
    for row in added:
        print(f"{row['id']:>4}  {row['unit']:8}  {row['kind']:7}  {row.where:28}  {row['new'].strip()}")
    print(f"{len(added)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
