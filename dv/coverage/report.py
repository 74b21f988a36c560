#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover-point figures of merged coverage
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path


def list_files(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = re.sub(r"(#|//).*", "", line).strip()
        if line.endswith((".sv", ".v")):
            files.append(line)
    return files


# Each point is a line C '<key>' <count>, the key holding fields as
# \x01 name \x02 value.
def read_points(path):
    points = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"{path}:{number}: unparsed line")
        fields = {}
        for part in match.group(1).split("\x01"):
            if part:
                name, _, value = part.partition("\x02")
                fields[name] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != 5 or not parts[4].strip():
            sys.exit(f"{path}:{number}: need file, line, kind, text and reason")
        file, first, kind, text, reason = parts
        if kind not in ("line", "branch", "all"):
            sys.exit(f"{path}:{number}: kind must be line, branch or all")
        exclusions.append({"where": f"{path}:{number}", "file": file, "line": int(first),
                           "kind": kind, "text": text, "reason": reason, "used": 0})
    return exclusions


# Cover points are the c_ labels of the test plan's section on them.
def read_plan_points(path):
    text = Path(path).read_text()
    match = re.search(r"^3 Cover Points\n=+\n(.*?)^4 ", text, re.S | re.M)
    if not match:
        sys.exit(f"{path}: no section 3 Cover Points")
    labels = re.findall(r"``(c_\w+)``", match.group(1))
    if not labels:
        sys.exit(f"{path}: no cover point labels in section 3")
    return labels


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--design", required=True, nargs="+")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--cover-module", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    design = sorted({f for path in args.design for f in list_files(path)
                     if f.startswith("rtl/") and not f.startswith("rtl/chk/")})
    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)
    failures = []

    # A source point is hit when any build or parameter set hit it.
    merged = {}
    for point in points:
        if point.get("t") not in ("line", "branch") or point.get("f") not in design:
            continue
        key = (point["f"], int(point["l"]), point.get("n"), point["t"], point.get("o"))
        merged[key] = merged.get(key, 0) + point["count"]

    sources = {f: Path(f).read_text().splitlines() for f in design}
    for exclusion in exclusions:
        lines = sources.get(exclusion["file"])
        if lines is None:
            failures.append(f"{exclusion['where']}: {exclusion['file']} is not a design file")
        elif not 0 < exclusion["line"] <= len(lines) or \
                exclusion["text"] not in lines[exclusion["line"] - 1]:
            failures.append(f"{exclusion['where']}: line {exclusion['line']} of "
                            f"{exclusion['file']} no longer holds '{exclusion['text']}'")

    counts = defaultdict(lambda: [0, 0, 0, 0, 0])
    missed = []
    for (file, line, _, kind, comment), count in sorted(merged.items()):
        excluded = False
        for exclusion in exclusions:
            if exclusion["file"] == file and exclusion["line"] == line and \
                    exclusion["kind"] in ("all", kind):
                exclusion["used"] += 1
                excluded = True
        row = counts[file]
        if excluded:
            row[4] += 1
            continue
        index = 0 if kind == "line" else 2
        row[index + 1] += 1
        if count:
            row[index] += 1
        else:
            missed.append(f"{file}:{line} {kind} {comment}")
    for exclusion in exclusions:
        if not exclusion["used"]:
            failures.append(f"{exclusion['where']}: excludes no point")

    report = [f"{'File':34} {'Lines':>15} {'Branches':>15} {'Excluded':>8}"]
    total = [0, 0, 0, 0, 0]
    for file in design:
        row = counts.get(file)
        if row is None:
            report.append(f"{file:34} {'no points':>15}")
            continue
        total = [a + b for a, b in zip(total, row)]
        report.append(f"{file:34} {row[0]:>5}/{row[1]:<5} {percent(row[0], row[1]):3.0f}% "
                      f"{row[2]:>5}/{row[3]:<5} {percent(row[2], row[3]):3.0f}% {row[4]:>8}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    report.append(f"{'Total':34} {total[0]:>5}/{total[1]:<5} {line_percent:3.1f}% "
                  f"{total[2]:>5}/{total[3]:<5} {branch_percent:3.1f}% {total[4]:>8}")
    if not total[1] or not total[3]:
        failures.append("no line or branch point of the design in the data")
    if line_percent < args.target:
        failures.append(f"line coverage {line_percent:.1f}% is under {args.target:g}%")
    if branch_percent < args.target:
        failures.append(f"branch coverage {branch_percent:.1f}% is under {args.target:g}%")

    # Cover points
    labels = read_plan_points(args.plan)
    hits = defaultdict(int)
    found = set()
    for point in points:
        if point.get("t") == "user" and point.get("f") == args.cover_module:
            found.add(point.get("o"))
            hits[point.get("o")] += point["count"]
    report.append("")
    report.append(f"{'Cover point':34} {'Hits':>10}")
    for label in labels:
        if label not in found:
            report.append(f"{label:34} {'absent':>10}")
            failures.append(f"cover point {label} is not in the data")
        else:
            report.append(f"{label:34} {hits[label]:>10}")
            if not hits[label]:
                failures.append(f"cover point {label} was not hit")
    for label in sorted(found - set(labels)):
        failures.append(f"cover point {label} is not in the test plan")

    report.append("")
    report.append(f"Points missed: {len(missed)}")
    report.extend(missed)
    Path(args.out).write_text("\n".join(report) + "\n")
    print("\n".join(report[:len(design) + 3 + len(labels) + 2]))
    print(f"missed points listed in {args.out}")
    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        sys.exit(1)
    print(f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{len(labels)} cover points hit")


if __name__ == "__main__":
    main()
