#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs make test targets and tallies results
# =============================================================================

import argparse
import concurrent.futures
import os
import signal
import subprocess
import sys
import time
from pathlib import Path


def read_known_issues(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"{path}:{number}: a known issue needs a test name and a reason")
        known[parts[0]] = parts[1]
    return known


# A test passes when its command exits 0, prints a line starting with PASS and
# prints no line starting with FAIL.
def judge(returncode, log_text):
    lines = log_text.splitlines()
    passed = any(line.startswith("PASS") for line in lines)
    failed = any(line.startswith("FAIL") for line in lines)
    if returncode != 0:
        return f"exit {returncode}"
    if failed:
        return "FAIL line"
    if not passed:
        return "no PASS line"
    return None


# Runs a command with its output in a log. The whole process group is killed
# on a time-out, so no simulator is left behind. Returns None on a time-out.
def run_logged(command, log_path, timeout, cwd=None):
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            command,
            cwd=cwd,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def run_one(name, make, log_dir, timeout):
    log_path = log_dir / f"{name}.log"
    start = time.monotonic()
    returncode = run_logged([make, "--no-print-directory", "-s", f"run-{name}"], log_path, timeout)
    if returncode is None:
        reason = f"time-out after {timeout} s"
    else:
        reason = judge(returncode, log_path.read_text(errors="replace"))
    return name, reason, time.monotonic() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", type=Path, default=Path("dv/known_issues.txt"))
    parser.add_argument("--logs", type=Path, default=Path("build/tests"))
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("tests", nargs="*")
    arguments = parser.parse_args()

    known = read_known_issues(arguments.known)
    tests = list(dict.fromkeys(arguments.tests))
    arguments.logs.mkdir(parents=True, exist_ok=True)

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [
            pool.submit(run_one, name, arguments.make, arguments.logs, arguments.timeout)
            for name in tests
        ]
        for future in concurrent.futures.as_completed(futures):
            name, reason, seconds, log_path = future.result()
            outcomes[name] = (reason, seconds, log_path)

    passed = failed = known_failed = 0
    for name in tests:
        reason, seconds, log_path = outcomes[name]
        if reason is None:
            passed += 1
            note = "  (listed as a known issue, remove it)" if name in known else ""
            print(f"PASS   {name:32} {seconds:7.1f} s{note}")
        elif name in known:
            known_failed += 1
            print(f"KNOWN  {name:32} {seconds:7.1f} s  {reason}: {known[name]}")
        else:
            failed += 1
            print(f"FAIL   {name:32} {seconds:7.1f} s  {reason}, see {log_path}")
    for name in known:
        if name not in outcomes:
            print(f"note: known issue {name} names no test that ran")
    if known_failed:
        print(f"{known_failed} known {'issue' if known_failed == 1 else 'issues'} failed as listed")
    if not tests:
        print("no test was given")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
