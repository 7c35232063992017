#!/usr/bin/env python3
"""Test symbols for the FFT testbench with their NumPy transforms as expected values.

Each case is a window of N samples for the forward transform and a pilot-grid load for the
inverse N/2-point transform. Expected values are the unnormalized DFT sum x[n] e^{-j2pi kn/N}
and the unnormalized inverse sum X[k] e^{+j2pi kn/M} over the loaded bins, zero beyond them.
With --lanes 2 every case carries a second lane of unrelated data 30 dB below the first, and each
lane's load is scaled by the root of its branch's weight before the inverse sum.
"""

import argparse
import math
import sys

import numpy as np

FULL = 32767
WINDOW_MAX = (1 << 13) - 1
AGC_RMS = 724.0
CE_RMS = 256.0
CARRIERS_2K = 1705
WEIGHT_ONE = 1 << 15
SECOND_LANE_GAIN = 10.0 ** (-30.0 / 20.0)


def complex_int(values, limit):
    re = np.clip(np.round(values.real), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.round(values.imag), -limit - 1, limit).astype(np.int64)
    return re + 1j * im


def make_input(kind, size, rng, level, limit):
    n = np.arange(size)
    if kind == "random":
        values = level * (rng.normal(size=size) + 1j * rng.normal(size=size)) / np.sqrt(2)
        return complex_int(values, limit)
    if kind == "impulse":
        values = np.zeros(size, dtype=complex)
        values[rng.integers(size)] = limit * (1 - 0.5j)
        return complex_int(values, limit)
    if kind == "tone":
        frequency = rng.uniform(0, size)
        values = 0.95 * limit * np.exp(2j * np.pi * frequency * n / size)
        return complex_int(values, limit)
    if kind == "dc":
        return complex_int(np.full(size, limit * (1 - 1j)), limit)
    if kind == "fullscale":
        re = rng.choice([-FULL - 1, FULL], size=size)
        im = rng.choice([-FULL - 1, FULL], size=size)
        return re + 1j * im
    if kind == "alternating":
        values = limit * (0.9 + 0.7j) * (-1.0) ** n
        return complex_int(values, limit)
    raise ValueError(kind)


def weight_root(weight):
    """Root of a u1.15 weight, floor(sqrt(2^15 w) + 1/2), in u1.15."""
    product = WEIGHT_ONE * weight
    root = math.isqrt(product)
    if 4 * product >= (2 * root + 1) ** 2:
        root += 1
    return root


def scale_load(load, root):
    """The IFFT-load port's scaling, floor((s x + 2^14) / 2^15) on each part."""
    re = (load.real.astype(np.int64) * root + (1 << 14)) >> 15
    im = (load.imag.astype(np.int64) * root + (1 << 14)) >> 15
    return re + 1j * im


def write_lane(out, log2n, forward, load, root):
    half = (1 << log2n) // 2
    spectrum = np.fft.fft(forward)
    padded = np.zeros(half, dtype=complex)
    scaled = load if root is None else scale_load(load, root)
    padded[: len(load)] = scaled
    cir = np.fft.ifft(padded) * half
    for value in forward:
        out.write(f"{int(value.real)} {int(value.imag)}\n")
    for value in spectrum:
        out.write(f"{value.real:.4f} {value.imag:.4f}\n")
    for value in load:
        out.write(f"{int(value.real)} {int(value.imag)}\n")
    for value in cir:
        out.write(f"{value.real:.4f} {value.imag:.4f}\n")


def write_case(out, log2n, lanes):
    """lanes: (forward, load, weight) per lane, a weight of None in the one-lane format."""
    header = f"{log2n} {len(lanes[0][1])}"
    for _, _, weight in lanes:
        if weight is not None:
            header += f" {weight} {weight_root(weight)}"
    out.write(header + "\n")
    for forward, load, weight in lanes:
        write_lane(out, log2n, forward, load, None if weight is None else weight_root(weight))


