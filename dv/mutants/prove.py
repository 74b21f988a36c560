#!/usr/bin/env python3
# =============================================================================
# prove.py : equivalence proof of a mutated module against the original
# =============================================================================

import argparse
import os
import re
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


# The partitions that eqy cuts from the matched points are each proved by
# induction over a few clocks.
def eqy_config(gold, gate, file, top):
    return (
        "[gold]\n" + read_script(gold, file, top)
        + "\n[gate]\n" + read_script(gate, file, top)
        + "\n[strategy sat]\nuse sat\ndepth 5\n"
    )


# =============================================================================
# Two-copy proof
# =============================================================================

# A unit whose mutant cannot be matched point by point, such as a changed
# reset value, has a harness of its own in proofs/. It runs the original and
# the renamed mutant from one power-up state, states the assumptions the
# proof rests on, and is proved by k-induction.
def harness_files(root, top):
    return sorted((root / "dv/mutants/proofs").glob(f"{top}_*.sv"))


def renamed_gate(gate, file, top, work):
    text = (gate / file).read_text()
    renamed, count = re.subn(rf"^module {top}\b", f"module {top}_gate", text, count=1, flags=re.M)
    path = work / f"{top}_gate.sv"
    path.write_text(renamed)
    return path if count == 1 else None


def miter_script(gold, file, top, gate_path, harness):
    files = sources(gold, file)[:-1] + [str(path) for path in harness]
    files += [str(gold / file), str(gate_path)]
    return f"read_slang {' '.join(files)} --top {top}_miter\nprep -top {top}_miter\n"


def sby_config(gold, file, top, gate_path, harness, mode, depth):
    return f"[options]\nmode {mode}\ndepth {depth}\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n" + (
        miter_script(gold, file, top, gate_path, harness)
    )


def run_sby(config, folder):
    result = subprocess.run(
        ["sby", "-f", str(config), "-d", str(folder)],
        capture_output=True,
        text=True,
        env={**os.environ, "TMPDIR": "/tmp"},
    )
    return result, result.returncode == 0 and "DONE (PASS, rc=0)" in result.stdout


def miter_reads(gold, file, top, gate_path, harness, work, name):
    script = work / f"read_{name}.ys"
    script.write_text(miter_script(gold, file, top, gate_path, harness))
    result = subprocess.run(
        ["yosys", "-q", "-l", str(work / f"read_{name}.log"), str(script)],
        capture_output=True,
        text=True,
    )
    return result.returncode == 0


# The harness is read first with the original in both places, then with the
# mutant, so that a mutant that does not read is told from a harness that
# does not. The proof is k-induction of depth 1.
def prove_two_copies(gold, gate, file, top, work, harness):
    (work / "original").mkdir()
    original = renamed_gate(gold, file, top, work / "original")
    gate_path = renamed_gate(gate, file, top, work)
    if gate_path is None or not miter_reads(gold, file, top, gate_path, harness, work, "gate"):
        print(f"mutated {top} does not read")
        return 1
    print(f"START prove.py: {top}, original against mutant in two copies")
    if original is None or not miter_reads(gold, file, top, original, harness, work, "gold"):
        print(f"FAIL prove.py: the two-copy harness of {top} does not read")
        return 1
    config = work / "proof.sby"
    config.write_text(sby_config(gold, file, top, gate_path, harness, "prove", 1))
    result, proved = run_sby(config, work / "sby")
    (work / "proof.log").write_text(result.stdout + result.stderr)
    summary = [line.strip() for line in result.stdout.splitlines() if "DONE" in line]
    print("\n".join(summary[-1:]))
    if not proved:
        print(f"FAIL prove.py: {top} not proved equivalent (exit {result.returncode})")
        print(result.stdout[-2000:], end="")
        return 1

    # The harness's cover statements must be reached, so that its assumptions
    # are shown to leave the mutant's case open.
    cover = work / "cover.sby"
    cover.write_text(sby_config(gold, file, top, gate_path, harness, "cover", 8))
    result, reached = run_sby(cover, work / "cover")
    (work / "cover.log").write_text(result.stdout + result.stderr)
    if not reached:
        print(f"FAIL prove.py: the cover of the {top} harness was not reached, so the proof is empty")
        print(result.stdout[-2000:], end="")
        return 1
    print(f"PASS prove.py: {top} proved equivalent to its mutant by its two-copy harness")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gold", type=Path, required=True, help="tree with the original module")
    parser.add_argument("--gate", type=Path, required=True, help="tree with the mutated module")
    parser.add_argument("--file", required=True, help="RTL file of the module")
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=4, help="partitions proved at once")
    arguments = parser.parse_args()

    top = Path(arguments.file).stem
    work = arguments.work.resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    harness = harness_files(arguments.gold.resolve(), top)
    if harness:
        return prove_two_copies(
            arguments.gold.resolve(), arguments.gate.resolve(), arguments.file, top, work, harness
        )

    # A mutant that does not read is a build error, an original that does not
    # read fails the proof.
    if not reads(arguments.gate.resolve(), arguments.file, top, work, "gate"):
        print(f"mutated {top} does not read")
        return 1
    print(f"START prove.py: {top}, original against mutant")
    if not reads(arguments.gold.resolve(), arguments.file, top, work, "gold"):
        print(f"FAIL prove.py: original {top} does not read")
        return 1

    config = work / "proof.eqy"
    config.write_text(
        eqy_config(arguments.gold.resolve(), arguments.gate.resolve(), arguments.file, top)
    )
    result = subprocess.run(
        ["eqy", "-f", str(config), "-d", str(work / "eqy"), "-j", str(arguments.jobs)],
        capture_output=True,
        text=True,
    )
    log = work / "proof.log"
    log.write_text(result.stdout + result.stderr)
    summary = [line.strip() for line in result.stdout.splitlines() if "DONE" in line]
    print("\n".join(summary[-1:]))
    if result.returncode == 0 and "DONE (PASS, rc=0)" in result.stdout:
        print(f"PASS prove.py: {top} proved equivalent to its mutant")
        return 0
    print(f"FAIL prove.py: {top} not proved equivalent (exit {result.returncode})")
    print(result.stderr[-2000:], end="")
    return 1


if __name__ == "__main__":
    sys.exit(main())
