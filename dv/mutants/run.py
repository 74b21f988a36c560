#!/usr/bin/env python3
# =============================================================================
# run.py : runs each mutant of the table against its test
# =============================================================================

import argparse
import concurrent.futures
import os
import shutil
import sys
from pathlib import Path

from mutants import merge_statuses, read_table, table_lock, unit_of

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import judge as judge_test, run_logged  # noqa: E402

SKIPPED = ("no-build", "gone", "waived")

# A row whose test is the proof passes only if its mutant is proved equivalent
# to the original module, and an undecided or failed proof is a survivor.
PROOF = "equiv"


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(
        ROOT,
        destination,
        ignore=lambda folder, names: [
            name for name in names if Path(folder) == ROOT and name in (".git", "build")
        ],
    )


# The old text is sought at its line first, then once anywhere in the file.
def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


# A test that ran prints a line starting with START before its first check, so
# a log without one is a build error. A time-out is no kill; the testbench's
# own cycle watchdog is.
def judge(returncode, log_text):
    if not any(line.startswith("START") for line in log_text.splitlines()):
        return "no-build"
    return "survived" if judge_test(returncode, log_text) is None else "killed"


def run_row(row, work, timeout):
    tree = work / row["id"]
    copy_tree(tree)
    if not apply(row, tree):
        shutil.rmtree(tree)
        return row["id"], "gone"
    log_path = work / f"{row['id']}.log"
    if row["test"] == PROOF:
        command = [
            sys.executable,
            str(ROOT / "dv/mutants/prove.py"),
            f"--gold={ROOT}",
            f"--gate={tree}",
            f"--file={row['file']}",
            f"--work={tree / 'build/proof'}",
        ]
    else:
        command = ["make", "--no-print-directory", "-s", f"BUILD={tree / 'build'}", f"run-{row['test']}"]
    returncode = run_logged(command, log_path, timeout, cwd=tree)
    if returncode is None:
        return row["id"], "timeout"
    shutil.rmtree(tree)
    status = judge(returncode, log_path.read_text(errors="replace"))
    if row["test"] == PROOF:
        status = {"survived": "proved equivalent", "killed": "survived"}.get(status, status)
    return row["id"], status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=ROOT / "dv/mutants/table.tsv")
    parser.add_argument("--work", type=Path, default=ROOT / "build/mutants")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--rows", nargs="+", default=[], help="ids of single rows to run")
    parser.add_argument("units", nargs="*", help="file stems of the units that have joined CI")
    arguments = parser.parse_args()

    if not arguments.units and not arguments.rows:
        sys.exit("no unit has joined the mutant run")
    if not arguments.table.exists():
        sys.exit(f"no mutant table at {arguments.table}")
    with table_lock(arguments.table):
        return run_table(arguments)


def run_table(arguments):
    rows = read_table(arguments.table)
    unknown = sorted(set(arguments.rows) - {row["id"] for row in rows})
    if unknown:
        sys.exit(f"no row {' '.join(unknown)} in the mutant table")
    selected = [
        row
        for row in rows
        if (unit_of(row) in arguments.units or row["id"] in arguments.rows)
        and not row["status"].startswith(SKIPPED)
    ]
    if not selected:
        sys.exit("no mutant row belongs to the units or rows given")

    work = arguments.work.resolve()
    work.mkdir(parents=True, exist_ok=True)
    statuses = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_row, row, work, arguments.timeout) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            identifier, status = future.result()
            statuses[identifier] = status

    rows = merge_statuses(arguments.table, statuses)
    tally = {}
    for row in rows:
        if row["id"] in statuses:
            tally[row["status"]] = tally.get(row["status"], 0) + 1
            print(f"{row['id']}  {row['status']:9} {row['class']:8} {row['file']}:{row['line']}  {row['new']}")

    waived = sum(1 for row in rows if row["status"].startswith("waived"))
    print(", ".join(f"{count} {status}" for status, count in sorted(tally.items())))
    if waived > 2:
        print(f"{waived} mutants waived, at most 2 may be")
    return 1 if tally.get("survived") or tally.get("timeout") or waived > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
