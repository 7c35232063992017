"""Reference models of the input conditioning with its AGC loop and tuner, and of the resampler.

Both models run on the stimulus the testbenches get (events per clock) and give the outputs the
contracts call for, in floating point, with the fixed latencies of the contracts.
"""

import math

import numpy as np

SAMPLE_W = 14
NCO_FREQ_W = 24
RATE_FRAC_W = 30
COEF_FRAC = 15

COND_LATENCY = 10
# DC time constant 2^DC_SHIFT_START samples after a reset, doubling every 2^DC_STAGE_LOG2 samples
# up to 2^DC_SHIFT
DC_SHIFT = 16
DC_SHIFT_START = 10
DC_STAGE_LOG2 = 12
IQ_STEP = 2.0 ** -12
# Retained loop state: DC estimates in 2^-7 of the Q1.15 LSB, I/Q correction in Q.16
RETAIN_DC_FRAC = 7
RETAIN_IQ_FRAC = 16
DC_STAGES = DC_SHIFT - DC_SHIFT_START
# Q1.15 range in 14-bit output units
INTERNAL_MIN = -8192.0
INTERNAL_MAX = 8191.75

RSMP_DECISION_LATENCY = 6
RSMP_OUTPUT_LATENCY = 19


def _saturate(value, low, high):
    return max(low, min(high, value))


def _reset_cycles(events):
    return sorted({cycle for cycle, kind, _, _ in events if kind == "reset"})


class CondState:
    """State of the input conditioning that a reset clears."""

    def __init__(self):
        self.accepted_last = False
        self.phase = 0
        self.track = 0
        self.dc = [0.0, 0.0]
        self.dc_samples = 0
        self.eps = 0.0
        self.gain = 1.0


def dc_shift(samples):
    """log2 of the DC time constant for the sample that many samples after a reset."""
    return min(DC_SHIFT, DC_SHIFT_START + (samples >> DC_STAGE_LOG2))


def retained_state(dc_i, dc_q, stage, gain, phase):
    """The loop state a retained word stands for, in the units of CondState (14-bit LSB)."""
    internal = 2.0 ** -(RETAIN_DC_FRAC + 2)
    return {"dc": [dc_i * internal, dc_q * internal], "stage": stage,
            "gain": gain / 2.0 ** RETAIN_IQ_FRAC, "eps": phase / 2.0 ** RETAIN_IQ_FRAC}


