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


if __name__ == "__main__":
    main()
