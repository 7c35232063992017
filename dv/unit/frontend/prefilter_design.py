#!/usr/bin/env python3
"""Lowpass prefilter coefficients of the resampler, one set per channel bandwidth."""

import argparse

import numpy as np
from scipy import signal

ADC_RATE_MHZ = 16.0
TAPS = 31
HALF = (TAPS + 1) // 2
COEF_FRAC = 15

# Elementary rate of each channel (64/7 MHz for 8 MHz, scaled with the bandwidth)
ELEMENTARY_MHZ = {8: 64.0 / 7.0, 7: 8.0, 6: 48.0 / 7.0, 5: 40.0 / 7.0}

# Occupied half-band as a fraction of the elementary rate (6,817 of 8,192 bins over two)
OCCUPIED_HALF = 6817.0 / 8192.0 / 2.0


def design(bandwidth_mhz):
    """Return the float taps and the quantized half (tap 0 is the centre)."""
    elementary = ELEMENTARY_MHZ[bandwidth_mhz]
    cutoff = (elementary / 2.0) / (ADC_RATE_MHZ / 2.0)
    # Kaiser window for the attenuation the transition band allows at this length
    transition = (1.0 - 2.0 * OCCUPIED_HALF) * elementary / ADC_RATE_MHZ
    attenuation = 7.95 + 14.36 * (TAPS - 1) * transition
    beta = signal.kaiser_beta(attenuation)
    taps = signal.firwin(TAPS, cutoff, window=("kaiser", beta))
    quantized = np.round(taps * (1 << COEF_FRAC)).astype(int)
    half = [int(quantized[HALF - 1 + k]) for k in range(HALF)]
    return taps, half


def full_taps(half):
    """Symmetric float taps from a quantized half."""
    centre = HALF - 1
    taps = np.zeros(TAPS)
    for k, value in enumerate(half):
        taps[centre + k] = value / float(1 << COEF_FRAC)
        taps[centre - k] = value / float(1 << COEF_FRAC)
    return taps


def figures(bandwidth_mhz, half):
    """Pass and stop edges in MHz, then passband ripple, stopband attenuation and the rejection
    of white ADC noise aliased onto the occupied band, in dB, of the quantized taps."""
    elementary = ELEMENTARY_MHZ[bandwidth_mhz]
    passband = OCCUPIED_HALF * elementary
    stopband = elementary - passband
    freqs = np.linspace(0.0, ADC_RATE_MHZ / 2.0, 4097)
    _, response = signal.freqz(full_taps(half), worN=freqs, fs=ADC_RATE_MHZ)
    power = np.maximum(np.abs(response) ** 2, 1e-24)
    magnitude = 10.0 * np.log10(power)
    in_band = freqs <= passband
    out_band = freqs >= stopband
    # every frequency above the stop edge folds onto the occupied band, because the elementary
    # rate plus the pass edge is above the ADC's Nyquist frequency for each bandwidth
    aliased = 10.0 * np.log10(power[in_band].sum() / power[out_band].sum())
    ripple = magnitude[in_band].max() - magnitude[in_band].min()
    return passband, stopband, ripple, -magnitude[out_band].max(), aliased


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", action="store_true", help="print an RST table of the design")
    parser.add_argument("--bandwidth", type=int, choices=sorted(ELEMENTARY_MHZ))
    args = parser.parse_args()
    if args.bandwidth:
        print(" ".join(str(value) for value in design(args.bandwidth)[1]))
        return
    if args.table:
        print("bandwidth  pass edge  stop edge  ripple  rejection  aliased noise  "
              "coefficients 0 to 15")
    for bandwidth in (8, 7, 6, 5):
        _, half = design(bandwidth)
        passband, stopband, ripple, attenuation, aliased = figures(bandwidth, half)
        print(f"{bandwidth} MHz  {passband:.2f} MHz  {stopband:.2f} MHz  {ripple:.2f} dB  "
              f"{attenuation:.1f} dB  {aliased:.1f} dB  {' '.join(str(value) for value in half)}")


if __name__ == "__main__":
    main()
