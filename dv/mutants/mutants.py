# =============================================================================
# mutants.py : mutant table shared by draw.py and run.py
# =============================================================================

import contextlib
import csv
import fcntl
import os
import tempfile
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


# The table is written to a temporary file beside it and renamed, so a reader
# never sees a half-written table.
def write_table(path, rows):
    path = Path(path)
    handle, temporary = tempfile.mkstemp(prefix=f".{path.name}.", dir=path.parent)
    try:
        with os.fdopen(handle, "w", newline="") as table:
            table.write(TITLE + "\n")
            writer = csv.DictWriter(
                table, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE, lineterminator="\n"
            )
            writer.writeheader()
            writer.writerows(rows)
        os.chmod(temporary, 0o644)
        os.replace(temporary, path)
    except BaseException:
        Path(temporary).unlink(missing_ok=True)
        raise


# Every writer of the table holds an exclusive lock on the table's folder from
# its first read to its last write. The folder is locked rather than the file,
# because the file is replaced on every write. A second writer stops at once.
@contextlib.contextmanager
def table_lock(path):
    folder = os.open(Path(path).resolve().parent, os.O_RDONLY)
    try:
        try:
            fcntl.flock(folder, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            raise SystemExit(f"{path}: the mutant table is locked by another run") from None
        yield
    finally:
        os.close(folder)


# Statuses are merged into the table as it stands on disk, by row id, so rows
# added or changed since it was read are kept.
def merge_statuses(path, statuses):
    rows = read_table(path)
    known = {row["id"] for row in rows}
    missing = sorted(set(statuses) - known)
    if missing:
        raise SystemExit(f"{path}: rows {' '.join(missing)} left the table during the run")
    for row in rows:
        if row["id"] in statuses:
            row["status"] = statuses[row["id"]]
    write_table(path, rows)
    return rows


def unit_of(row):
    return Path(row["file"]).stem
