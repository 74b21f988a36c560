#!/usr/bin/env python3
# =============================================================================
# draw.py : draws one-line RTL faults into the mutant table
# =============================================================================

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

from mutants import read_table, table_lock, write_table

# =============================================================================
# Lines and classes
# =============================================================================

DECLARATION = re.compile(
    r"^(?:(?:module|endmodule|input|output|inout|logic|wire|reg|bit|byte|int|integer|"
    r"parameter|localparam|typedef|import|package|endpackage|genvar|function|"
    r"endfunction|task|endtask|interface|endinterface|modport|begin|end|endcase|"
    r"always_ff|always_comb|always_latch|always|initial|for|generate|endgenerate|"
    r"default|bind)\b|[.)(`])"
)
CONTROL = re.compile(
    r"\b(if|else|case|unique|priority)\b|state|valid|ready|enable|\ben\b|_en\b|\bwe\b|"
    r"push|pop|full|empty|load"
)
GENERATE_LABEL = re.compile(r"begin\s*:\s*g_")


def logic_lines(path):
    in_comment = False
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        code = text
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code = code.split("/*", 1)[0]
            in_comment = True
        code = code.split("//", 1)[0].strip()
        if not code or "\t" in text or "$" in code or GENERATE_LABEL.search(code):
            continue
        if DECLARATION.match(re.sub(r"^end\s+(?=else\s+if\b)", "", code)):
            continue
        if re.search(r"<=|=|\?|\bif\s*\(|^case\b|^assign\b", code):
            yield number, text.strip()


def classify(text):
    return "control" if CONTROL.search(text) else "datapath"


# =============================================================================
# Faults
# =============================================================================


def swap_arms(text):
    match = re.match(r"^(.*[=(]\s*)([^?;]+?)\s*\?\s*([^:;?]+?)\s*:\s*([^:;?]+?)(\s*[;)].*)$", text)
    if not match:
        return None
    head, condition, first, second, tail = match.groups()
    return f"{head}{condition} ? {second} : {first}{tail}"


def invert_condition(text):
    match = re.match(r"^((?:end else )?(?:else )?if\s*)\((.*)\)(\s*begin)?$", text)
    if not match:
        return None
    head, condition, tail = match.groups()
    return f"{head}(!({condition})){tail or ''}"


def replace_first(pattern, replacement):
    def fault(text):
        changed = re.sub(pattern, replacement, text, count=1)
        return changed if changed != text else None

    return fault


# Fixed operator list, in the order faults are offered to shuf.
FAULTS = [
    ("eq-to-ne", replace_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne-to-eq", replace_first(r"!=(?!=)", "==")),
    ("and-to-or", replace_first(r"&&", "||")),
    ("or-to-and", replace_first(r"\|\|", "&&")),
    ("plus-to-minus", replace_first(r"(?<=\s)\+(?=\s)", "-")),
    ("minus-to-plus", replace_first(r"(?<=\s)-(?=\s)", "+")),
    ("lt-to-le", replace_first(r"(?<=\s)<(?=\s)", "<=")),
    ("gt-to-ge", replace_first(r"(?<=\s)>(?=\s)", ">=")),
    ("one-to-zero", replace_first(r"1'b1", "1'b0")),
    ("zero-to-one", replace_first(r"1'b0", "1'b1")),
    ("swap-arms", swap_arms),
    ("invert-condition", invert_condition),
    ("drop-not", replace_first(r"[~!](?!=)", "")),
    ("bitand-to-bitor", replace_first(r"(?<![&])&(?![&])", "|")),
]


def faults_of(text):
    found = []
    for name, fault in FAULTS:
        changed = fault(text)
        if changed is not None and changed != text:
            found.append((name, changed))
    return found


# =============================================================================
# Draw
# =============================================================================


def random_source(seed, directory):
    path = Path(directory) / "random_source"
    with open(path, "wb") as source:
        for block in range(1 << 14):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuf(items, count, source):
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="".join(f"{item}\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/table.tsv"))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that must catch these faults")
    parser.add_argument("--class", dest="kind", choices=["control", "datapath"])
    parser.add_argument("files", nargs="+")
    arguments = parser.parse_args()

    with table_lock(arguments.table):
        draw(arguments)


def draw(arguments):
    rows = read_table(arguments.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    candidates = {}
    for file in arguments.files:
        for number, text in logic_lines(file):
            if (file, number) in taken or not faults_of(text):
                continue
            if arguments.kind is None or classify(text) == arguments.kind:
                candidates[f"{file}:{number}"] = text
    if not candidates:
        sys.exit("no line left to draw from")

    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    with tempfile.TemporaryDirectory() as directory:
        source = random_source(arguments.seed, directory)
        for key in shuf(candidates, arguments.count, source):
            file, number = key.rsplit(":", 1)
            text = candidates[key]
            faults = faults_of(text)
            choice = shuf([str(index) for index in range(len(faults))], 1, source)[0]
            name, changed = faults[int(choice)]
            rows.append(
                {
                    "id": f"M{next_id:03d}",
                    "file": file,
                    "line": number,
                    "class": classify(text),
                    "old": text,
                    "new": changed,
                    "test": arguments.test,
                    "status": "drawn",
                }
            )
            print(f"M{next_id:03d} {file}:{number} {name}: {changed}")
            next_id += 1
    write_table(arguments.table, rows)


if __name__ == "__main__":
    main()
