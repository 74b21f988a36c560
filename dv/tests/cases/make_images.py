#!/usr/bin/env python3
# =============================================================================
# make_images.py : test image set for the quality measurement
# =============================================================================

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

DEFAULT_SIZE = "1920x1080"
WIDTH_STEP = 64
HEIGHT_STEP = 8
FONT_FAMILY = "DejaVu Sans"
SWS_FLAGS = "accurate_rnd+full_chroma_int+bitexact"


# -----------------------------------------------------------------------------
# PPM output
# -----------------------------------------------------------------------------

def maxval_of(depth):
    return (1 << depth) - 1


def write_ppm(path, pixels, depth):
    maxval = maxval_of(depth)
    pixels = np.asarray(pixels)
    if pixels.ndim != 3 or pixels.shape[2] != 3:
        raise ValueError(f"{path.name}: expected height x width x 3 samples")
    if pixels.min() < 0 or pixels.max() > maxval:
        raise ValueError(f"{path.name}: sample outside 0..{maxval}")
    sample_type = ">u1" if maxval < 256 else ">u2"
    height, width = pixels.shape[:2]
    with open(path, "wb") as stream:
        stream.write(f"P6\n{width} {height}\n{maxval}\n".encode("ascii"))
        stream.write(pixels.astype(sample_type).tobytes())


def quantize(values, depth):
    maxval = maxval_of(depth)
    return np.clip(np.rint(values * maxval), 0, maxval).astype(np.int32)


# -----------------------------------------------------------------------------
# ffmpeg sources
# -----------------------------------------------------------------------------

def run_ffmpeg(source, filters, width, height, depth):
    # Ask for 16-bit RGB when a 10-bit image is wanted, so a deep source
    # keeps its own low bits instead of replicated 8-bit ones.
    pixel_format = "rgb24" if depth == 8 else "rgb48be"
    chain = ",".join(filters + [f"format={pixel_format}"])
    command = [
        "ffmpeg", "-nostdin", "-hide_banner", "-v", "error",
        "-f", "lavfi", "-i", source,
        "-sws_flags", SWS_FLAGS,
        "-vf", chain,
        "-frames:v", "1",
        "-f", "rawvideo", "-pix_fmt", pixel_format, "-",
    ]
    result = subprocess.run(command, capture_output=True)
    if result.returncode != 0:
        message = result.stderr.decode(errors="replace").strip()
        raise RuntimeError(f"ffmpeg failed on {source}: {message}")

    sample_type = ">u1" if depth == 8 else ">u2"
    samples = np.frombuffer(result.stdout, dtype=sample_type)
    if samples.size != width * height * 3:
        raise RuntimeError(
            f"ffmpeg gave {samples.size} samples for {source}, "
            f"expected {width * height * 3}")
    samples = samples.reshape(height, width, 3).astype(np.int64)
    if depth == 10:
        samples = (samples * 1023 + 32767) // 65535
    return samples.astype(np.int32)


def lavfi(source, options, frame=0):
    def make(width, height, depth):
        text = ":".join([f"s={width}x{height}"] + list(options))
        filters = [f"trim=start_frame={frame}"] if frame else []
        return run_ffmpeg(f"{source}={text}", filters, width, height, depth)
    return make


def gradients(width, height, depth):
    # Give every colour and end point, because the defaults are drawn from
    # a random seed that the seed option does not cover.
    options = [
        f"s={width}x{height}", "nb_colors=4", "type=linear",
        "c0=0x1a2a6c", "c1=0xb21f1f", "c2=0xfdbb2d", "c3=0x22c1c3",
        f"x0={width // 8}", f"y0={height // 4}",
        f"x1={width * 7 // 8}", f"y1={height * 3 // 4}",
    ]
    return run_ffmpeg("gradients=" + ":".join(options), [], width, height, depth)


def colorchart(width, height, depth):
    columns, rows = 6, 4
    patch = f"{width // columns}x{height // rows}"
    pad = f"pad={width}:{height}:(ow-iw)/2:(oh-ih)/2:color=black"
    return run_ffmpeg(f"colorchart=patch_size={patch}", [pad],
                      width, height, depth)


def find_font():
    if shutil.which("fc-match") is None:
        raise RuntimeError("fc-match not found (Debian package fontconfig)")
    result = subprocess.run(
        ["fc-match", "-f", "%{family}\n%{file}", FONT_FAMILY],
        capture_output=True, text=True)
    lines = result.stdout.splitlines()
    # Check the family, because fontconfig quietly substitutes another font
    # for a missing one and the text image would change without notice.
    if result.returncode != 0 or len(lines) != 2 or \
            lines[0].split(",")[0] != FONT_FAMILY:
        raise RuntimeError(
            f"font {FONT_FAMILY} not found (Debian package fonts-dejavu-core)")
    font_file = lines[1]
    if re.search(r"[:'\\,;\[\]]", font_file):
        raise RuntimeError(f"font path needs escaping: {font_file}")
    return font_file


