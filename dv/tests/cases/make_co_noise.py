#!/usr/bin/env python3
# =============================================================================
# make_co_noise.py : 10-bit image with Co noise in two block runs
# =============================================================================

import argparse
from pathlib import Path

import numpy as np

SEED = 1913
BLOCK_W = 8
WIDE_SLICE = 1912
LUMA = 512
CG = 0
CO_LIMIT = 1022

# Block columns of the 1912-pixel slice whose Co is noise
NOISY_RUNS = ((0, 36), (200, 238))


def main():
    parser = argparse.ArgumentParser(description="Writes a 10-bit image with Co noise.")
    parser.add_argument("--size", default="1920x64", help="WIDTHxHEIGHT")
    parser.add_argument("output", type=Path, help="PPM file to write")
    arguments = parser.parse_args()
    width, height = (int(value) for value in arguments.size.split("x"))

    # Y and Cg are one value everywhere. Co is flat outside the runs and
    # uniform over nearly its whole range inside them, the most that keeps R
    # and B in range with t at mid-grey.
    generator = np.random.default_rng(SEED)
    co = np.zeros((height, width), dtype=np.int64)
    for first, last in NOISY_RUNS:
        left = first * BLOCK_W
        right = min((last + 1) * BLOCK_W, WIDE_SLICE, width)
        co[:, left:right] = generator.integers(-CO_LIMIT, CO_LIMIT + 1, size=(height, right - left))

    # Inverse YCoCg-R of the slice format
    t = LUMA - (CG >> 1)
    green = CG + t
    blue = t - (co >> 1)
    red = blue + co
    pixels = np.stack([red, np.full_like(co, green), blue], axis=-1)
    assert pixels.min() >= 0 and pixels.max() <= 1023

    arguments.output.parent.mkdir(parents=True, exist_ok=True)
    temporary = arguments.output.with_suffix(".tmp")
    with open(temporary, "wb") as stream:
        stream.write(f"P6\n{width} {height}\n1023\n".encode("ascii"))
        stream.write(pixels.astype(">u2").tobytes())
    temporary.replace(arguments.output)


if __name__ == "__main__":
    main()
