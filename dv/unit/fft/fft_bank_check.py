#!/usr/bin/env python3
"""Exhaustive check of the FFT bank schedule: sub-bank conflicts and the pass structure."""

import sys

import numpy as np

TWIDDLE_GRID_LOG2 = 13


def sub_bank(address):
    total = 0
    while address:
        total += address & 3
        address >>= 2
    return total & 3


def insert_digit(butterfly, digit, position):
    low = butterfly & ((1 << position) - 1)
    high = butterfly >> position
    return (high << (position + 2)) | (digit << position) | low


def pass_positions(log2n):
    """Bit position of the varied digit in each pass, radix-2 last for odd sizes."""
    positions = list(range(log2n - 2, -1, -2))
    if log2n % 2:
        positions.append(0)
    return positions


def pass_addresses(log2n, position, butterfly):
    return [insert_digit(butterfly, digit, position) for digit in range(4)]


def bin_address(log2n, k):
    """Address holding bin k after the last pass."""
    address = 0
    for stage in range(log2n // 2):
        address |= ((k >> (2 * stage)) & 3) << (log2n - 2 - 2 * stage)
    if log2n % 2:
        address |= (k >> (log2n - 1)) & 1
    return address


def float_transform(x):
    """The engine's pass sequence in floating point, read back through bin_address."""
    log2n = int(np.log2(len(x)))
    data = np.array(x, dtype=complex)
    positions = pass_positions(log2n)
    for index, position in enumerate(positions):
        radix2 = log2n % 2 == 1 and index == len(positions) - 1
        out = np.zeros_like(data)
        for butterfly in range(len(x) // 4):
            addresses = pass_addresses(log2n, position, butterfly)
            v = data[addresses]
            if radix2:
                y = [v[0] + v[1], v[0] - v[1], v[2] + v[3], v[2] - v[3]]
            else:
                j = butterfly & ((1 << position) - 1)
                y = [v[0] + v[1] + v[2] + v[3],
                     v[0] - 1j * v[1] - v[2] + 1j * v[3],
                     v[0] - v[1] + v[2] - v[3],
                     v[0] + 1j * v[1] - v[2] - 1j * v[3]]
                for m in range(1, 4):
                    angle = (m * j) << (TWIDDLE_GRID_LOG2 - 2 - position)
                    y[m] *= np.exp(-2j * np.pi * angle / (1 << TWIDDLE_GRID_LOG2))
            out[addresses] = y
        data = out
    return np.array([data[bin_address(log2n, k)] for k in range(len(x))])


def main():
    failures = 0
    checked = 0
    for log2n in (10, 11, 12, 13):
        size = 1 << log2n
        conflicts = 0
        for position in pass_positions(log2n):
            for butterfly in range(size // 4):
                banks = {sub_bank(a) for a in pass_addresses(log2n, position, butterfly)}
                checked += 1
                conflicts += len(banks) != 4
        if sorted(bin_address(log2n, k) for k in range(size)) != list(range(size)):
            print(f"2^{log2n}: the bin map is not a permutation")
            failures += 1
        for group in range(size // 4):
            banks = {sub_bank(bin_address(log2n, 4 * group + j)) for j in range(4)}
            checked += 1
            conflicts += len(banks) != 4
        print(f"2^{log2n}: {len(pass_positions(log2n))} passes of {size // 4} butterflies and "
              f"{size // 4} result groups, {conflicts} sub-bank conflicts")
        failures += conflicts
    rng = np.random.default_rng(1)
    for log2n in (10, 11, 12, 13):
        x = rng.normal(size=1 << log2n) + 1j * rng.normal(size=1 << log2n)
        error = np.max(np.abs(float_transform(x) - np.fft.fft(x)))
        print(f"2^{log2n}: pass sequence against numpy.fft.fft, largest error {error:.2e}")
        failures += error > 1e-9
    print(f"{checked} butterflies and result groups checked")
    if failures:
        print(f"FAIL: {failures}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