TEXT_LINES = [
    "The quick brown fox jumps over the lazy dog 0123456789",
    "SPHINX OF BLACK QUARTZ JUDGE MY VOW",
    "Pack my box with five dozen liquor jugs (3.14159)",
    "Frame buffer line 1079 column 1919 RGB 8 and 10 bit",
    "How vexingly quick daft zebras jump",
    "abcdefghijklmnopqrstuvwxyz ABCDEFGHIJKLMNOPQRSTUVWXYZ",
    "Waltz bad nymph for quick jigs vex 2468 1357",
    "Jackdaws love my big sphinx of quartz",
]


def drawtext(width, height, depth):
    font_file = find_font()
    half = width // 2
    filters = []

    # Light text on the left, dark text on a light right half
    columns = [
        (16, ["0xffffff", "0xffd040", "0x80e0ff", "0xc0c0c0"]),
        (half + 16, ["0x101010", "0x2040a0", "0xa02020", "0x406040"]),
    ]
    sizes = [72, 48, 36, 28, 22, 18, 15, 13, 11, 10]
    for left, colours in columns:
        if left > half:
            filters.append(f"drawbox=x={half}:y=0:w={half}:h={height}"
                           f":color=0xf2f0e6:t=fill")
        top = 8
        line = 0
        while top < height:
            size = max(8, round(sizes[line % len(sizes)] * height / 1080))
            text = TEXT_LINES[line % len(TEXT_LINES)]
            colour = colours[line % len(colours)]
            filters.append(
                f"drawtext=fontfile={font_file}:expansion=none"
                f":text='{text}':fontsize={size}:fontcolor={colour}"
                f":x={left}:y={top}")
            top += size + max(2, size // 3)
            line += 1

    source = f"color=c=0x1c2430:s={width}x{height}"
    return run_ffmpeg(source, filters, width, height, depth)


# -----------------------------------------------------------------------------
# NumPy images
# -----------------------------------------------------------------------------

def grid(width, height):
    row, column = np.mgrid[0:height, 0:width]
    return column, row


def ramps(width, height, depth):
    x, y = grid(width, height)
    red = x / (width - 1)
    green = y / (height - 1)
    blue = (x + y) / (width + height - 2)
    return quantize(np.stack([red, green, blue], axis=-1), depth)


def ramps_10bit(width, height, depth):
    x, y = grid(width, height)
    band = 4 * y // height
    across = x / (width - 1)
    image = np.zeros((height, width, 3))

    # Grey ramp over the full range
    image[band == 0] = across[band == 0, None]

    # Crossed red and green
    mask = band == 1
    image[mask, 0] = 1 - across[mask]
    image[mask, 1] = across[mask]
    image[mask, 2] = 0.5

    # Diagonal colour ramp
    mask = band == 2
    diagonal = (x + y) / (width + height - 2)
    image[mask, 0] = across[mask]
    image[mask, 1] = diagonal[mask]
    image[mask, 2] = 1 - diagonal[mask]

    image = quantize(image, depth)

    # Shallow ramp of 64 codes, 480 to 543
    mask = band == 3
    shallow = 480 + (64 * x // width)
    image[mask] = shallow[mask, None]
    return image


def stepped_gradients(width, height, depth):
    x, y = grid(width, height)
    band = 4 * y // height
    image = np.zeros((height, width, 3))

    # Grey staircase of 16 steps
    steps = (16 * x // width) / 15
    image[band == 0] = steps[band == 0, None]

    # Red to blue in 32 steps
    mask = band == 1
    steps = (32 * x // width) / 31
    image[mask, 0] = 1 - steps[mask]
    image[mask, 1] = 0.25
    image[mask, 2] = steps[mask]

    # Diagonal hue bands
    mask = band == 2
    hue = (12 * (x + 2 * y) // (width + 2 * height)) / 12
    for channel, offset in enumerate((0, 1 / 3, 2 / 3)):
        wave = 0.5 + 0.5 * np.cos(2 * np.pi * (hue - offset))
        image[mask, channel] = wave[mask]

    # Sawtooth ramps with hard edges
    mask = band == 3
    period = width // 8
    saw = (x % period) / (period - 1)
    image[mask, 0] = saw[mask]
    image[mask, 1] = saw[mask] * 0.75
    image[mask, 2] = 1 - saw[mask]
    return quantize(image, depth)


def zone_plate(width, height, depth):
    x, y = grid(width, height)
    x = x - (width - 1) / 2
    y = y - (height - 1) / 2
    radius_max = np.hypot(width / 2, height / 2)

    # Local frequency reaches half a cycle per pixel at the corners, so the
    # plate has no aliasing anywhere in the frame.
    phase = np.pi * (x * x + y * y) / (2 * radius_max)
    if depth == 8:
        grey = 0.5 + 0.5 * np.cos(phase)
        image = np.repeat(grey[:, :, None], 3, axis=2)
    else:
        image = np.stack(
            [0.5 + 0.5 * np.cos(phase - shift)
             for shift in (0, 2 * np.pi / 3, 4 * np.pi / 3)], axis=-1)
    return quantize(image, depth)


def fine_lines(width, height, depth):
    x, y = grid(width, height)
    tile_width = width // 4
    tile_height = height // 2
    tile = (y // tile_height) * 4 + x // tile_width
    local_x = x % tile_width
    local_y = y % tile_height
    white = np.array([1.0, 1.0, 1.0])
    image = np.zeros((height, width, 3))

    def paint(index, mask, colour, background=(0, 0, 0)):
        region = tile == index
        image[region] = background
        image[region & mask] = colour

    paint(0, local_x % 2 == 0, white)
    paint(1, local_y % 2 == 0, white)
    paint(2, (local_x + local_y) % 2 == 0, white)
    paint(3, (local_x // 2 + local_y // 2) % 2 == 0, (1, 0, 0), (0, 1, 1))
    paint(4, (local_x + local_y) % 4 == 0, white, (0.5, 0.5, 0.5))
    paint(5, (local_x % 7 == 0) | (local_y % 5 == 0), (0, 1, 0))
    paint(6, (local_x % 4 == 1) & (local_y % 4 == 1), white)

    # Red, green and blue columns in turn
    region = tile == 7
    for channel in range(3):
        image[region & (local_x % 3 == channel), channel] = 1.0
    return quantize(image, depth)


def two_colours(width, height, depth):
    x, y = grid(width, height)
    background = np.array([20, 40, 90]) / 255
    foreground = np.array([250, 180, 40]) / 255
    disc = np.hypot(x - 0.3 * width, y - 0.5 * height) < 0.35 * height
    band = np.abs((x - 0.55 * width) - 0.6 * (y - 0.5 * height)) < 0.04 * width
    bars = (x > 0.8 * width) & (x % 7 < 3)
    mask = disc | band | bars
    image = np.where(mask[:, :, None], foreground, background)
    return quantize(image, depth)


def flat(width, height, depth):
    colour = np.array([96, 160, 208]) / 255
    return quantize(np.broadcast_to(colour, (height, width, 3)), depth)


def colour_bars(width, height, depth):
    x, y = grid(width, height)
    colours = np.array([
        [1, 1, 1], [1, 1, 0], [0, 1, 1], [0, 1, 0],
        [1, 0, 1], [1, 0, 0], [0, 0, 1], [0, 0, 0],
    ])
    bar = 8 * x // width
    lower = y >= (3 * height) // 4
    bar = np.where(lower, 7 - bar, bar)
    return colours[bar] * maxval_of(depth)


# -----------------------------------------------------------------------------
# Text-like glyphs
# -----------------------------------------------------------------------------

GLYPH_WIDTH = 5
GLYPH_HEIGHT = 7
CELL_WIDTH = 6
CELL_HEIGHT = 9
GLYPH_COUNT = 64


def glyph_table(rng):
    segments = []
    for row in (0, 3, 6):
        segment = np.zeros((GLYPH_HEIGHT, GLYPH_WIDTH), bool)
        segment[row, :] = True
        segments.append(segment)
    for column in (0, 2, 4):
        for rows in (slice(0, 4), slice(3, 7)):
            segment = np.zeros((GLYPH_HEIGHT, GLYPH_WIDTH), bool)
            segment[rows, column] = True
            segments.append(segment)
    falling = np.zeros((GLYPH_HEIGHT, GLYPH_WIDTH), bool)
    for row in range(GLYPH_HEIGHT):
        falling[row, round(row * (GLYPH_WIDTH - 1) / (GLYPH_HEIGHT - 1))] = True
    segments += [falling, falling[:, ::-1]]
    dot = np.zeros((GLYPH_HEIGHT, GLYPH_WIDTH), bool)
    dot[6, 2] = True
    segments.append(dot)

    # Glyph 0 is the space
    table = np.zeros((GLYPH_COUNT + 1, CELL_HEIGHT, CELL_WIDTH), bool)
    for index in range(1, GLYPH_COUNT + 1):
        chosen = rng.choice(len(segments), rng.integers(2, 6), replace=False)
        glyph = np.any([segments[k] for k in chosen], axis=0)
        if rng.random() < 0.4:
            glyph[:2] = False
        table[index, 1:1 + GLYPH_HEIGHT, :GLYPH_WIDTH] = glyph
    return table


def text_page(rng, table, columns, rows):
    codes = np.zeros((rows, columns), int)
    for row in range(rows):
        if rng.random() < 0.12:
            continue
        length = columns if rng.random() < 0.7 else rng.integers(columns // 3, columns)
        position = rng.integers(0, 3)
        while position < length:
            word = rng.integers(1, 10)
            end = min(position + word, length)
            codes[row, position:end] = rng.integers(1, GLYPH_COUNT + 1, end - position)
            position = end + 1
    cells = table[codes]
    return cells.transpose(0, 2, 1, 3).reshape(rows * CELL_HEIGHT, columns * CELL_WIDTH)


def glyphs(width, height, depth, seed, palette):
    rng = np.random.default_rng(seed)
    table = glyph_table(rng)
    half_width = width // 2
    half_height = height // 2
    image = np.zeros((height, width, 3))

    # Quadrants at scale 1, 1, 2 and 1 with their own colours
    quadrants = [(0, 0, 1), (half_height, 0, 1), (0, half_width, 2), (half_height, half_width, 1)]
    for (top, left, scale), (ink, paper) in zip(quadrants, palette):
        columns = -(-half_width // (CELL_WIDTH * scale))
        rows = -(-half_height // (CELL_HEIGHT * scale))
        page = text_page(rng, table, columns, rows)
        page = np.repeat(np.repeat(page, scale, axis=0), scale, axis=1)
        page = page[:half_height, :half_width]
        image[top:top + half_height, left:left + half_width] = np.where(
            page[:, :, None], np.array(ink), np.array(paper))
    return quantize(image, depth)


def glyphs_8bit(width, height, depth):
    palette = [
        ((0, 0, 0), (1, 1, 1)),
        ((0.9, 0.9, 0.9), (0.12, 0.12, 0.12)),
        ((1, 0.85, 0.2), (0.1, 0.15, 0.5)),
        ((0.3, 1, 0.4), (0, 0, 0)),
    ]
    return glyphs(width, height, depth, 1201, palette)


def glyphs_10bit(width, height, depth):
    palette = [
        ((64 / 1023,) * 3, (940 / 1023,) * 3),
        ((1, 1, 1), (0, 0, 0)),
        ((1, 0.3, 0.3), (0.05, 0.05, 0.2)),
        ((0.6, 0.8, 1), (0.3, 0.3, 0.32)),
    ]
    return glyphs(width, height, depth, 1202, palette)


# -----------------------------------------------------------------------------
# Noise
# -----------------------------------------------------------------------------

def noise(seed):
    def make(width, height, depth):
        rng = np.random.default_rng(seed)
        return rng.integers(0, maxval_of(depth) + 1, (height, width, 3))
    return make


# -----------------------------------------------------------------------------
# Image set
# -----------------------------------------------------------------------------

LIFE_OPTIONS = ["seed=11", "ratio=0.15", "mold=8", "life_color=0xffd040",
                "death_color=0x101828", "mold_color=0x3060a0"]

IMAGES = [
    ("testsrc", 8, "image", "ffmpeg lavfi testsrc, frame 37",
     lavfi("testsrc", [], frame=37)),
    ("testsrc2", 8, "image", "ffmpeg lavfi testsrc2, frame 37",
     lavfi("testsrc2", [], frame=37)),
    ("smptehdbars", 8, "image", "ffmpeg lavfi smptehdbars, frame 0",
     lavfi("smptehdbars", [])),
    ("rgbtestsrc", 8, "image", "ffmpeg lavfi rgbtestsrc, frame 0",
     lavfi("rgbtestsrc", [])),
    ("yuvtestsrc", 8, "image", "ffmpeg lavfi yuvtestsrc, frame 0",
     lavfi("yuvtestsrc", [])),
    ("mandelbrot", 8, "image", "ffmpeg lavfi mandelbrot, frame 0",
     lavfi("mandelbrot", [])),
    ("cellauto", 8, "image", "ffmpeg lavfi cellauto rule 90 from one cell, frame 0",
     lavfi("cellauto", ["rule=90", "pattern=1", "full=1"])),
    ("life", 8, "image", "ffmpeg lavfi life with mold, seed 11, frame 40",
     lavfi("life", LIFE_OPTIONS, frame=40)),
    ("colorchart", 8, "image", "ffmpeg lavfi colorchart, padded to size",
     colorchart),
    ("drawtext", 8, "image", "ffmpeg lavfi drawtext, DejaVu Sans lines",
     drawtext),
    ("ramps", 8, "image", "NumPy ramps, red across, green down, blue diagonal",
     ramps),
    ("steps", 8, "image", "NumPy stepped gradients and sawtooth ramps",
     stepped_gradients),
    ("zoneplate", 8, "image", "NumPy grey circular zone plate",
     zone_plate),
    ("lines", 8, "image", "NumPy one-pixel lines, checkerboards and dots",
     fine_lines),
    ("glyphs", 8, "image", "NumPy text-like glyph pages, seed 1201",
     glyphs_8bit),
    ("twocolour", 8, "image", "NumPy two-colour shapes",
     two_colours),
    ("flat", 8, "image", "NumPy flat colour 96 160 208",
     flat),
    ("gradients10", 10, "image", "ffmpeg lavfi gradients, four colours, frame 0",
     gradients),
    ("colorspectrum10", 10, "image", "ffmpeg lavfi colorspectrum, frame 0",
     lavfi("colorspectrum", ["type=all"])),
    ("ramps10", 10, "image", "NumPy 10-bit ramps and a 64-code shallow ramp",
     ramps_10bit),
    ("bars10", 10, "image", "NumPy saturated colour bars, codes 0 and 1023",
     colour_bars),
    ("zoneplate10", 10, "image", "NumPy colour circular zone plate",
     zone_plate),
    ("glyphs10", 10, "image", "NumPy text-like glyph pages, seed 1202",
     glyphs_10bit),
    ("noise8", 8, "noise", "NumPy uniform noise, seed 801",
     noise(801)),
    ("noise10", 10, "noise", "NumPy uniform noise, seed 1001",
     noise(1001)),
]


def parse_size(text):
    match = re.fullmatch(r"(\d+)x(\d+)", text)
    if not match:
        raise argparse.ArgumentTypeError(f"size must be WIDTHxHEIGHT: {text}")
    width, height = int(match.group(1)), int(match.group(2))
    if width < WIDTH_STEP or width % WIDTH_STEP or height < HEIGHT_STEP or height % HEIGHT_STEP:
        raise argparse.ArgumentTypeError(
            f"width must be a multiple of {WIDTH_STEP} and height a multiple "
            f"of {HEIGHT_STEP}: {text}")
    return width, height


def main():
    parser = argparse.ArgumentParser(description="Write the test image set as PPM files.")
    parser.add_argument("output", type=Path, help="folder for the images and manifest.tsv")
    parser.add_argument("--size", type=parse_size, default=DEFAULT_SIZE,
                        help=f"WIDTHxHEIGHT (default {DEFAULT_SIZE})")
    parser.add_argument("--quiet", action="store_true", help="print only errors")
    arguments = parser.parse_args()
    width, height = arguments.size

    if shutil.which("ffmpeg") is None:
        sys.exit("make_images.py: ffmpeg not found (Debian package ffmpeg)")
    arguments.output.mkdir(parents=True, exist_ok=True)

    # A stale manifest would pair old names with a half-written set
    manifest = arguments.output / "manifest.tsv"
    manifest.unlink(missing_ok=True)

    rows = ["name\tfile\tdepth\tkind\tsource"]
    start = time.monotonic()
    for name, depth, kind, source, make in IMAGES:
        try:
            pixels = make(width, height, depth)
            if pixels.shape != (height, width, 3):
                raise RuntimeError(f"generated shape {pixels.shape}")
            file_name = f"{name}.ppm"
            write_ppm(arguments.output / file_name, pixels, depth)
        except (RuntimeError, ValueError, OSError) as error:
            sys.exit(f"make_images.py: {name}: {error}")
        rows.append(f"{name}\t{file_name}\t{depth}\t{kind}\t{source}")
        if not arguments.quiet:
            print(f"{name:16} {depth:2}-bit {kind:5}  {source}")

    manifest.write_text("\n".join(rows) + "\n")
    if not arguments.quiet:
        print(f"{len(IMAGES)} images at {width}x{height} in "
              f"{time.monotonic() - start:.1f} s")


if __name__ == "__main__":
    main()
