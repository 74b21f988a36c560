#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs make test targets and tallies results
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path


# A known issue is a line of three fields: the test name, the expectation it
# excuses in double quotes, and the reason. A test with several expectations
# is listed once for each.
KNOWN_ISSUE = re.compile(r'(\S+)\s+"([^"]+)"\s+(\S.*)')


# Returns each listed test with its expectations and reasons in file order.
def read_known_issues(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = KNOWN_ISSUE.fullmatch(line)
        if not match:
            sys.exit(
                f"{path}:{number}: a known issue needs a test name, an expectation and a reason"
            )
        name, expectation, reason = match.groups()
        listed = known.setdefault(name, {})
        if expectation in listed:
            sys.exit(f'{path}:{number}: test {name} lists "{expectation}" twice')
        listed[expectation] = reason
    return known


# =============================================================================
# Job slots of make
# =============================================================================


# Under make -j a process holds one job slot from its start and takes a token
# from make's jobserver for every further child it runs at once, so that
# every target of the make call shares one budget. Without a jobserver the
# slots are unlimited and the caller's own limit applies.
class JobSlots:
    def __init__(self):
        self.read_fd = self.write_fd = None
        self.pass_fds = ()
        self.own_free = True
        self.lock = threading.Lock()
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-(?:auth|fds)=(\d+),(\d+)", flags)
        try:
            if fifo:
                self.read_fd = self.write_fd = os.open(fifo.group(1), os.O_RDWR)
            elif pipe:
                read_fd, write_fd = int(pipe.group(1)), int(pipe.group(2))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
                self.pass_fds = (read_fd, write_fd)
        except OSError:
            self.read_fd = self.write_fd = None

    def acquire(self):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        if self.read_fd is None:
            return None
        while True:
            try:
                token = os.read(self.read_fd, 1)
            except InterruptedError:
                continue
            if token:
                return token

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif self.write_fd is not None:
            os.write(self.write_fd, token)


SLOTS = JobSlots()


# =============================================================================
# Running and judging
# =============================================================================


EXCUSE_VARIABLE = "SCH_TB_KNOWN_ISSUE"
KNOWN_LINE = re.compile(r"KNOWN cycle \d+: (.*)")


def excuses(expectation, message):
    return message == expectation or message.startswith(expectation + " (")


def excusing(expectations, message):
    return next((item for item in expectations if excuses(item, message)), None)


def known_messages(log_text):
    return [line for line in log_text.splitlines() if line.startswith("KNOWN")]


# A test passes when its command exits 0, prints a line starting with PASS and
# prints no line starting with FAIL. A line starting with KNOWN is a failure
# excused by the harness, which is allowed only in a test listed with an
# expectation that excuses it. Returns None or the reason of the failure.
def judge(returncode, log_text, expectations=()):
    lines = log_text.splitlines()
    passed = any(line.startswith("PASS") for line in lines)
    failed = any(line.startswith("FAIL") for line in lines)
    if returncode != 0:
        return f"exit {returncode}"
    if failed:
        return "FAIL line"
    if not passed:
        return "no PASS line"
    for line in known_messages(log_text):
        if not expectations:
            return "KNOWN line in a test not listed"
        match = KNOWN_LINE.fullmatch(line)
        if not match or excusing(expectations, match.group(1)) is None:
            return "KNOWN line of another expectation"
    return None


# Runs a command with its output in a log, in a job slot of its own. The whole
# process group is killed on a time-out, so no simulator is left behind.
# The expectations of a known issue reach the command one a line, only when
# they are given and never from the caller's environment. Returns None on a
# time-out.
def run_logged(command, log_path, timeout, cwd=None, expectations=()):
    environment = dict(os.environ)
    environment.pop(EXCUSE_VARIABLE, None)
    if expectations:
        environment[EXCUSE_VARIABLE] = "\n".join(expectations)
    token = SLOTS.acquire()
    try:
        with open(log_path, "w") as log:
            process = subprocess.Popen(
                command,
                cwd=cwd,
                env=environment,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                start_new_session=True,
                pass_fds=SLOTS.pass_fds,
            )
            try:
                return process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None
    finally:
        SLOTS.release(token)


# A test ends as PASS, as KNOWN with the first excused failure of each
# expectation that failed, or as FAIL with its reason.
def run_one(name, make, log_dir, timeout, expectations=()):
    log_path = log_dir / f"{name}.log"
    start = time.monotonic()
    command = [make, "--no-print-directory", "-s", f"run-{name}"]
    returncode = run_logged(command, log_path, timeout, expectations=expectations)
    seconds = time.monotonic() - start
    if returncode is None:
        return name, ("FAIL", f"time-out after {timeout} s"), seconds, log_path
    log_text = log_path.read_text(errors="replace")
    reason = judge(returncode, log_text, expectations)
    if reason is not None:
        return name, ("FAIL", reason), seconds, log_path

    first = {}
    for line in known_messages(log_text):
        message = KNOWN_LINE.fullmatch(line).group(1)
        first.setdefault(excusing(expectations, message), message)
    if first:
        return name, ("KNOWN", list(first.values())), seconds, log_path
    return name, ("PASS", ""), seconds, log_path


# =============================================================================
# Verdicts
# =============================================================================


# A verdict file holds the time taken, then PASS, KNOWN or the reason of the
# failure, and after KNOWN the excused failures, one a line. A test without
# one has not run to its end in this make call.
def write_verdict(log_dir, name, outcome, seconds):
    path = log_dir / f"{name}.verdict"
    part = path.with_suffix(".part")
    verdict, detail = outcome
    lines = [f"{seconds:.1f}", detail if verdict == "FAIL" else verdict]
    if verdict == "KNOWN":
        lines += detail
    part.write_text("\n".join(lines) + "\n")
    part.replace(path)


def read_verdict(log_dir, name):
    log_path = log_dir / f"{name}.log"
    try:
        lines = (log_dir / f"{name}.verdict").read_text().splitlines()
        seconds, verdict = float(lines[0]), lines[1]
        detail = lines[2:] if verdict == "KNOWN" else ""
    except (OSError, ValueError, IndexError):
        return ("FAIL", "no verdict"), 0.0, log_path
    if verdict == "KNOWN" and not detail:
        return ("FAIL", "KNOWN verdict without an excused failure"), seconds, log_path
    if verdict in ("PASS", "KNOWN"):
        return (verdict, detail), seconds, log_path
    return ("FAIL", verdict), seconds, log_path


# A listed test counts as failed as listed only when every excused failure
# matches one of its expectations and nothing else failed. Any other failure
# of it fails the run. An expectation that did not fail is only noted.
def tally(tests, outcomes, known):
    passed = failed = known_failed = 0
    for name in tests:
        (verdict, detail), seconds, log_path = outcomes[name]
        listed = known.get(name, {})
        if verdict == "PASS":
            passed += 1
            note = "  (listed as a known issue, remove it)" if listed else ""
            print(f"PASS   {name:32} {seconds:7.1f} s{note}")
            continue

        matched = [excusing(listed, message) for message in detail] if verdict == "KNOWN" else []
        if matched and None not in matched:
            known_failed += 1
            print(f"KNOWN  {name:32} {seconds:7.1f} s  {detail[0]}: {listed[matched[0]]}")
            for message, expectation in zip(detail[1:], matched[1:]):
                print(f"{'':51}{message}: {listed[expectation]}")
            for expectation in listed:
                if expectation not in matched:
                    print(f'note: {name} did not fail "{expectation}", remove that line')
            continue

        if verdict == "KNOWN":
            unlisted = detail[matched.index(None)]
            detail = f"excused failure not listed for this test ({unlisted})"
        failed += 1
        print(f"FAIL   {name:32} {seconds:7.1f} s  {detail}, see {log_path}")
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


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", type=Path, default=Path("dv/known_issues.txt"))
    parser.add_argument("--logs", type=Path, default=Path("build/tests"))
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--one", action="store_true", help="run the test given and write its verdict")
    mode.add_argument("--tally", action="store_true", help="tally the verdicts of the tests given")
    parser.add_argument("tests", nargs="*")
    arguments = parser.parse_args()

    tests = list(dict.fromkeys(arguments.tests))
    arguments.logs.mkdir(parents=True, exist_ok=True)

    known = read_known_issues(arguments.known)

    def expectations(name):
        return tuple(known.get(name, ()))

    # A verdict is removed first, so that a run cut short leaves none.
    if arguments.one:
        if len(tests) != 1:
            sys.exit("--one takes exactly one test")
        name = tests[0]
        (arguments.logs / f"{name}.verdict").unlink(missing_ok=True)
        _, outcome, seconds, _ = run_one(
            name, arguments.make, arguments.logs, arguments.timeout, expectations(name)
        )
        write_verdict(arguments.logs, name, outcome, seconds)
        return 0

    outcomes = {}
    if arguments.tally:
        for name in tests:
            outcomes[name] = read_verdict(arguments.logs, name)
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
            futures = [
                pool.submit(
                    run_one,
                    name,
                    arguments.make,
                    arguments.logs,
                    arguments.timeout,
                    expectations(name),
                )
                for name in tests
            ]
            for future in concurrent.futures.as_completed(futures):
                name, outcome, seconds, log_path = future.result()
                outcomes[name] = (outcome, seconds, log_path)
    return tally(tests, outcomes, known)


if __name__ == "__main__":
    sys.exit(main())
