#!/usr/bin/env python3
# =============================================================================
# verdict.py : pass or fail of each laid-out unit
# =============================================================================

import argparse
import sys
from pathlib import Path

KEYS = (
    "cells", "macros", "fillers", "cell_area_um2", "die_area_um2", "core_area_um2", "nets_routed",
    "nets_unrouted",
    "drc_violations", "supply_faults", "setup_slack_slow", "hold_slack_slow", "setup_slack_fast",
    "hold_slack_fast", "clock_latency_fast", "input_delay_min", "ports_timed", "ports_open",
    "ports_constant", "complete",
)
SLACKS = ("setup_slack_slow", "hold_slack_slow", "setup_slack_fast", "hold_slack_fast")


def read_checks(folder):
    try:
        lines = (folder / "check" / "check.txt").read_text().splitlines()
    except OSError:
        return None, ["no check results"]
    values = {}
    problems = []
    for line in lines:
        words = line.split()
        if len(words) != 2 or words[0] not in KEYS:
            problems.append(f"unparsed line: {line!r}")
            continue
        try:
            values[words[0]] = float(words[1])
        except ValueError:
            problems.append(f"unparsed value: {line!r}")
    for key in KEYS:
        if key not in values:
            problems.append(f"missing {key}")
    return values, problems


def read_equivalence(folder):
    problems = []
    for step, claim in (("synth", "synthesized netlist not proved equal to the RTL"),
                        ("route", "routed netlist not proved equal to the synthesized one")):
        try:
            words = (folder / "equiv" / step / "result.txt").read_text().split()
        except OSError:
            words = ["not run"]
        if not words or words[0] != "proved":
            problems.append(claim)
    if problems:
        return "failed", problems
    return "proved", []


def judge(root, unit):
    folder = root / unit
    values, problems = read_checks(folder)
    equivalence, equivalence_problems = read_equivalence(folder)
    problems += equivalence_problems
    if values:
        if values.get("nets_unrouted", 1) != 0:
            problems.append("unrouted nets")
        if values.get("nets_routed", 0) == 0:
            problems.append("no routed net")
        if values.get("drc_violations", 1) != 0:
            problems.append("router DRC violations")
        if values.get("supply_faults", 1) != 0:
            problems.append("supply nets not joined")
        if values.get("ports_open", 1) != 0:
            problems.append("ports without both delays")
        if values.get("input_delay_min", 1.0) > values.get("clock_latency_fast", 0.0):
            problems.append("minimum input delay past the earliest clock at the fast corner")
        for key in SLACKS:
            if values.get(key, -1.0) < 0.0:
                problems.append(f"negative {key.replace('_', ' ')}")
    return values, equivalence, problems


def row(unit, values, equivalence, problems):
    if not values or any(key not in values for key in KEYS):
        return f"{unit:<14}  {'not complete':<60}  failed"
    slacks = "  ".join(f"{values[key]:6.3f}" for key in SLACKS)
    verdict = "passed" if not problems else "failed"
    utilisation = 100.0 * values["cell_area_um2"] / values["core_area_um2"]
    return (f"{unit:<14}  {int(values['cells']):>7,}  {values['cell_area_um2'] / 1e6:6.3f}  "
            f"{values['die_area_um2'] / 1e6:6.3f}  {utilisation:4.1f}  {slacks}  "
            f"{values['clock_latency_fast']:6.3f}  {int(values['drc_violations']):>5}  "
            f"{equivalence:<8}  {verdict}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("root", type=Path)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--table", action="store_true")
    args = parser.parse_args()

    failed = False
    if args.table:
        print(f"{'Unit':<14}  {'Cells':>7}  {'Area':>6}  {'Die':>6}  {'Util':>4}  {'Setup':>6}  "
              f"{'Hold':>6}  {'Setup':>6}  {'Hold':>6}  {'Clock':>6}  {'DRC':>5}  {'Proof':<8}  "
              "Verdict")
        print(f"{'':<14}  {'':>7}  {'mm²':>6}  {'mm²':>6}  {'%':>4}  {'slow':>6}  {'slow':>6}  "
              f"{'fast':>6}  {'fast':>6}  {'fast':>6}  {'':>5}  {'':<8}")
    for unit in args.units:
        if not (args.root / unit).is_dir():
            print(f"{unit:<14}  not run")
            failed = True
            continue
        values, equivalence, problems = judge(args.root, unit)
        if args.table:
            print(row(unit, values, equivalence, problems))
        else:
            for problem in problems:
                print(f"pnr {unit}: {problem}")
            print(f"{'PASS' if not problems else 'FAIL'} pnr {unit}")
        failed = failed or bool(problems)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
