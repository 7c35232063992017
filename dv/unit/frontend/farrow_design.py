#!/usr/bin/env python3
"""Cubic Farrow coefficients of the resampler, fitted to an ideal fractional delay.

The interpolator takes four prefiltered samples x[-1], x[0], x[1], x[2] at the 16 MS/s ADC rate and
gives y(mu) = x[0] + c1 mu + c2 mu^2 + c3 mu^3, with c_p the sum over taps i of C[i][p] x[i]. The
table C is the least-squares fit of y to the ideal delay e^{j 2 pi f mu} over the occupied band of
an 8 MHz channel (the widest, so it serves the narrower ones) and mu from 0 to 1, with y(0) = x[0]
held exactly. It is quantized to Q2.14 for the RTL table.
"""

import argparse

import numpy as np

ADC_RATE_MHZ = 16.0
ELEMENTARY_8MHZ = 64.0 / 7.0
OCCUPIED_HALF = 6817.0 / 8192.0 / 2.0
COEF_FRAC = 14
POSITIONS = np.array([-1, 0, 1, 2])
POWERS = (1, 2, 3)


def design(band_edge, frequencies=240, delays=128):
    """Float table C[tap][power - 1] and its Q2.14 quantization."""
    f = np.linspace(0.0, band_edge, frequencies)
    mus = np.arange(delays) / delays
    rows, rhs = [], []
    for mu in mus:
        for ff in f:
            e = np.exp(2j * np.pi * ff * POSITIONS)
            rows.append([e[i] * mu ** p for i in range(4) for p in POWERS])
            # x[0] enters with weight 1 at every mu
            rhs.append(np.exp(2j * np.pi * ff * mu) - 1.0)
    a = np.array(rows)
    b = np.array(rhs)
    solution, *_ = np.linalg.lstsq(np.vstack([a.real, a.imag]), np.concatenate([b.real, b.imag]),
                                   rcond=None)
    table = solution.reshape(4, len(POWERS))
    quantized = np.round(table * (1 << COEF_FRAC)).astype(int)
    return table, quantized


def error_db(table, band_edge, lagrange=False):
    """Largest and RMS error against the ideal delay over the band, in dB."""
    f = np.linspace(0.0, band_edge, 240)
    errors = []
    for mu in np.arange(128) / 128:
        if lagrange:
            h = np.array([-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                          -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6])
        else:
            h = np.array([table[i] @ np.array([mu ** p for p in POWERS]) for i in range(4)])
            h[1] += 1.0
        response = np.exp(2j * np.pi * np.outer(f, POSITIONS)) @ h
        errors.append(np.abs(response - np.exp(2j * np.pi * f * mu)))
    errors = np.array(errors)
    return 20 * np.log10(errors.max()), 10 * np.log10(np.mean(errors ** 2))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    band_edge = OCCUPIED_HALF * ELEMENTARY_8MHZ / ADC_RATE_MHZ
    table, quantized = design(band_edge)
    peak, rms = error_db(quantized / float(1 << COEF_FRAC), band_edge)
    lagrange_peak, lagrange_rms = error_db(None, band_edge, lagrange=True)
    print(f"band edge {band_edge:.4f} of the ADC rate")
    print(f"fitted:   largest error {peak:.1f} dB, RMS {rms:.1f} dB")
    print(f"Lagrange: largest error {lagrange_peak:.1f} dB, RMS {lagrange_rms:.1f} dB")
    print("weight of x[i-1] in c1, c2, c3 (Q2.14):")
    for tap in range(4):
        print("  " + ", ".join(str(int(v)) for v in quantized[tap]))


if __name__ == "__main__":
    main()
