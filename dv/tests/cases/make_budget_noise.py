#!/usr/bin/env python3
# =============================================================================
# make_budget_noise.py : 8-bit noise that spends small slices to their end
# =============================================================================

import argparse
from pathlib import Path

import numpy as np

MIDDLE = 128
SWING = 20
SEED = 64


def main():
    parser = argparse.ArgumentParser(description="Writes an 8-bit noise image.")
    parser.add_argument("--size", default="1920x96", help="WIDTHxHEIGHT")
    parser.add_argument("output", type=Path, help="PPM file to write")
    arguments = parser.parse_args()
    width, height = (int(value) for value in arguments.size.split("x"))

    # Noise of +-20 codes around mid-grey at QP_INIT 8 costs transform and
    # DPCM more than the block budget, so slices of a few blocks run up to
    # the budget rule and some end with every slot of their region taken.
    generator = np.random.default_rng(SEED)
    pixels = generator.integers(MIDDLE - SWING, MIDDLE + SWING + 1, size=(height, width, 3))

    arguments.output.parent.mkdir(parents=True, exist_ok=True)
    temporary = arguments.output.with_suffix(".tmp")
    with open(temporary, "wb") as stream:
        stream.write(f"P6\n{width} {height}\n255\n".encode("ascii"))
        stream.write(pixels.astype(np.uint8).tobytes())
    temporary.replace(arguments.output)


if __name__ == "__main__":
    main()
