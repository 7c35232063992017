"""Spread of the reference receiver's pooled MER on a top-level stimulus under small white noise.

usage: mer_spread.py LIST TEST FIRST LAST [LEVEL_DB [DRAWS]]
       mer_spread.py LIST TEST FIRST LAST --margins LOW HIGH

The reference receiver of dv/model runs on the test's ADC words, then again with complex white
noise LEVEL_DB below the carrier power added to its carriers before the channel estimate, DRAWS
times. Each run prints the MER pooled over transmitted symbols FIRST to LAST, which tells how
far an implementation that differs from the model by that much can land from the model's figure.
With --margins the reference instead places its window LOW to HIGH samples before the first path
and prints the pooled MER of each placement.
"""

import json
import os
import sys

import numpy as np

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv"))
from model import channel, maps, rx, stimulus  # noqa: E402
from model.params import OUT_FRAC_BITS  # noqa: E402


def reference_run(test, margin=None):
    """The reference receiver on the test's ADC words, as stimulus.generate forms them."""
    c = stimulus.full_config(test)
    if margin is not None:
        c["window_margin"] = margin
    g, sent, start, _, _, analog = stimulus.signal_chain(c)
    adc = channel.adc_quantize(analog, c["manual_gain"], c["adc_w"])
    samples = (adc[:, 0] + 1j * adc[:, 1]) / (2 ** (c["adc_w"] - 1) - 1)
    ref = rx.receive(samples, c["bandwidth"], ppm_correction=c["ppm"],
                     window_margin=c["window_margin"])
    window_tx = start + (ref.window_times - ref.window_pos) * (1.0 + c["ppm"] * 1e-6)
    return g, sent, ref, np.floor(window_tx / g.symbol_length).astype(int)


def pooled_mer(carriers, g, sent, ref, tx_index, first, last):
    phases = (ref.pilot_phase + np.arange(carriers.shape[0])) % 4
    pilots = maps.pilot_reference(g.carriers, maps.PRBS_POLY, maps.PRBS_SEED)
    h, _, _ = rx.channel_estimate(carriers, phases, g, pilots, ref.window_pos)
    limit = (2 ** 15 - 1) / 2 ** OUT_FRAC_BITS
    error = power = 0.0
    for i in np.flatnonzero(ref.estimated):
        j = tx_index[i]
        if first <= j <= last:
            with np.errstate(invalid="ignore", divide="ignore"):
                z = carriers[i] / h[i]
            z = np.clip(z.real, -limit, limit) + 1j * np.clip(z.imag, -limit, limit)
            mask, a = sent.data_mask[j], sent.carriers[j]
            error += np.sum(np.abs(z[mask] - a[mask]) ** 2)
            power += np.sum(np.abs(a[mask]) ** 2)
    return 10 * np.log10(power / error)


def main():
    list_name, name, first, last = sys.argv[1], sys.argv[2], int(sys.argv[3]), int(sys.argv[4])
    with open(os.path.join(ROOT, "dv", "top", "top_tests.json")) as f:
        test = next(t for t in json.load(f)[list_name] if t["name"] == name)
    if sys.argv[5:6] == ["--margins"]:
        for margin in range(int(sys.argv[6]), int(sys.argv[7]) + 1):
            g, sent, ref, tx_index = reference_run(test, margin)
            print("%s symbols %d to %d: window %d samples before the first path, %.2f dB" % (
                name, first, last, margin,
                pooled_mer(ref.carriers, g, sent, ref, tx_index, first, last)))
        return
    level_db = float(sys.argv[5]) if len(sys.argv) > 5 else -46.0
    draws = int(sys.argv[6]) if len(sys.argv) > 6 else 100
    g, sent, ref, tx_index = reference_run(test)
    carriers = ref.carriers
    base = pooled_mer(carriers, g, sent, ref, tx_index, first, last)
    sigma = np.sqrt(np.mean(np.abs(carriers) ** 2) * 10 ** (level_db / 10) / 2)
    rng = np.random.default_rng(1)
    spread = np.array([pooled_mer(carriers + sigma * (rng.standard_normal(carriers.shape) + 1j
                                                       * rng.standard_normal(carriers.shape)),
                                  g, sent, ref, tx_index, first, last) for _ in range(draws)])
    print("%s symbols %d to %d: reference %.2f dB; with noise %.0f dB below the carriers, %d "
          "draws from %.2f to %.2f dB, mean %.2f dB, %d more than 0.5 dB below the reference" % (
              name, first, last, base, level_db, draws, spread.min(), spread.max(), spread.mean(),
              np.sum(spread < base - 0.5)))


if __name__ == "__main__":
    main()