def second_lane(case, rng, index):
    """Unrelated data 30 dB below the first lane, and a weight for each lane."""
    log2n, forward, load = case
    kind = KINDS[(index + 2) % len(KINDS)]
    if kind == "fullscale":
        kind = "random"
    gain = SECOND_LANE_GAIN
    other = make_input(kind, 1 << log2n, rng, gain * AGC_RMS, int(gain * WINDOW_MAX))
    other_load = make_input("random", len(load), rng, gain * 8 * CE_RMS, int(gain * WINDOW_MAX))
    choice = index % 4
    if choice == 0:
        weights = (WEIGHT_ONE, int(rng.integers(1, WEIGHT_ONE)))
    elif choice == 1:
        weights = (int(rng.integers(1, WEIGHT_ONE)), WEIGHT_ONE)
    elif choice == 2:
        weights = (WEIGHT_ONE, WEIGHT_ONE)
    else:
        weights = (WEIGHT_ONE, 0)
    return [(forward, load, weights[0]), (other, other_load, weights[1])]


def grid_length(log2n):
    carriers = (CARRIERS_2K - 1) * (1 << (log2n - 11)) + 1
    return (carriers - 1) // 3 + 1


KINDS = ("random", "impulse", "tone", "dc", "fullscale", "alternating")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--max-log2", type=int, required=True)
    parser.add_argument("--set", choices=("accuracy", "rate8k", "rate2k", "basic"), required=True)
    parser.add_argument("--symbols", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, choices=(1, 2), default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    cases = []
    if args.set == "accuracy":
        for log2n in range(11, args.max_log2 + 1):
            half = 1 << (log2n - 1)
            for index, kind in enumerate(KINDS):
                forward_limit = FULL if kind in ("fullscale", "dc") else WINDOW_MAX
                forward = make_input(kind, 1 << log2n, rng, AGC_RMS, forward_limit)
                load_kind = KINDS[(index + 1) % len(KINDS)]
                length = half if index % 2 else grid_length(log2n)
                load = make_input(load_kind, length, rng, 8 * CE_RMS, FULL if
                                  load_kind == "fullscale" else WINDOW_MAX)
                cases.append((log2n, forward, load))
            forward = make_input("random", 1 << log2n, rng, 4 * AGC_RMS, WINDOW_MAX)
            load = make_input("random", grid_length(log2n), rng, CE_RMS, (1 << 11) - 1)
            cases.append((log2n, forward, load))
            # both ends of the exponent: inputs small enough to need no shift, and a full-scale
            # constant on every bin of the load, whose inverse is one impulse of the largest
            # growth. They draw from their own generator, so the cases above keep their values.
            ends = np.random.default_rng(args.seed * 1000 + log2n)
            forward = make_input("random", 1 << log2n, ends, 4.0, WINDOW_MAX)
            load = make_input("random", grid_length(log2n), ends, 4.0, WINDOW_MAX)
            cases.append((log2n, forward, load))
            forward = make_input("dc", 1 << log2n, ends, 0.0, FULL)
            load = make_input("dc", half, ends, 0.0, FULL)
            cases.append((log2n, forward, load))
    else:
        log2n = {"rate8k": 13, "rate2k": 11, "basic": args.max_log2}[args.set]
        for _ in range(args.symbols):
            forward = make_input("random", 1 << log2n, rng, AGC_RMS, WINDOW_MAX)
            load = make_input("random", grid_length(log2n), rng, CE_RMS, (1 << 11) - 1)
            cases.append((log2n, forward, load))

    # The second lane draws from its own generator, so the first lane keeps the one-lane values
    lane_rng = np.random.default_rng(args.seed * 1000 + 7)
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"{len(cases)}\n")
        for index, case in enumerate(cases):
            if args.lanes == 1:
                write_case(out, case[0], [(case[1], case[2], None)])
            else:
                write_case(out, case[0], second_lane(case, lane_rng, index))
    return 0


if __name__ == "__main__":
    sys.exit(main())