def input_cond(events, cfg, adc_w, last_cycle, snapshots=None):
    """Expected drops and outputs of the input conditioning.

    events: (cycle, kind, a, b) with kind "adc" (a = I, b = Q), "nco" (a = word), "reset"
    (rst_n low in that cycle), "loop_restore" (a = retained_state(), loaded before the samples of
    that cycle, each loop only while enabled) or "snapshot". Returns (drops, outputs): drops lists
    the cycles in which cond_reg_adc_drop is high, outputs holds (cycle, value, phase) with value
    the complex output in units of the 14-bit LSB before rounding and phase the NCO phase word of
    the sample. A list passed as snapshots receives (cycle, dc, stage, gain, eps) at each snapshot.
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
            elif kind == "loop_restore":
                if cfg["dc_enable"]:
                    state.dc = list(a["dc"])
                    state.dc_samples = min(a["stage"], DC_STAGES) << DC_STAGE_LOG2
                if cfg["iq_enable"]:
                    state.eps = _saturate(a["eps"], -0.5, 0.5)
                    state.gain = _saturate(a["gain"], 0.5, 2.0)
            elif kind == "snapshot" and snapshots is not None:
                stage = min(DC_STAGES, state.dc_samples >> DC_STAGE_LOG2)
                snapshots.append((cycle, list(state.dc), stage, state.gain, state.eps))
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
                shift = dc_shift(state.dc_samples)
                state.dc[0] += y_i / (1 << shift)
                state.dc[1] += y_q / (1 << shift)
                state.dc_samples += 1
            y_i = _saturate(y_i, INTERNAL_MIN, INTERNAL_MAX)
            y_q = _saturate(y_q, INTERNAL_MIN, INTERNAL_MAX)
            if cfg["iq_enable"]:
                y_q = _saturate(state.gain * (y_q - state.eps * y_i), INTERNAL_MIN,
                                INTERNAL_MAX)
                state.eps += IQ_STEP * (y_i / full) * (y_q / full)
                state.gain += IQ_STEP * ((y_i / full) ** 2 - (y_q / full) ** 2)
            angle = -2.0 * math.pi * state.phase / modulus
            value = complex(y_i, y_q) * complex(math.cos(angle), math.sin(angle))
            value = complex(_saturate(value.real, -full, full - 1),
                            _saturate(value.imag, -full, full - 1))
            out_cycle = cycle + COND_LATENCY
            lost = any(cycle < reset <= out_cycle for reset in resets)
            if out_cycle <= last_cycle and not lost:
                outputs.append((out_cycle, value, state.phase))
            state.phase = (state.phase + cfg["nco_offset"] + state.track) % modulus
        # a load is seen by the phase accumulator from the next clock
        if load is not None:
            state.track = load
    return drops, outputs


# Weight of x[i-1] in the coefficients of mu, mu^2 and mu^3, Q2.14 (doc/frontend.rst)
FARROW_TABLE = (
    (-7592, 11083, -3475),
    (-5736, -20953, 10294),
    (16655, 10194, -10482),
    (-4003, 310, 3711),
)
FARROW_FRAC = 14


def farrow_cubic(window, mu):
    """Cubic Farrow interpolation at x0 + mu through x[-1], x[0], x[1], x[2]."""
    value = window[1]
    for power in range(3):
        coefficient = sum(FARROW_TABLE[tap][power] * window[tap] for tap in range(4))
        value += coefficient / float(1 << FARROW_FRAC) * mu ** (power + 1)
    return value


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
                value = farrow_cubic(window, remain / one)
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
        values.append(farrow_cubic(padded[whole : whole + 4], (time & (one - 1)) / one))
        k += 1
    return values


# AGC loop and tuner

GAIN_W = 10
AGC_HOLDOFF = 32
AGC_BLOCK_LOG2 = 8
AGC_CLIP_LIMIT = 4
AGC_CLIP_STEP = 96
AGC_UPDATE_LATENCY = 9
TUNER_FRACTION_W = 16
TUNER_SHIFT = 36
ANALOG_FRACTION_W = 20


def tuner_table(slope=1.0):
    """Tuner law in Q.16 per gain word: 10^(slope (g - 512) / 320), slope / 16 dB a word."""
    return [int(round(10.0 ** (slope * (word - 512) / 320.0) * (1 << TUNER_FRACTION_W)))
            for word in range(1 << GAIN_W)]


def tuner_adc(level, gain, adc_w, table):
    """ADC code of an analog level (Q.20 of full scale) through the tuner at a gain word."""
    full = (1 << (adc_w - 1)) - 1
    scaled = (level * table[gain] * full + (1 << (TUNER_SHIFT - 1))) >> TUNER_SHIFT
    return max(-full, min(full, scaled))


def agc_log2(value):
    """log2 with 8 fraction bits: leading one, the 8 bits below it, plus 11/32 f(1-f)."""
    if value <= 0:
        return 0
    exponent = value.bit_length() - 1
    fraction = ((value << 8) >> exponent) & 0xFF
    return (exponent << 8) + fraction + ((fraction * (256 - fraction) * 11) >> 13)


def agc_step(gain, power_sum, clipped, target, shift, adc_w):
    """New word from one block: sum of I^2 + Q^2, the count of clipped samples and the settings."""
    offset = (AGC_BLOCK_LOG2 + 2 * adc_w - 2 - 16) << 8
    error = agc_log2(target) + offset - agc_log2(power_sum)
    full_step = (abs(error) * 12330) >> 16
    if clipped >= AGC_CLIP_LIMIT:
        new = gain - max(AGC_CLIP_STEP, full_step if error < 0 else 0)
    elif error < 0:
        new = gain - (full_step >> shift)
    else:
        new = gain + (full_step >> shift)
    return max(0, min((1 << GAIN_W) - 1, new))


def agc_level(power_sum, adc_w):
    """Level of a block as BRANCHa_LEVEL shows it: L(sum) - 256 (2 ADC_W - 10)."""
    return agc_log2(power_sum) - 256 * (2 * adc_w - 10)


def agc_loop(events, cfg, adc_w, last_cycle, tuner_delay, tuner_start, slope=1.0, levels=None):
    """Closed loop of the AGC and the tuner, clock by clock.

    events: (cycle, kind, a, b) with kind "analog" (a, b = I, Q in Q.20 of full scale), "adc",
    "agc" (a = enable | shift << 1, b = manual gain), "restore" (a = word), "reset" or "nco".
    The tuner applies, in clock c, the word the top held in clock c - tuner_delay, with the law of
    tuner_table(slope). Returns the
    ADC samples as "adc" events and the gain changes as (cycle, word) as the testbench logs them.
    A list passed as levels receives (cycle, level) for every block that updates the word, in the
    clock the level shows.
    """
    table = tuner_table(slope)
    by_cycle = {}
    for event in events:
        by_cycle.setdefault(event[0], []).append(event)
    full = (1 << (adc_w - 1)) - 1
    enable = cfg["agc_enable"]
    shift = cfg["agc_shift"]
    manual = cfg["manual_gain"]
    target = cfg["agc_target"]
    held = [0] * (last_cycle + 1)
    held_word = tuner_start
    word = 0
    valid = False
    phase = "holdoff"
    count = 0
    accepted_last = False
    block_power = 0
    block_clipped = 0
    pending = None
    shown = 0
    changes = []
    adc_events = []
    for cycle in range(last_cycle + 1):
        todays = by_cycle.get(cycle, [])
        sample = None
        restore = None
        in_reset = any(kind == "reset" for _, kind, _, _ in todays)
        for _, kind, a, b in todays:
            if kind == "agc":
                enable = a & 1
                shift = (a >> 1) & 0xF
                manual = b
            elif kind == "restore":
                restore = a
            elif kind == "adc":
                sample = (a, b)
            elif kind == "analog":
                gain = held[cycle - tuner_delay] if cycle >= tuner_delay else tuner_start
                sample = (tuner_adc(a, gain, adc_w, table), tuner_adc(b, gain, adc_w, table))
        if sample is not None:
            adc_events.append((cycle, "adc", sample[0], sample[1]))
        if in_reset:
            word, valid, phase, count = 0, False, "holdoff", 0
            accepted_last = False
            pending = None
        if word != shown:
            changes.append((cycle, word))
            shown = word
        if valid:
            held_word = word
        held[cycle] = held_word
        if in_reset:
            continue

        accept = sample is not None and not accepted_last
        accepted_last = accept
        restart = restore is not None or not enable
        update = (pending is not None and pending[0] == cycle and not restart
                  and phase == "wait")

        if not valid:
            word = restore if restore is not None and enable else manual
            valid = True
        elif not enable:
            word = manual
        elif restore is not None:
            word = restore
        elif update:
            word = agc_step(word, pending[1], pending[2], target, shift, adc_w)
            if levels is not None:
                levels.append((cycle + 1, agc_level(pending[1], adc_w)))

        if restart or update:
            phase, count, pending = "holdoff", 0, None
        elif accept and phase == "holdoff":
            count += 1
            if count == AGC_HOLDOFF:
                phase, count = "measure", 0
        elif accept and phase == "measure":
            if count == 0:
                block_power, block_clipped = 0, 0
            block_power += sample[0] ** 2 + sample[1] ** 2
            block_clipped += int(max(abs(sample[0]), abs(sample[1])) >= full)
            count += 1
            if count == 1 << AGC_BLOCK_LOG2:
                phase, count = "wait", 0
                pending = (cycle + AGC_UPDATE_LATENCY - 1, block_power, block_clipped)
    return adc_events, changes
