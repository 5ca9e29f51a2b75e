"""Reads and writes the mutant table."""

from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = [
    "# Deliberate test bugs: each row is a one-line RTL fault, applied only to a copy of rtl/",
    "# A line that moved is the same line: its old text stands exactly once in the file, in the same",
    "# statement, and the row takes the new line number (run.py --relocate, or by hand where the text",
    "# stands more than once). A row leaves only when its text is gone or its fault does not build.",
    "# A survivor that no behaviour can show names, in place of a test, its proof of equivalence under",
    "# dv/mutants/equivalence, which run.py runs with eqy against the unchanged rtl/.",
]
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]


class Row(dict):
    @property
    def where(self):
        return f"{self['file']}:{self['line']}"


def read_table(path):
    """Returns the rows of a table, or none if there is no table yet."""
    if not path.exists():
        return []
    lines = path.read_text().split("\n")
    if lines and lines[-1] == "":
        lines.pop()
    start = len(HEADER)
    if lines[:start] != HEADER or len(lines) <= start or lines[start].split("\t") != COLUMNS:
        raise ValueError(f"{path.name}: the table must begin with its header and the column names")
    rows = []
    for number, line in enumerate(lines[start + 1:], start + 2):
        cells = line.split("\t")
        if len(cells) != len(COLUMNS):
            raise ValueError(f"{path.name}:{number}: expected {len(COLUMNS)} columns")
        row = Row(zip(COLUMNS, cells))
        if not row["id"].isdigit() or not row["line"].isdigit() or row["kind"] not in ("control", "data"):
            raise ValueError(f"{path.name}:{number}: cannot read the row")
        rows.append(row)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        raise ValueError(f"{path.name}: an id is used twice")
    return rows


def write_table(path, rows):
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")


def read_list(path, reasons):
    """Reads one name a line, with its reason when reasons are asked for."""
    entries = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split(None, 1)
        if not words:
            continue
        if reasons and len(words) < 2:
            raise ValueError(f"{path.name}:{number}: {words[0]} has no reason")
        if words[0] in entries:
            raise ValueError(f"{path.name}:{number}: {words[0]} is listed twice")
        entries[words[0]] = words[1].strip() if len(words) > 1 else ""
    return entries
