#!/usr/bin/env python3
# =============================================================================
# make_noise.py : noise image that codes at the cost cap
# =============================================================================

import argparse
from pathlib import Path

import numpy as np

MIDDLE = 512
SWING = 100
SEED = 1912


def main():
    parser = argparse.ArgumentParser(description="Writes a 10-bit noise image.")
    parser.add_argument("--size", default="256x64", help="WIDTHxHEIGHT")
    parser.add_argument("output", type=Path, help="PPM file to write")
    arguments = parser.parse_args()
    width, height = (int(value) for value in arguments.size.split("x"))

    # Uniform noise of +-100 codes around mid-grey in R, G and B costs
    # transform and DPCM close to the cap at the QP values the reset tables
    # reach at 10 bpp.
    generator = np.random.default_rng(SEED)
    pixels = generator.integers(MIDDLE - SWING, MIDDLE + SWING + 1, size=(height, width, 3))

    arguments.output.parent.mkdir(parents=True, exist_ok=True)
    temporary = arguments.output.with_suffix(".tmp")
    with open(temporary, "wb") as stream:
        stream.write(f"P6\n{width} {height}\n1023\n".encode("ascii"))
        stream.write(pixels.astype(">u2").tobytes())
    temporary.replace(arguments.output)


if __name__ == "__main__":
    main()
