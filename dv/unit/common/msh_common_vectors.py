#!/usr/bin/env python3
"""Expected vectors of the shared arithmetic blocks, from NumPy.

Usage: msh_common_vectors.py OUTPUT_DIR [SEED]
"""

import sys
from pathlib import Path

import numpy as np


def signed_range(width):
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


def write_lines(path, rows):
    with open(path, "w") as handle:
        for row in rows:
            handle.write(" ".join(row) + "\n")


def cmul_vectors(out_dir, rng, name, a_w, b_w, out_w, shift, count):
    a_lo, a_hi = signed_range(a_w)
    b_lo, b_hi = signed_range(b_w)
    o_lo, o_hi = signed_range(out_w)
    corners_a = [a_lo, a_hi, 0, -1, 1]
    corners_b = [b_lo, b_hi, 0, -1, 1]
    inputs = []
    for a_re in corners_a:
        for b_re in corners_b:
            inputs.append((a_re, a_re, b_re, b_re))
            inputs.append((a_re, -a_re if a_re != a_lo else a_hi, b_re, b_lo))
    random = rng.integers([a_lo, a_lo, b_lo, b_lo], [a_hi + 1, a_hi + 1, b_hi + 1, b_hi + 1],
                          size=(count, 4))
    inputs += [tuple(int(v) for v in row) for row in random]

    rows = []
    for a_re, a_im, b_re, b_im in inputs:
        re = a_re * b_re - a_im * b_im
        im = a_re * b_im + a_im * b_re
        half = (1 << (shift - 1)) if shift > 0 else 0
        expected = []
        for value in (re, im):
            rounded = (value + half) >> shift
            expected.append(min(max(rounded, o_lo), o_hi))
        rows.append([str(v) for v in (a_re, a_im, b_re, b_im, expected[0], expected[1])])
    write_lines(out_dir / f"{name}.txt", rows)


def sincos_vectors(out_dir, name, phase_w, out_w):
    amplitude = (1 << (out_w - 1)) - 1
    phase = np.arange(1 << phase_w, dtype=np.int64)
    angle = 2.0 * np.pi * phase / float(1 << phase_w)
    sin = amplitude * np.sin(angle)
    cos = amplitude * np.cos(angle)
    rows = [[str(p), f"{s:.6f}", f"{c:.6f}"] for p, s, c in zip(phase, sin, cos)]
    write_lines(out_dir / f"{name}.txt", rows)


