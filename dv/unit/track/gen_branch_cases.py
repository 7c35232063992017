"""Writes the branch test script of the two-branch build: weights and roots, noise and pilot sums,
and branch states, averages, qualification and weights, with the model's expected values."""

import argparse
import math

import numpy as np

import track_model as tm

NOISE_MAX = (1 << 34) - 1


class Script:
    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(str(w) for w in words))


def weight_cases(s, rng):
    """Division and root: every pair below 48, the edges and random 34-bit noise."""
    pairs = [(n_min, n) for n in range(48) for n_min in range(n + 1)]
    pairs += [(0, 0), (0, 1), (0, NOISE_MAX), (NOISE_MAX, NOISE_MAX), (NOISE_MAX - 1, NOISE_MAX),
              (1, NOISE_MAX), (65535, 65536), (1, 65536), (1, 65537), (1, 131072), (1, 131071),
              (3, 196608), (3, 196607), (3, 196609)]
    # quotients at a rounding step: 32,768 N_min / N_a = k + 1/2 exactly, and one either side
    for k in (0, 1, 2, 100, 16383, 32766, 32767):
        n = 2 * 32768 * 3
        n_min = (2 * k + 1) * 3
        pairs += [(n_min, n), (n_min - 1, n), (n_min + 1, n)]
    for _ in range(400):
        n = int(rng.integers(1, NOISE_MAX, endpoint=True))
        pairs.append((int(rng.integers(0, n, endpoint=True)), n))
    for n_min, n in pairs:
        w = tm.branch_weight(n_min, n)
        s.add("weight", n_min, n, w, tm.branch_root(w))
    return len(pairs)


def noise_cases(s, rng):
    """Noise and pilot sums of one branch against the model in floating point."""
    count = 0
    for fft_log2, length, snr_db, step, slope in ((11, 45, 15.0, 1200, -900), (13, 177, 5.0, -20000,
                                                                                 3000),
                                                 (12, 89, 30.0, 0, 0), (11, 45, -3.0, 31000, 250),
                                                 (13, 177, 20.0, 7, -4096)):
        n = 1 << fft_log2
        bins = sorted(int(b) for b in rng.choice(np.arange(-n // 2 + 200, n // 2 - 200), length,
                                                 replace=False))
        amplitude = 60.0
        noise = amplitude * 10 ** (-snr_db / 20) / math.sqrt(2)
        current = []
        previous = []
        for b in bins:
            base = amplitude * np.exp(2j * math.pi * rng.uniform())
            psi = (step + math.floor(2 * slope * b / n)) / 65536
            older = base + noise * complex(rng.normal(), rng.normal())
            newer = base * np.exp(2j * math.pi * psi) + noise * complex(rng.normal(), rng.normal())
            previous.append((tm.saturate(round(older.real), 8), tm.saturate(round(older.imag), 8)))
            current.append((tm.saturate(round(newer.real), 8), tm.saturate(round(newer.imag), 8)))
        expected_noise, expected_pilot = tm.noise_pilot_sums(current, previous, bins, step, slope,
                                                             fft_log2)
        # The rotator and the sine/cosine are rounded: one LSB of each product component and four
        # LSB of Q15 on each sine and cosine bound every turned product
        bound = 1
        for (yr, yi), (pr, pi) in zip(current, previous):
            d_re = yr * pr + yi * pi
            d_im = yi * pr - yr * pi
            bound += 2 * (3 + (abs(d_re) + abs(d_im)) * 4 / 32768)
        s.add("noise", fft_log2, length, step, slope, f"{expected_noise:.3f}", expected_pilot,
              f"{bound:.3f}")
        for (yr, yi), (pr, pi), b in zip(current, previous, bins):
            s.add(yr, yi, pr, pi, b)
        count += 1
    return count


def measure(s, control, a, rng, noise_level, pilot_level):
    noise = int(noise_level * rng.uniform(0.8, 1.2))
    pilot = int(pilot_level * rng.uniform(0.9, 1.1))
    control.measure(a, noise, pilot)
    s.add("measure", a, noise, pilot)


def boundary(s, control, enable):
    control.boundary(enable)
    words = []
    for a in range(2):
        average = control.average[a]
        words += [control.state[a], int(control.pending[a]), control.weight[a], control.root[a],
                  int(average is not None), int(control.qualified(a))]
    s.add("boundary", *words)


def branch_cases(s, rng):
    """Cold starts, joins by qualification, enables with their settle time, a noise-only branch
    held out by the floor, a swap with its pending disable, and held weights."""
    settle, noise_avg, snr_floor = 3, 2, 1024
    control = tm.BranchControl(settle, noise_avg, snr_floor)
    s.add("cfg", settle, noise_avg, snr_floor)
    boundaries = 0

    # cold start with both branches: both take part, weight one until the first average
    enable = [1, 1]
    s.add("enable", 3)
    control.attempt(enable)
    s.add("attempt")
    control.acquired([1, 1])
    s.add("acquired", 3)
    for symbol in range(14):
        measure(s, control, 0, rng, 40000, 400000)
        if symbol >= 4:
            measure(s, control, 1, rng, 50000, 400000)
        boundary(s, control, enable)
        boundaries += 1

    # branch 1 goes noise only: its next average fails the floor and it leaves the measurements
    for symbol in range(10):
        measure(s, control, 0, rng, 40000, 400000)
        measure(s, control, 1, rng, 60000, 31000)
        boundary(s, control, enable)
        boundaries += 1

    # cold start with branch 0 alone passing acquisition; branch 1 joins by qualification
    control.attempt(enable)
    s.add("attempt")
    control.acquired([1, 0])
    s.add("acquired", 1)
    for symbol in range(12):
        measure(s, control, 0, rng, 30000, 300000)
        measure(s, control, 1, rng, 15000, 300000)
        boundary(s, control, enable)
        boundaries += 1

    # swap 11 to 10: branch 0 is disabled and leaves at once, branch 1 stays
    enable = [0, 1]
    s.add("enable", 2)
    for symbol in range(4):
        measure(s, control, 1, rng, 15000, 300000)
        boundary(s, control, enable)
        boundaries += 1

    # branch 0 enabled again: settle, capture, then join; then swap 11 to 01 while branch 0 is
    # not yet in service, so branch 1's disable stays pending until branch 0 carries valid terms
    enable = [1, 1]
    s.add("enable", 3)
    boundary(s, control, enable)
    boundaries += 1
    enable = [1, 0]
    s.add("enable", 1)
    for symbol in range(20):
        if control.state[0] in (tm.CAPTURING, tm.IN_SERVICE):
            measure(s, control, 0, rng, 20000, 300000)
        measure(s, control, 1, rng, 15000, 300000)
        boundary(s, control, enable)
        boundaries += 1
    assert control.state == [tm.IN_SERVICE, tm.OFF], control.state

    # no qualified branch in service: the weights are held
    for symbol in range(8):
        measure(s, control, 0, rng, 20000, 30000)
        boundary(s, control, enable)
        boundaries += 1
    return boundaries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    s = Script()
    weights = weight_cases(s, rng)
    noises = noise_cases(s, rng)
    boundaries = branch_cases(s, rng)
    s.add("end", weights, noises, boundaries)
    with open(args.out, "w") as handle:
        handle.write("\n".join(s.lines) + "\n")


if __name__ == "__main__":
    main()
