#!/usr/bin/env python3
# =============================================================================
# psnr.py : RGB PSNR of decoded images against the test set
# =============================================================================

import argparse
import math
import sys
from pathlib import Path

import numpy as np

MANIFEST_COLUMNS = ["name", "file", "depth", "kind", "source"]
DEPTHS = (8, 10)
KINDS = ("image", "noise")


class ImageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Input files
# -----------------------------------------------------------------------------

def read_ppm(path):
    try:
        data = Path(path).read_bytes()
    except OSError as error:
        raise ImageError(f"cannot read {path.name}: {error.strerror}")

    # Header tokens, skipping comments
    tokens = []
    position = 0
    while len(tokens) < 4:
        while position < len(data) and data[position:position + 1].isspace():
            position += 1
        if data[position:position + 1] == b"#":
            end = data.find(b"\n", position)
            position = len(data) if end < 0 else end + 1
            continue
        start = position
        while position < len(data) and not data[position:position + 1].isspace():
            position += 1
        if start == position:
            raise ImageError(f"{path.name}: truncated header")
        tokens.append(data[start:position])
    position += 1

    if tokens[0] != b"P6":
        raise ImageError(f"{path.name}: not a binary PPM (P6)")
    try:
        width, height, maxval = (int(token) for token in tokens[1:])
    except ValueError:
        raise ImageError(f"{path.name}: bad header")
    if width <= 0 or height <= 0 or not 0 < maxval < 65536:
        raise ImageError(f"{path.name}: bad header")

    sample_type = ">u1" if maxval < 256 else ">u2"
    expected = width * height * 3 * np.dtype(sample_type).itemsize
    if len(data) - position != expected:
        raise ImageError(
            f"{path.name}: {len(data) - position} data bytes, expected {expected}")
    pixels = np.frombuffer(data, dtype=sample_type, offset=position)
    pixels = pixels.reshape(height, width, 3)
    if pixels.max() > maxval:
        raise ImageError(f"{path.name}: sample above maxval {maxval}")
    return pixels, maxval


def read_manifest(path):
    try:
        lines = Path(path).read_text().splitlines()
    except OSError as error:
        raise ImageError(f"cannot read manifest {path}: {error.strerror}")
    if not lines or lines[0].split("\t") != MANIFEST_COLUMNS:
        raise ImageError(f"{path}: header is not {' '.join(MANIFEST_COLUMNS)}")

    entries = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != len(MANIFEST_COLUMNS):
            raise ImageError(f"{path}:{number}: expected {len(MANIFEST_COLUMNS)} fields")
        entry = dict(zip(MANIFEST_COLUMNS, fields))
        if entry["depth"] not in ("8", "10") or entry["kind"] not in KINDS:
            raise ImageError(f"{path}:{number}: bad depth or kind")
        entry["depth"] = int(entry["depth"])
        entries.append(entry)
    names = [entry["name"] for entry in entries]
    if len(set(names)) != len(names):
        raise ImageError(f"{path}: duplicate image names")
    return entries


# -----------------------------------------------------------------------------
# Measurement
# -----------------------------------------------------------------------------

def psnr_ceiling(depth):
    # An exact image has infinite PSNR and would make any mean infinite, so
    # the mean takes each figure capped at 6 x depth + 12 dB, the ceiling
    # libvmaf uses (60 dB at 8 bits, 72 dB at 10 bits).
    return 6 * depth + 12


def compare(entry, reference_folder, decoded_folder):
    peak = (1 << entry["depth"]) - 1
    reference, reference_max = read_ppm(reference_folder / entry["file"])
    decoded, decoded_max = read_ppm(decoded_folder / entry["file"])
    if reference_max != peak:
        raise ImageError(f"reference {entry['file']} has maxval {reference_max}, expected {peak}")
    if decoded_max != peak:
        raise ImageError(f"decoded {entry['file']} has maxval {decoded_max}, expected {peak}")
    if decoded.shape != reference.shape:
        raise ImageError(
            f"decoded {entry['file']} is {decoded.shape[1]}x{decoded.shape[0]}, "
            f"expected {reference.shape[1]}x{reference.shape[0]}")

    difference = decoded.astype(np.int64) - reference.astype(np.int64)
    squared = np.square(difference)
    mse = squared.mean()
    psnr = math.inf if mse == 0 else 10 * math.log10(peak * peak / mse)
    return mse, int(np.abs(difference).max()), psnr