def cordic_vectors(out_dir, rng, name, in_w, count):
    lo, hi = signed_range(in_w)
    corners = [lo, hi, 0, -1, 1, lo + 1]
    inputs = [(re, im) for re in corners for im in corners]
    inputs += [tuple(int(v) for v in row) for row in rng.integers(lo, hi + 1, size=(count, 2))]
    # Small vectors, where the bound is set by the datapath guard bits
    inputs += [tuple(int(v) for v in row) for row in rng.integers(-64, 65, size=(count // 8, 2))]
    rows = []
    for re, im in inputs:
        value = complex(re, im)
        magnitude = np.abs(value)
        turns = np.angle(value) / (2.0 * np.pi)
        rows.append([str(re), str(im), f"{magnitude:.6f}", f"{turns:.12f}"])
    write_lines(out_dir / f"{name}.txt", rows)


def rotator_vectors(out_dir, rng, name, data_w, bin_w, delta_w, count):
    limit = (1 << (data_w - 1)) - 2
    rows = []
    bin_lo, bin_hi = signed_range(bin_w)
    delta_lo, delta_hi = signed_range(delta_w)
    for index in range(count):
        log2n = int(rng.integers(11, 14))
        if index % 4 == 0:
            delta = int(rng.integers(delta_lo, delta_hi + 1))
            k = int(rng.integers(bin_lo, bin_hi + 1))
        else:
            delta = int(rng.integers(-64, 65))
            half = (1 << log2n) // 2
            k = int(rng.integers(-half, half))
        # Stay inside the circle of radius 2^(DATA_W-1)-2, so no rotated part saturates
        while True:
            re, im = (int(v) for v in rng.integers(-limit, limit + 1, size=2))
            if re * re + im * im <= limit * limit:
                break
        phase = (k * delta % (1 << log2n)) / float(1 << log2n)
        rotated = complex(re, im) * np.exp(-2j * np.pi * phase)
        tag = index & 0xFF
        rows.append([str(re), str(im), str(k), str(delta), str(log2n), str(tag),
                     f"{rotated.real:.6f}", f"{rotated.imag:.6f}"])
    write_lines(out_dir / f"{name}.txt", rows)


# Single-port SRAM macros of the kit, in the order of the specification's table (Architecture,
# "RAM macro tiling"): words, bits, and the outline's width and height in um from the kit's LEF
SRAM_MACROS = [
    (64, 64, "784.48", "64.36"),
    (256, 8, "236.8", "74.1"),
    (256, 16, "236.8", "118.78"),
    (256, 32, "416.64", "118.78"),
    (256, 48, "596.48", "118.78"),
    (256, 64, "784.48", "118.78"),
    (512, 8, "236.8", "110.38"),
    (512, 16, "236.8", "191.34"),
    (512, 32, "416.64", "191.34"),
    (512, 64, "784.48", "191.34"),
    (1024, 8, "146.88", "336.46"),
    (1024, 16, "236.8", "336.46"),
    (1024, 32, "416.64", "336.46"),
    (1024, 64, "784.48", "336.46"),
    (2048, 64, "784.48", "626.7"),
    (4096, 8, "236.8", "618.3"),
    (4096, 16, "416.64", "618.3"),
    (8192, 32, "1520.16", "618.3"),
]
RAM_FLOP_MAX_BITS = 4096
HALO_UM = 10


def hundredths(text):
    """A figure in um as an exact count of 10 nm."""
    whole, _, fraction = text.partition(".")
    return int(whole) * 100 + int((fraction + "00")[:2])


def ram_tiling(depth, width, macro_depth=0, macro_width=0):
    """The specification's tiling: flops up to RAM_FLOP_MAX_BITS (0 x 0), a named macro, or the
    macro type whose tiling covers the least area with a HALO_UM halo on every side of every
    macro, the first in the table on equal area."""
    if depth * width <= RAM_FLOP_MAX_BITS:
        return 0, 0
    if macro_depth and macro_width:
        return macro_depth, macro_width
    best = None
    for words, bits, outline_width, outline_height in SRAM_MACROS:
        count = -(-depth // words) * -(-width // bits)
        area = count * (hundredths(outline_width) + 2 * 100 * HALO_UM) \
            * (hundredths(outline_height) + 2 * 100 * HALO_UM)
        if best is None or area < best[0]:
            best = (area, words, bits)
    return best[1], best[2]


def ram_tiling_vectors(out_dir):
    """Expected tiling of every configuration of the RAM wrapper's testbench: depth, width, the
    macro it names (0 0 for the rule's choice), and the macro depth and width it must use."""
    configurations = [(8192, 32, 0, 0), (8192, 32, 1024, 32), (6912, 24, 0, 0),
                      (6912, 24, 4096, 8), (2304, 24, 0, 0), (7040, 16, 0, 0), (100, 16, 0, 0),
                      (128, 32, 0, 0), (2048, 48, 0, 0)]
    rows = []
    for depth, width, macro_depth, macro_width in configurations:
        tile = ram_tiling(depth, width, macro_depth, macro_width)
        rows.append([str(v) for v in (depth, width, macro_depth, macro_width) + tile])
    write_lines(out_dir / "ram_tiling.txt", rows)


def main():
    out_dir = Path(sys.argv[1])
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)

    cmul_vectors(out_dir, rng, "cmul_16x16_s15", 16, 16, 16, 15, 4000)
    cmul_vectors(out_dir, rng, "cmul_12x16_s15", 12, 16, 12, 15, 4000)
    cmul_vectors(out_dir, rng, "cmul_14x10_s4", 14, 10, 20, 4, 4000)
    sincos_vectors(out_dir, "sincos_16_16", 16, 16)
    sincos_vectors(out_dir, "sincos_12_12", 12, 12)
    cordic_vectors(out_dir, rng, "cordic_16", 16, 20000)
    cordic_vectors(out_dir, rng, "cordic_12", 12, 20000)
    rotator_vectors(out_dir, rng, "rotator_12", 12, 15, 16, 20000)
    rotator_vectors(out_dir, rng, "rotator_16", 16, 15, 16, 20000)
    # drawn last, so the vectors above stay as they were
    cmul_vectors(out_dir, rng, "cmul_16x17_s17_split8", 16, 17, 14, 17, 4000)
    cmul_vectors(out_dir, rng, "cmul_14x10_s4_split4", 14, 10, 20, 4, 4000)
    ram_tiling_vectors(out_dir)


if __name__ == "__main__":
    main()
