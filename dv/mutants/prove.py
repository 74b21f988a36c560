#!/usr/bin/env python3
# =============================================================================
# prove.py : equivalence proof of a mutated module against the original
# =============================================================================

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

# =============================================================================
# Sources
# =============================================================================


# Packages come from the design list in its order, the module from its own file.
def sources(root, file):
    design = (root / "rtl/sch.f").read_text().splitlines()
    packages = [line.split("#")[0].strip() for line in design]
    packages = [root / line for line in packages if line.endswith("_pkg.sv")]
    return [str(path) for path in packages] + [str(root / file)]


def read_script(root, file, top):
    return f"read_slang {' '.join(sources(root, file))} --top {top}\nprep -top {top}\n"


def reads(root, file, top, work, name):
    script = work / f"read_{name}.ys"
    script.write_text(read_script(root, file, top))
    result = subprocess.run(
        ["yosys", "-q", "-l", str(work / f"read_{name}.log"), str(script)],
        capture_output=True,
        text=True,
    )
    return result.returncode == 0


# =============================================================================
# Proof
# =============================================================================


# Registers and wires are matched by name, and the matched points are proved
# equal by induction over two clocks.
def proof_script(gold, gate, file, top):
    return (
        read_script(gold, file, top)
        + f"rename {top} gold\ndesign -stash gold\n"
        + read_script(gate, file, top)
        + f"rename {top} gate\ndesign -stash gate\n"
        + "design -copy-from gold -as gold gold\n"
        + "design -copy-from gate -as gate gate\n"
        + "equiv_make gold gate equiv\nhierarchy -top equiv\nasync2sync\n"
        + "equiv_struct\nequiv_simple -seq 2\nequiv_induct -seq 2\nequiv_status -assert\n"
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gold", type=Path, required=True, help="tree with the original module")
    parser.add_argument("--gate", type=Path, required=True, help="tree with the mutated module")
    parser.add_argument("--file", required=True, help="RTL file of the module")
    parser.add_argument("--work", type=Path, required=True)
    arguments = parser.parse_args()

    top = Path(arguments.file).stem
    work = arguments.work.resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    # A mutant that does not read is a build error, an original that does not
    # read fails the proof.
    if not reads(arguments.gate.resolve(), arguments.file, top, work, "gate"):
        print(f"mutated {top} does not read")
        return 1
    print(f"START prove.py: {top}, original against mutant")
    if not reads(arguments.gold.resolve(), arguments.file, top, work, "gold"):
        print(f"FAIL prove.py: original {top} does not read")
        return 1

    script = work / "proof.ys"
    script.write_text(
        proof_script(arguments.gold.resolve(), arguments.gate.resolve(), arguments.file, top)
    )
    log = work / "proof.log"
    result = subprocess.run(
        ["yosys", "-q", "-l", str(log), str(script)], capture_output=True, text=True
    )
    status = [line.strip() for line in log.read_text().splitlines() if "proven" in line]
    print("\n".join(status[-2:]))
    proven = "Equivalence successfully proven!" in log.read_text()
    if result.returncode == 0 and proven:
        print(f"PASS prove.py: {top} proved equivalent to its mutant")
        return 0
    print(f"FAIL prove.py: {top} not proved equivalent (exit {result.returncode})")
    print(result.stderr[-2000:], end="")
    return 1


if __name__ == "__main__":
    sys.exit(main())
