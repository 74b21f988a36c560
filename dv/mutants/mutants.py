# =============================================================================
# mutants.py : mutant table shared by draw.py and run.py
# =============================================================================

import csv
from pathlib import Path

TITLE = "# Deliberate test bugs: one-line faults applied only to copies of the tree."
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "status"]


def read_table(path):
    path = Path(path)
    if not path.exists():
        return []
    rows = []
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE):
        if list(row) != COLUMNS or None in row.values():
            raise SystemExit(f"{path}: malformed row {row}")
        rows.append(row)
    return rows


def write_table(path, rows):
    with open(path, "w", newline="") as table:
        table.write(TITLE + "\n")
        writer = csv.DictWriter(
            table, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE, lineterminator="\n"
        )
        writer.writeheader()
        writer.writerows(rows)


def unit_of(row):
    return Path(row["file"]).stem