def format_db(value):
    return "inf" if math.isinf(value) else f"{value:.2f}"


def main():
    parser = argparse.ArgumentParser(
        description="RGB PSNR of decoded images against the test image set.")
    parser.add_argument("manifest", type=Path,
                        help="manifest.tsv beside the reference images")
    parser.add_argument("decoded", type=Path,
                        help="folder of decoded images with the same file names")
    parser.add_argument("--depth", type=int, choices=DEPTHS, action="append",
                        help="compare only images of this depth (repeatable)")
    parser.add_argument("--min-8bit", type=float, metavar="DB",
                        help="lowest mean PSNR of the 8-bit images")
    parser.add_argument("--min-10bit", type=float, metavar="DB",
                        help="lowest mean PSNR of the 10-bit images")
    parser.add_argument("--exact", nargs="+", default=[], metavar="NAME",
                        help="images that must be reconstructed exactly")
    arguments = parser.parse_args()

    try:
        entries = read_manifest(arguments.manifest)
    except ImageError as error:
        print(f"psnr.py: {error}", file=sys.stderr)
        return 1
    depths = arguments.depth or list(DEPTHS)
    entries = [entry for entry in entries if entry["depth"] in depths]
    reference_folder = arguments.manifest.parent
    limits = {8: arguments.min_8bit, 10: arguments.min_10bit}
    passed = 0
    failures = []

    # Per-image table
    results = {}
    print(f"{'image':16} {'depth':>5} {'kind':5} {'MSE':>12} {'max err':>7} {'PSNR dB':>8}")
    for entry in entries:
        try:
            mse, worst, psnr = compare(entry, reference_folder, arguments.decoded)
        except ImageError as error:
            failures.append(f"{entry['name']}: {error}")
            print(f"{entry['name']:16} {entry['depth']:5} {entry['kind']:5} {'failed':>12}")
            continue
        passed += 1
        results[entry["name"]] = psnr
        print(f"{entry['name']:16} {entry['depth']:5} {entry['kind']:5} "
              f"{mse:12.4f} {worst:7} {format_db(psnr):>8}")
    print()

    # Means over the non-noise images
    for depth in DEPTHS:
        members = [entry for entry in entries
                   if entry["depth"] == depth and entry["kind"] == "image"]
        limit = limits[depth]
        if not members:
            if limit is not None:
                failures.append(f"no {depth}-bit images to average")
            continue
        values = [min(results[entry["name"]], psnr_ceiling(depth))
                  for entry in members if entry["name"] in results]
        if len(values) != len(members):
            mean_text = "undefined, images failed"
            if limit is not None:
                failures.append(f"{depth}-bit mean undefined because images failed")
        else:
            mean = sum(values) / len(values)
            mean_text = f"{mean:.2f} dB"
            if limit is not None:
                if mean < limit:
                    failures.append(f"{depth}-bit mean {mean:.2f} dB is below {limit:.2f} dB")
                else:
                    passed += 1
        limit_text = "" if limit is None else f", limit {limit:.2f} dB"
        print(f"mean {depth:2}-bit over {len(members)} images "
              f"(capped at {psnr_ceiling(depth)} dB): {mean_text}{limit_text}")

        # Figures without the exact images, printed only
        lossy = [(results[entry["name"]], entry["name"]) for entry in members
                 if entry["name"] in results and not math.isinf(results[entry["name"]])]
        if lossy and len(values) == len(members):
            lossy_mean = sum(min(psnr, psnr_ceiling(depth)) for psnr, _ in lossy) / len(lossy)
            worst_psnr, worst_name = min(lossy)
            print(f"mean {depth:2}-bit over {len(lossy)} images not exact: "
                  f"{lossy_mean:.2f} dB, worst {worst_name} {worst_psnr:.2f} dB")

    # Exact reconstruction
    known = {entry["name"] for entry in entries}
    for name in arguments.exact:
        if name not in known:
            failures.append(f"{name}: not among the compared images")
        elif name in results:
            if math.isinf(results[name]):
                passed += 1
            else:
                failures.append(f"{name}: not reconstructed exactly")

    if not entries:
        failures.append("no images to compare")
    for failure in failures:
        print(f"FAIL {failure}")
    print(f"psnr: {passed} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
