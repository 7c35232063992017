"""Reference models of the input conditioning and the resampler, written from the unit contracts.

Both models run on the stimulus the testbenches get (events per clock) and give the outputs the
contracts call for, in floating point, with the fixed latencies of the contracts.
"""

import math

import numpy as np

SAMPLE_W = 14
NCO_FREQ_W = 24
RATE_FRAC_W = 30
COEF_FRAC = 15

COND_LATENCY = 9
DC_SHIFT = 13
IQ_STEP = 2.0 ** -8

RSMP_DECISION_LATENCY = 6
RSMP_OUTPUT_LATENCY = 16


def _reset_cycles(events):
    return sorted({cycle for cycle, kind, _, _ in events if kind == "reset"})


class CondState:
    """State of the input conditioning that a reset clears."""

    def __init__(self):
        self.accepted_last = False
        self.phase = 0
        self.track = 0
        self.dc = [0.0, 0.0]
        self.eps = 0.0
        self.gain = 1.0


def input_cond(events, cfg, adc_w, last_cycle):
    """Expected drops and outputs of the input conditioning.

    events: (cycle, kind, a, b) with kind "adc" (a = I, b = Q), "nco" (a = word) or "reset"
    (rst_n low in that cycle). Returns (drops, outputs): drops lists the cycles in which
    cond_reg_adc_drop is high, outputs holds (cycle, value, phase) with value the complex output in
    units of the 14-bit LSB before rounding and phase the NCO phase word of the sample.
    """
    by_cycle = {}
    for event in events:
        by_cycle.setdefault(event[0], []).append(event)
    resets = set(_reset_cycles(events))
    modulus = 1 << NCO_FREQ_W
    scale = 2.0 ** (SAMPLE_W - adc_w)
    full = float(1 << (SAMPLE_W - 1))
    state = CondState()
    drops = []
    outputs = []
    for cycle in range(last_cycle + 1):
        if cycle in resets:
            state = CondState()
            continue
        sample = None
        load = None
        for _, kind, a, b in by_cycle.get(cycle, []):
            if kind == "adc":
                sample = (a, b)
            elif kind == "nco":
                load = a
        accepted = sample is not None and not state.accepted_last
        if sample is not None and state.accepted_last:
            if cycle + 1 <= last_cycle and (cycle + 1) not in resets:
                drops.append(cycle + 1)
        state.accepted_last = accepted
        if accepted:
            y_i = sample[0] * scale
            y_q = sample[1] * scale
            if cfg["dc_enable"]:
                y_i -= state.dc[0]
                y_q -= state.dc[1]
                state.dc[0] += y_i / (1 << DC_SHIFT)
                state.dc[1] += y_q / (1 << DC_SHIFT)
            if cfg["iq_enable"]:
                y_q = state.gain * (y_q - state.eps * y_i)
                state.eps += IQ_STEP * (y_i / full) * (y_q / full)
                state.gain += IQ_STEP * ((y_i / full) ** 2 - (y_q / full) ** 2)
            angle = -2.0 * math.pi * state.phase / modulus
            value = complex(y_i, y_q) * complex(math.cos(angle), math.sin(angle))
            out_cycle = cycle + COND_LATENCY
            lost = any(cycle < reset <= out_cycle for reset in resets)
            if out_cycle <= last_cycle and not lost:
                outputs.append((out_cycle, value, state.phase))
            state.phase = (state.phase + cfg["nco_offset"] + state.track) % modulus
        # a load is seen by the phase accumulator from the next clock
        if load is not None:
            state.track = load
    return drops, outputs


def lagrange_cubic(window, mu):
    """Cubic Lagrange interpolation at x0 + mu through x[-1], x[0], x[1], x[2]."""
    weights = (
        -mu * (mu - 1.0) * (mu - 2.0) / 6.0,
        (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
        -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
        (mu + 1.0) * mu * (mu - 1.0) / 6.0,
    )
    return sum(weight * value for weight, value in zip(weights, window))


def prefilter_taps(half):
    """Symmetric taps from the coefficient half, tap 0 of the half being the centre."""
    centre = len(half) - 1
    taps = np.zeros(2 * len(half) - 1)
    for k, value in enumerate(half):
        taps[centre + k] = value / float(1 << COEF_FRAC)
        taps[centre - k] = value / float(1 << COEF_FRAC)
    return taps


def resampler(events, rate_nominal, half, last_cycle):
    """Expected outputs of the resampler, a list of (cycle, count, value).

    events: (cycle, kind, a, b) with kind "sample" (a, b = re, im), "rate" (a = signed correction)
    or "reset". Output k of a run is the cubic interpolation at prefilter time k*step - 2 counted
    in input samples, where step is the rate in force at the decision for each output. The
    prefilter state, the rate correction and the count start from zero after a reset.
    """
    taps = prefilter_taps(half)
    one = 1 << RATE_FRAC_W
    by_cycle = {}
    for event in events:
        by_cycle.setdefault(event[0], []).append(event)
    resets = _reset_cycles(events)
    outputs = []

    corr_changes = []
    segment_inputs = []
    segments = []
    for cycle in range(last_cycle + 1):
        todays = by_cycle.get(cycle, [])
        if cycle in resets:
            if segment_inputs or corr_changes:
                segments.append((segment_inputs, corr_changes))
            segment_inputs = []
            corr_changes = []
            continue
        for _, kind, a, b in todays:
            if kind == "sample":
                segment_inputs.append((cycle, complex(a, b)))
            elif kind == "rate":
                corr_changes.append((cycle, a))
    segments.append((segment_inputs, corr_changes))

    for inputs, changes in segments:
        if not inputs:
            continue
        samples = np.array([value for _, value in inputs])
        filtered = np.convolve(samples, taps)[: len(samples)]
        padded = np.concatenate([np.zeros(3, dtype=complex), filtered])
        remain = 0
        count = 0
        for j, (in_cycle, _) in enumerate(inputs):
            decision = in_cycle + RSMP_DECISION_LATENCY
            corr = 0
            for load_cycle, value in changes:
                if load_cycle < decision:
                    corr = value
            step = rate_nominal + corr
            if remain < one:
                out_cycle = in_cycle + RSMP_OUTPUT_LATENCY
                window = padded[j : j + 4]
                value = lagrange_cubic(window, remain / one)
                lost = any(in_cycle < reset <= out_cycle for reset in resets)
                if out_cycle <= last_cycle and not lost:
                    outputs.append((out_cycle, count % (1 << 24), value))
                count += 1
                remain += step - one
            else:
                remain -= one
    return outputs


def resampler_constant_rate(samples, rate, half):
    """Closed form for a constant rate: output k at prefilter time floor(k*rate) + frac - 2."""
    taps = prefilter_taps(half)
    one = 1 << RATE_FRAC_W
    filtered = np.convolve(np.asarray(samples, dtype=complex), taps)[: len(samples)]
    padded = np.concatenate([np.zeros(3, dtype=complex), filtered])
    values = []
    k = 0
    while True:
        time = k * rate
        whole = time >> RATE_FRAC_W
        if whole + 3 >= len(padded):
            break
        values.append(lagrange_cubic(padded[whole : whole + 4], (time & (one - 1)) / one))
        k += 1
    return values
