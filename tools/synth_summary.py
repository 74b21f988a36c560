#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : summary and timing verdict from a gatesyn log
# =============================================================================

import argparse
import re
import sys

RESULT = re.compile(
    r"\[FLOW-040\] (?P<cells>\d+) cells, (?P<registers>\d+) of them registers, "
    r"area (?P<area>[0-9.]+); the clock of (?P<period>[0-9.]+) ns is "
    r"(?:met with (?P<spare>[0-9.]+) ns to spare|missed by (?P<miss>[0-9.]+) ns)"
)
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (?P<start>\S+) to (?P<end>\S+?);")


def last_match(pattern, lines):
    found = None
    for line in lines:
        match = pattern.search(line)
        if match:
            found = match
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--title", default="synthesis")
    parser.add_argument("--out")
    parser.add_argument("--allow-miss", action="store_true")
    args = parser.parse_args()

    try:
        with open(args.log, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        print(f"cannot read the synthesis log: {error}")
        return 1

    # Both lines must be there and parse, else there is no result.
    result = last_match(RESULT, lines)
    latest = last_match(LATEST, lines)
    missing = [name for name, match in (("FLOW-040", result), ("FLOW-046", latest)) if not match]
    if missing:
        print(f"no parsable {' or '.join(missing)} line in {args.log}")
        return 1

    if result["miss"] is not None:
        slack = -float(result["miss"])
    else:
        slack = float(result["spare"])

    summary = [
        args.title,
        f"  cells      {result['cells']}",
        f"  registers  {result['registers']}",
        f"  area       {result['area']}",
        f"  slack      {slack:+.2f} ns at {result['period']} ns (layout estimate)",
        f"  path from  {latest['start']}",
        f"  path to    {latest['end']}",
    ]
    text = "\n".join(summary) + "\n"
    print(text, end="")
    if args.out:
        with open(args.out, "w", encoding="utf-8") as handle:
            handle.write(text)

    if slack < 0:
        if args.allow_miss:
            print("timing missed, allowed by SYNTH_ALLOW_MISS")
            return 0
        print("timing missed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
