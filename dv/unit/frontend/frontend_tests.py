#!/usr/bin/env python3
"""Stimulus and checks of the front-end unit tests.

gen TEST DIR writes DIR/stim.txt for the testbench, check TEST DIR compares DIR/out.txt with the
reference model and prints the measured figures. A missing or cut-off log fails.
"""

import argparse
import json
import math
import os
import sys

import numpy as np

import frontend_model as model
import prefilter_design

EVENT_KIND = {"adc": 0, "nco": 1, "reset": 2, "analog": 3, "agc": 4, "restore": 5, "snapshot": 6,
              "loop_restore": 7, "sample": 0, "rate": 1}
COND_KINDS = {"adc": 0, "nco": 1, "reset": 2, "analog": 3, "agc": 4, "restore": 5, "snapshot": 6,
              "loop_restore": 7}

# Limits, the unit specification's
NCO_VALUE_TOLERANCE_LSB = 1.5
NCO_PHASE_STEP_TOLERANCE_RAD = 2e-3
NCO_FREQUENCY_TOLERANCE_HZ = 0.5
DC_RESIDUAL_LIMIT_LSB = 1.0
DC_MODEL_SNR_DB = 60.0
# cosine at phase 0, and the shift from the Q1.15 product to the 14-bit output
COSINE_ZERO = 32767
OUTPUT_SHIFT = 17
SAMPLE_W_BITS = 16
IQ_IMAGE_REJECTION_DB = 40.0
# retained loop state against the model's loops, and the outputs after a restore
RESTORE_DC_TOLERANCE_LSB = 0.05
RESTORE_IQ_TOLERANCE = 2e-3
RESTORE_MODEL_SNR_DB = 60.0
DROP_VALUE_TOLERANCE_LSB = 1.0
RESET_VALUE_TOLERANCE_LSB = 1.5
RSMP_SNR_DB = 60.0
RSMP_MAX_ERROR_LSB = 3.0
RSMP_ALIAS_REJECTION_DB = 30.0
RSMP_ALIAS_MODEL_DB = 0.5
RSMP_ALIAS_NOISE_RMS = 2000.0
RSMP_ALIAS_SETTLE = 32
# one 2K symbol at 8 MHz and guard 1/32, in ADC samples
AGC_SETTLE_LIMIT_SAMPLES = 3696
AGC_SETTLE_BAND_WORDS = 16
AGC_STEADY_ERROR_WORDS = 8
AGC_LIMIT_CYCLE_WORDS = 1
# -20 dBFS: mean I^2 + Q^2 of 1/100 of full scale squared, in units of 2^-16
AGC_TARGET = 655
# tone frequencies of the restore test, in cycles per sample on bins of an 8,192-sample window
RESTORE_TONES = [254 / 8192, 925 / 8192, 1679 / 8192, -573 / 8192]

ADC_RATE_HZ = 16e6
BANDWIDTH_RATE = {8: 7 << 28, 7: 2 << 30, 6: (7 << 30) // 3, 5: (14 << 30) // 5}


class Failure(Exception):
    pass


def require(condition, message):
    if not condition:
        raise Failure(message)


# Stimulus helpers


def spacing_sequence(rng, count, choices, weights, start):
    cycles = []
    cycle = start
    for _ in range(count):
        cycles.append(cycle)
        cycle += int(rng.choice(choices, p=weights))
    return cycles


def quantize(values, width):
    full = (1 << (width - 1)) - 1
    return np.clip(np.round(values), -full - 1, full).astype(int)


def write_stimulus(path, header, events, extra_lines=()):
    events = sorted(events, key=lambda event: (event[0], EVENT_KIND[event[1]]))
    with open(path, "w") as handle:
        handle.write(header + "\n")
        for line in extra_lines:
            handle.write(line + "\n")
        for cycle, kind, a, b in events:
            handle.write(f"{cycle} {EVENT_KIND[kind]} {a} {b}\n")


def read_log(path):
    require(os.path.exists(path), f"no simulation log {path}")
    rows = []
    ended = False
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "E":
                ended = True
                continue
            require(fields[0] in ("O", "D", "G", "S", "P", "H", "L"),
                    f"unparsed log line: {line.strip()}")
            rows.append((fields[0], [int(value) for value in fields[1:]]))
    require(ended, "simulation log is cut off (no end line)")
    return rows


def tone_sum(n, freqs, amps, phases):
    signal = np.zeros(len(n), dtype=complex)
    for freq, amp, phase in zip(freqs, amps, phases):
        signal += amp * np.exp(2j * np.pi * freq * n + 1j * phase)
    return signal


# Input conditioning


def cond_header(cfg, last_cycle):
    return (f"cfg {cfg['dc_enable']} {cfg['iq_enable']} {cfg['nco_offset']} "
            f"{cfg['manual_gain']} {last_cycle} {cfg['agc_enable']} {cfg['agc_target']} "
            f"{cfg['agc_shift']} {cfg['tuner_delay']} {cfg['tuner_start']}")


def cond_config():
    """Settings every conditioning test starts from: AGC off, target -20 dBFS, shift 1."""
    return {"dc_enable": 0, "iq_enable": 0, "nco_offset": 0, "manual_gain": 0x200,
            "agc_enable": 0, "agc_target": AGC_TARGET, "agc_shift": 1, "tuner_delay": 4,
            "tuner_start": 0x200}


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def gen_cond(test, directory, adc_w, seed):
    rng = np.random.default_rng(seed)
    full = 1 << (adc_w - 1)
    cfg = cond_config()
    events = []
    reset_start = 6
    for cycle in range(reset_start):
        events.append((cycle, "reset", 0, 0))
    start = reset_start + 3

    if test == "nco":
        cfg["nco_offset"] = to_signed(int(rng.integers(-(1 << 20), 1 << 20)), 24)
        count = 12000
        cycles = spacing_sequence(rng, count, [2, 3, 4, 5, 6], [0.1, 0.1, 0.6, 0.1, 0.1], start)
        value_i = int(round(0.45 * full))
        value_q = int(round(-0.2 * full))
        for cycle in cycles:
            events.append((cycle, "adc", value_i, value_q))
        words = [int(rng.integers(-(1 << 21), 1 << 21)) for _ in range(5)] + [-(1 << 22) + 12345, 0]
        load_cycles = sorted(int(value) for value in rng.choice(cycles[100:-100], size=len(words),
                                                                replace=False))
        # one load in the same clock as a sample and one in the clock after a sample
        load_cycles[1] = cycles[3000]
        load_cycles[2] = cycles[5000] + 1
        for load_cycle, word in zip(sorted(set(load_cycles)), words):
            events.append((load_cycle, "nco", word, 0))
        last_cycle = cycles[-1] + 20
    elif test == "dc":
        cfg["dc_enable"] = 1
        # the start-up stages, then six final time constants
        count = (model.DC_SHIFT - model.DC_SHIFT_START << model.DC_STAGE_LOG2) + \
            (6 << model.DC_SHIFT)
        cycles = [start + 4 * index for index in range(count)]
        n = np.arange(count)
        signal = tone_sum(n, [608 / 16384, -1480 / 16384], [0.2 * full, 0.1 * full], [0.3, 1.9])
        signal += 0.01 * full * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        signal += complex(0.12 * full, -0.08 * full)
        for cycle, i_value, q_value in zip(cycles, quantize(signal.real, adc_w),
                                           quantize(signal.imag, adc_w)):
            events.append((cycle, "adc", int(i_value), int(q_value)))
        last_cycle = cycles[-1] + 20
    elif test == "dc_step":
        # a constant from an empty estimate, no noise, every stage and then six final time
        # constants
        cfg["dc_enable"] = 1
        count = (model.DC_SHIFT - model.DC_SHIFT_START << model.DC_STAGE_LOG2) + \
            (6 << model.DC_SHIFT)
        cycles = [start + 4 * index for index in range(count)]
        level_i = int(round(0.12 * full))
        level_q = -int(round(0.08 * full))
        for cycle in cycles:
            events.append((cycle, "adc", level_i, level_q))
        last_cycle = cycles[-1] + 20
    elif test == "iq":
        cfg["dc_enable"] = 1
        cfg["iq_enable"] = 1
        count = 1 << 19
        cycles = [start + 4 * index for index in range(count)]
        n = np.arange(count)
        freqs = [254 / 8192, 925 / 8192, 1679 / 8192, -573 / 8192]
        signal = tone_sum(n, freqs, [0.12 * full, 0.1 * full, 0.08 * full, 0.09 * full],
                          rng.uniform(0, 2 * np.pi, 4))
        signal += 0.01 * full * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        gain = 10 ** (1.0 / 20.0)
        phase = np.deg2rad(3.0)
        received = signal.real + 1j * gain * (signal.imag * np.cos(phase) + signal.real * np.sin(phase))
        for cycle, i_value, q_value in zip(cycles, quantize(received.real, adc_w),
                                           quantize(received.imag, adc_w)):
            events.append((cycle, "adc", int(i_value), int(q_value)))
        last_cycle = cycles[-1] + 20
    elif test == "restore":
        # A tuner with DC and I/Q imbalance. The state is taken and the unit reset twice, as at a
        # sleep: once in the third DC stage and once with every loop settled, and each time the
        # state is restored in the first clock after the reset.
        cfg["dc_enable"] = 1
        cfg["iq_enable"] = 1
        segments = (10000, 1 << 18, 1 << 15)
        count = sum(segments)
        n = np.arange(count)
        signal = tone_sum(n, RESTORE_TONES, [0.12 * full, 0.1 * full, 0.08 * full, 0.09 * full],
                          rng.uniform(0, 2 * np.pi, 4))
        signal += 0.01 * full * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        gain = 10 ** (-0.8 / 20.0)
        phase = np.deg2rad(-2.5)
        received = signal.real + 1j * gain * (signal.imag * np.cos(phase)
                                              + signal.real * np.sin(phase))
        received += complex(0.09 * full, -0.06 * full)
        samples = list(zip(quantize(received.real, adc_w), quantize(received.imag, adc_w)))
        cycle = start
        index = 0
        for number, length in enumerate(segments):
            for i_value, q_value in samples[index:index + length]:
                events.append((cycle, "adc", int(i_value), int(q_value)))
                cycle += 4
            index += length
            if number == len(segments) - 1:
                break
            # the pipeline drains, the state is taken, then a reset and the restore
            cycle += 40
            events.append((cycle, "snapshot", 0, 0))
            for reset_cycle in range(cycle + 1, cycle + 21):
                events.append((reset_cycle, "reset", 0, 0))
            cycle += 21
            events.append((cycle, "loop_restore", 0, 0))
        last_cycle = cycle + 20
    elif test == "drop":
        count = 6000
        cycles = spacing_sequence(rng, count, [1, 2, 3, 4, 5], [0.2, 0.2, 0.1, 0.4, 0.1], start)
        for cycle in cycles:
            events.append((cycle, "adc", int(rng.integers(-full, full)), int(rng.integers(-full, full))))
        last_cycle = cycles[-1] + 20
    elif test == "reset":
        cfg["dc_enable"] = 1
        cfg["nco_offset"] = 0x012345
        count = 8000
        cycles = spacing_sequence(rng, count, [1, 2, 4], [0.05, 0.15, 0.8], start)
        n = np.arange(count)
        signal = tone_sum(n, [0.0123], [0.4 * full], [0.0]) + complex(0.05 * full, 0.02 * full)
        samples = list(zip(quantize(signal.real, adc_w), quantize(signal.imag, adc_w)))
        resets = []
        # resets of 1, 3 and 10 clocks, each released into a clock with a sample
        for index, length in ((2000, 1), (4000, 3), (6000, 10)):
            first_after = cycles[index]
            resets.extend(range(first_after - length, first_after))
        reset_set = set(resets)
        sample_cycles = set(cycles)
        for cycle, (i_value, q_value) in zip(cycles, samples):
            events.append((cycle, "adc", int(i_value), int(q_value)))
        # samples inside each reset are ignored
        for cycle in resets:
            events.append((cycle, "reset", 0, 0))
            if cycle not in sample_cycles:
                events.append((cycle, "adc", 100, -100))
        for load_cycle, word in ((cycles[1500], 4321), (cycles[3990], -7777), (cycles[5000], 99)):
            if load_cycle not in reset_set:
                events.append((load_cycle, "nco", word, 0))
        last_cycle = cycles[-1] + 20
    elif test.startswith("agc_"):
        rng = np.random.default_rng([seed, sum(test.encode())])
        gen_agc(test, directory, adc_w, rng, cfg, events, start)
        return
    else:
        raise Failure(f"unknown input conditioning test {test}")

    write_cond(directory, test, adc_w, cfg, events, last_cycle, {})


def write_cond(directory, test, adc_w, cfg, events, last_cycle, extra):
    table = " ".join(str(value) for value in model.tuner_table(extra.get("slope", 1.0)))
    write_stimulus(os.path.join(directory, "stim.txt"), cond_header(cfg, last_cycle), events,
                   [table])
    meta = {"unit": "cond", "test": test, "adc_w": adc_w, "cfg": cfg, "last_cycle": last_cycle}
    meta.update(extra)
    with open(os.path.join(directory, "meta.json"), "w") as handle:
        json.dump(meta, handle)


def analog_levels(rng, segments, kind):
    """Analog samples in Q.20 of full scale: (count, power in dB) segments of noise or a tone."""
    values = []
    phase = 0.0
    for count, power_db in segments:
        power = 10.0 ** (power_db / 10.0)
        if kind == "noise":
            part = math.sqrt(power / 2) * (rng.standard_normal(count) +
                                           1j * rng.standard_normal(count))
        else:
            n = np.arange(count)
            part = math.sqrt(power) * np.exp(1j * (phase + 2 * np.pi * 0.0123457 * n))
            phase += 2 * np.pi * 0.0123457 * count
        values.extend(part)
    scale = float(1 << model.ANALOG_FRACTION_W)
    return [(int(round(value.real * scale)), int(round(value.imag * scale))) for value in values]


def ideal_gain(power_db, target, adc_w, slope):
    """Word at which the ADC power meets the target, from the tuner law, in words."""
    full = (1 << (adc_w - 1)) - 1
    adc_power = 10.0 ** (power_db / 10.0) * (full / float(1 << (adc_w - 1))) ** 2
    return 512 + 160.0 / slope * math.log10((target / 65536.0) / adc_power)


def agc_event(enable, shift, manual):
    return enable | (shift << 1), manual


def gen_agc(test, directory, adc_w, rng, cfg, events, start):
    cfg["agc_enable"] = 1
    cfg["dc_enable"] = 1
    kind = "noise"
    phases = []
    slope = 1.0
    if test == "agc_rise":
        segments = [(12000, -50.0), (12000, -20.0)]
    elif test == "agc_fall":
        segments = [(12000, 10.0), (12000, -20.0)]
    elif test == "agc_steady":
        segments = [(16000, -26.0)]
        kind = "tone"
    elif test == "agc_clip":
        cfg["agc_shift"] = 4
        segments = [(12000, 10.0), (12000, -20.0)]
    elif test == "agc_limits":
        segments = [(8000, 20.0), (8000, -70.0)]
    elif test == "agc_steep":
        slope = 1.6
        segments = [(12000, -40.0), (12000, -10.0)]
    elif test == "agc_shallow":
        slope = 0.7
        segments = [(12000, -30.0), (12000, 0.0)]
    elif test in ("agc_manual", "agc_restore", "agc_reset"):
        segments = [(20000, -35.0)]
    else:
        raise Failure(f"unknown AGC test {test}")
    levels = analog_levels(rng, segments, kind)
    cycles = [start + 4 * index for index in range(len(levels))]
    boundaries = []
    first = 0
    for count, power_db in segments:
        boundaries.append({"cycle": cycles[first], "end": cycles[first + count - 1],
                           "ideal": ideal_gain(power_db, cfg["agc_target"], adc_w, slope),
                           "power_db": power_db})
        first += count

    extra_samples = []
    if test == "agc_clip":
        # full-scale pulses in two later blocks: one at the clipping limit, one just below
        probe_events = events + [(c, "analog", a, b) for c, (a, b) in zip(cycles, levels)]
        updates = model_update_cycles(probe_events, cfg, adc_w, cycles[-1] + 20)
        late = [cycle for cycle in updates if cycle > cycles[20000]]
        pulse = 100 << model.ANALOG_FRACTION_W
        for update, count in ((late[0], model.AGC_CLIP_LIMIT), (late[2], model.AGC_CLIP_LIMIT - 1)):
            last_sample = update - (model.AGC_UPDATE_LATENCY - 1)
            # each pulse on another rail and sign, so every comparison counts once
            signs = ((pulse, 0), (0, -pulse), (-pulse, 0), (0, pulse))
            for index in range(count):
                position = cycles.index(last_sample - 4 * (20 + 50 * index))
                levels[position] = signs[index]
            phases.append((update, count))
        # a restore to 95 words, so that the next clipped block's 96-word step lands exactly at -1
        restore_cycle = late[3] + 40
        events.append((restore_cycle, "restore", model.AGC_CLIP_STEP - 1, 0))
        probe_events = events + [(c, "analog", a, b) for c, (a, b) in zip(cycles, levels)]
        updates = model_update_cycles(probe_events, cfg, adc_w, cycles[-1] + 20)
        update = next(cycle for cycle in updates if cycle > restore_cycle)
        last_sample = update - (model.AGC_UPDATE_LATENCY - 1)
        for index in range(model.AGC_CLIP_LIMIT):
            levels[cycles.index(last_sample - 4 * (20 + 50 * index))] = signs[index]
        phases.append((update, model.AGC_CLIP_LIMIT))
    elif test == "agc_manual":
        cfg["agc_enable"] = 0
        cfg["manual_gain"] = 300
        events.append((cycles[3000] + 1, "agc", *agc_event(0, 1, 700)))
        events.append((cycles[6000] + 2, "agc", *agc_event(1, 1, 700)))
        events.append((cycles[14000], "agc", *agc_event(0, 1, 100)))
        events.append((cycles[17000] + 3, "agc", *agc_event(1, 2, 100)))
        phases = [("manual", cycles[0], 300), ("manual", cycles[3000] + 2, 700),
                  ("auto", cycles[6000] + 2, 700), ("manual", cycles[14000] + 1, 100),
                  ("auto", cycles[17000] + 3, 100)]
    elif test == "agc_restore":
        # retained word in the first clock after reset, then mid-block, at an update and in
        # manual mode
        restores = [(start - 3, 800), (cycles[5000] + 1, 300)]
        probe_events = events + [(c, "analog", a, b) for c, (a, b) in zip(cycles, levels)]
        probe_events += [(c, "restore", value, 0) for c, value in restores]
        updates = model_update_cycles(probe_events, cfg, adc_w, cycles[-1] + 20)
        at_update = next(cycle for cycle in updates if cycle > cycles[9000])
        restores.append((at_update, 650))
        # between a block's last sample and its update, which is then dropped
        probe_events.append((at_update, "restore", 650, 0))
        updates = model_update_cycles(probe_events, cfg, adc_w, cycles[-1] + 20)
        in_wait = next(cycle for cycle in updates if cycle > cycles[12000]) - 3
        restores.append((in_wait, 620))
        events.append((cycles[15000], "agc", *agc_event(0, 1, cfg["manual_gain"])))
        restores.append((cycles[15500] + 1, 100))
        for cycle in range(cycles[15200] - 2, cycles[15200]):
            events.append((cycle, "reset", 0, 0))
            if cycle not in set(cycles):
                extra_samples.append(cycle)
        restores.append((cycles[15200], 900))
        events.append((cycles[16000], "agc", *agc_event(1, 1, cfg["manual_gain"])))
        for cycle in range(cycles[18000] - 3, cycles[18000]):
            events.append((cycle, "reset", 0, 0))
            if cycle not in set(cycles):
                extra_samples.append(cycle)
        restores.append((cycles[18000], 760))
        for cycle, value in restores:
            events.append((cycle, "restore", value, 0))
        # restores 4 and 5 fall in manual mode
        phases = [(cycle, value, cfg["manual_gain"] if index in (4, 5) else value)
                  for index, (cycle, value) in enumerate(restores)]
    elif test == "agc_reset":
        analog = [(c, "analog", a, b) for c, (a, b) in zip(cycles, levels)]
        # one reset mid-block, one in the clocks between a block's end and its update, aimed with
        # the model after the resets before it
        for target, length in ((cycles[4000] + 600, 1), (None, 3), (cycles[15000] + 200, 10)):
            if target is None:
                updates = model_update_cycles(events + analog, cfg, adc_w, cycles[-1] + 20)
                target = next(cycle for cycle in updates if cycle > cycles[9000]) - 3
            # released into a clock with a sample
            release = min(c for c in cycles if c >= target)
            for cycle in range(release - length, release):
                events.append((cycle, "reset", 0, 0))
                if cycle not in set(cycles):
                    extra_samples.append(cycle)
            phases.append(("reset", release, length))

    for cycle, (a, b) in zip(cycles, levels):
        events.append((cycle, "analog", a, b))
    for cycle in extra_samples:
        events.append((cycle, "analog", 1000, -1000))
    last_cycle = cycles[-1] + 20
    write_cond(directory, test, adc_w, cfg, events, last_cycle,
               {"segments": boundaries, "phases": phases, "kind": kind, "slope": slope})


def model_update_cycles(events, cfg, adc_w, last_cycle):
    """Clocks in which the model's loop changes the word, used to aim events at an update."""
    _, changes = model.agc_loop(sorted(events, key=lambda event: event[0]), cfg, adc_w,
                                last_cycle, cfg["tuner_delay"], cfg["tuner_start"])
    return [cycle - 1 for cycle, _ in changes]


def word_series(changes, last_cycle):
    """Word shown in each clock, from the logged changes (0 before the first)."""
    series = np.zeros(last_cycle + 1, dtype=int)
    for index, (cycle, word) in enumerate(changes):
        end = changes[index + 1][0] if index + 1 < len(changes) else last_cycle + 1
        series[cycle:end] = word
    return series


def settle_samples(series, begin, end, ideal, band=AGC_SETTLE_BAND_WORDS):
    """ADC samples (4 clocks each) from begin until the word stays within the band of ideal."""
    outside = np.nonzero(np.abs(series[begin:end + 1] - ideal) > band)[0]
    if len(outside) == 0:
        return 0
    if outside[-1] >= end - begin:
        return None
    return (int(outside[-1]) + 1) / 4.0


def check_agc(test, meta, got_gains, series, figures, adc_events, got_cycles):
    segments = meta["segments"]
    if test in ("agc_rise", "agc_fall", "agc_steady", "agc_steep", "agc_shallow"):
        # bands of 1 dB and 0.5 dB in words of the test's law
        slope = meta["slope"]
        for index, segment in enumerate(segments):
            begin, end, ideal = segment["cycle"], segment["end"], segment["ideal"]
            settle = settle_samples(series, begin, end, ideal, AGC_SETTLE_BAND_WORDS / slope)
            require(settle is not None, f"segment {index}: the word never settles near "
                    f"{ideal:.1f}")
            figures[f"settle{index}_samples"] = settle
            require(settle <= AGC_SETTLE_LIMIT_SAMPLES,
                    f"segment {index}: settled after {settle:.0f} samples, above "
                    f"{AGC_SETTLE_LIMIT_SAMPLES}")
            tail = series[end - 4 * 4000:end + 1]
            error = float(np.mean(tail)) - ideal
            figures[f"steady{index}_error_words"] = error
            figures[f"steady{index}_peak_to_peak"] = int(tail.max() - tail.min())
            require(abs(error) <= AGC_STEADY_ERROR_WORDS / slope,
                    f"segment {index}: steady-state error {error:.1f} words")
        if test == "agc_steady":
            require(figures["steady0_peak_to_peak"] <= AGC_LIMIT_CYCLE_WORDS,
                    f"limit cycle of {figures['steady0_peak_to_peak']} words")
    elif test == "agc_clip":
        # at shift 4 the loop alone would take 1/16 of the error a block
        begin = segments[0]["cycle"]
        first_cycle, first_word = next((cycle, word) for cycle, word in got_gains if cycle > begin)
        first_drop = meta["cfg"]["manual_gain"] - first_word
        figures["first_step_down_words"] = first_drop
        require(first_drop >= model.AGC_CLIP_STEP, f"first step down only {first_drop} words")
        full = (1 << (meta["adc_w"] - 1)) - 1
        clipped = [cycle for cycle, _, a, b in adc_events if max(abs(a), abs(b)) >= full]
        late = [cycle for cycle in clipped if cycle >= first_cycle + meta["cfg"]["tuner_delay"]]
        figures["clipped_samples_first_block"] = len(clipped) - len(late)
        figures["clipped_samples_after_first_update"] = len(late)
        late = [cycle for cycle in late if cycle < segments[1]["cycle"]]
        figures["clipped_samples_after_first_update"] = len(late)
        require(len(late) <= model.AGC_CLIP_LIMIT, f"{len(late)} samples still clip after the "
                "first update")
        # the block with pulses at the limit steps down fast, the one below it does not
        for update, count in meta["phases"]:
            step = int(series[update + 1]) - int(series[update])
            figures[f"step_from_{series[update]}_with_{count}_clipped"] = step
            if count >= model.AGC_CLIP_LIMIT:
                require(series[update + 1] <= max(0, series[update] - model.AGC_CLIP_STEP),
                        f"{count} clipped samples gave a step of {step}")
            else:
                require(step > -model.AGC_CLIP_STEP,
                        f"{count} clipped samples gave a step of {step}")
    elif test == "agc_limits":
        # the word rests on each end of its range
        for segment, word in zip(segments, (0, (1 << model.GAIN_W) - 1)):
            tail = series[segment["end"] - 4 * 4000:segment["end"] + 1]
            require(set(tail.tolist()) == {word}, f"the word does not rest at {word}")
        figures["lowest_word"] = int(series[segments[0]["cycle"]:].min())
        figures["highest_word"] = int(series[segments[0]["cycle"]:].max())
    elif test == "agc_manual":
        phases = meta["phases"]
        for index, (mode, cycle, word) in enumerate(phases):
            end = phases[index + 1][1] if index + 1 < len(phases) else meta["last_cycle"] + 1
            if mode == "manual":
                # the word follows the manual gain one clock after the setting
                values = set(series[cycle + 1:end].tolist())
                require(values == {word}, f"manual phase {index}: words {sorted(values)[:5]}")
            else:
                require(series[cycle] == word, f"auto phase {index} does not start from {word}")
                moves = np.nonzero(series[cycle:end] != word)[0]
                require(len(moves) > 0, f"auto phase {index}: the loop never moved")
                first_move = int(moves[0]) / 4.0
                figures[f"auto{index}_first_update_samples"] = first_move
                block = model.AGC_HOLDOFF + (1 << model.AGC_BLOCK_LOG2)
                require(first_move >= block, f"auto phase {index} moved after {first_move} "
                        "samples, before a full block")
    elif test == "agc_restore":
        # the restore in manual mode leaves the manual word
        for cycle, value, expected in meta["phases"]:
            require(series[cycle + 1] == expected, f"restore of {value} at {cycle}: word "
                    f"{series[cycle + 1]}, {expected} expected")
        figures["restores"] = len(meta["phases"])
    elif test == "agc_reset":
        for _, release, _ in meta["phases"]:
            require(series[release] == 0 and series[release + 1] == meta["cfg"]["manual_gain"],
                    f"after the reset released at {release} the word is not the manual gain")
            require(release + model.COND_LATENCY in set(got_cycles),
                    f"the sample in the first clock after the reset at {release} was lost")
        figures["resets"] = len(meta["phases"])


def read_stimulus_events(path, kinds):
    names = {value: key for key, value in kinds.items()}
    events = []
    with open(path) as handle:
        header = handle.readline().split()
        for line in handle:
            fields = line.split()
            if len(fields) != 4:
                continue
            cycle, kind, a, b = (int(value) for value in fields)
            events.append((cycle, names[kind], a, b))
    return header, events


def image_rejection(values, freqs):
    spectrum = np.fft.fft(values)
    size = len(values)
    worst = float("inf")
    for freq in freqs:
        tone_bin = int(round(freq * size)) % size
        image_bin = (-tone_bin) % size
        ratio = abs(spectrum[tone_bin]) ** 2 / max(abs(spectrum[image_bin]) ** 2, 1e-30)
        worst = min(worst, 10 * math.log10(ratio))
    return worst


def check_cond(test, directory, meta):
    _, events = read_stimulus_events(os.path.join(directory, "stim.txt"), COND_KINDS)
    rows = read_log(os.path.join(directory, "out.txt"))
    cfg = meta["cfg"]
    adc_events, want_gains = model.agc_loop(events, cfg, meta["adc_w"], meta["last_cycle"],
                                            cfg["tuner_delay"], cfg["tuner_start"],
                                            meta.get("slope", 1.0))
    # a restore loads what the design showed at the snapshot before it
    taken = [values for kind, values in rows if kind == "S"]
    require(len(taken) == sum(1 for event in events if event[1] == "snapshot"),
            "a snapshot is missing from the log")
    restores = []
    for cycle, kind, _, _ in events:
        if kind == "loop_restore":
            earlier = [values for values in taken if values[0] < cycle]
            require(earlier, "a restore before any snapshot")
            restores.append((cycle, kind, model.retained_state(*earlier[-1][1:]), 0))
    path_events = [event for event in events if event[1] in ("nco", "reset", "snapshot")]
    path_events += adc_events + restores
    path_events.sort(key=lambda event: event[0])
    snapshots = []
    drops, expected = model.input_cond(path_events, cfg, meta["adc_w"], meta["last_cycle"],
                                       snapshots)
    got_outputs = [(values[0], complex(values[1], values[2])) for kind, values in rows if kind == "O"]
    got_drops = [values[0] for kind, values in rows if kind == "D"]
    gains = [values for kind, values in rows if kind == "G"]
    figures = {}

    require(got_drops == drops, f"drop pulses differ: {len(got_drops)} seen, {len(drops)} expected, "
            f"first difference near {first_difference(got_drops, drops)}")
    figures["drops"] = len(drops)
    got_cycles = [cycle for cycle, _ in got_outputs]
    want_cycles = [cycle for cycle, _, _ in expected]
    require(got_cycles == want_cycles, f"output cycles differ: {len(got_cycles)} seen, "
            f"{len(want_cycles)} expected, first difference near "
            f"{first_difference(got_cycles, want_cycles)}")
    figures["outputs"] = len(got_cycles)
    got_gains = [(values[0], values[1]) for values in gains]
    require(got_gains == want_gains, f"gain words differ: {len(got_gains)} changes seen, "
            f"{len(want_gains)} expected, first difference near "
            f"{first_difference(got_gains, want_gains)}")
    figures["gain_changes"] = len(got_gains)
    if not test.startswith("agc_"):
        require(len(gains) >= 1 and gains[-1][1] == cfg["manual_gain"],
                "tuner gain is not the manual gain")

    got = np.array([value for _, value in got_outputs])
    want = np.array([value for _, value, _ in expected])
    error = np.abs(got - want)

    if test == "nco":
        figures["max_error_lsb"] = float(error.max())
        require(error.max() <= NCO_VALUE_TOLERANCE_LSB,
                f"NCO output error {error.max():.2f} LSB above {NCO_VALUE_TOLERANCE_LSB}")
        # phase steps measured on the output against the words in force
        phases = np.array([phase for _, _, phase in expected], dtype=float)
        expected_step = np.diff(phases) / (1 << 24)
        expected_step = (expected_step + 0.5) % 1.0 - 0.5
        # derotation by e^{-j 2 pi phi}: the output turns backwards by each step
        measured_step = -np.angle(got[1:] * np.conj(got[:-1])) / (2 * np.pi)
        step_error = np.abs((measured_step - expected_step + 0.5) % 1.0 - 0.5) * 2 * np.pi
        figures["max_phase_step_error_rad"] = float(step_error.max())
        require(step_error.max() <= NCO_PHASE_STEP_TOLERANCE_RAD,
                f"phase step error {step_error.max():.2e} rad, a jump")
        # mean frequency over the whole run from the unwrapped output phase
        measured_total = np.sum(measured_step)
        expected_total = np.sum(expected_step)
        frequency_error = abs(measured_total - expected_total) / len(expected_step) * ADC_RATE_HZ
        figures["frequency_error_hz"] = float(frequency_error)
        require(frequency_error <= NCO_FREQUENCY_TOLERANCE_HZ,
                f"NCO frequency error {frequency_error:.3f} Hz")
        loads = sum(1 for event in events if event[1] == "nco")
        figures["loads"] = loads
    elif test == "dc":
        snr = snr_db(want, got)
        figures["snr_vs_model_db"] = snr
        require(snr >= DC_MODEL_SNR_DB, f"DC removal SNR against the model {snr:.1f} dB")
        # mean over the last two time constants
        residual = abs(np.mean(got[-(2 << model.DC_SHIFT):]))
        input_dc = abs(np.mean(want[:64]))
        figures["residual_dc_lsb"] = float(residual)
        figures["input_dc_lsb"] = float(input_dc)
        require(residual < DC_RESIDUAL_LIMIT_LSB, f"residual DC {residual:.3f} LSB")
    elif test == "dc_step":
        # Sample-exact against the document's integer rules: a biased rounding of the estimate
        # shifts the decay by one estimate step and shows within its first samples
        scale = 1 << (SAMPLE_W_BITS - meta["adc_w"])
        adc_samples = [event for event in events if event[1] == "adc"]
        levels = (adc_samples[0][2] * scale, adc_samples[0][3] * scale)
        for rail, got_rail, level in (("i", got.real, levels[0]), ("q", got.imag, levels[1])):
            want_rail = dc_step_outputs(level, len(got_rail))
            mismatches = int(np.count_nonzero(np.asarray(got_rail, dtype=np.int64) != want_rail))
            figures[f"mismatches_{rail}"] = mismatches
            require(mismatches == 0, f"{rail} rail differs from the integer rules in {mismatches} "
                    f"of {len(want_rail)} outputs, first near "
                    f"{first_difference(list(got_rail), list(want_rail))}")
    elif test == "iq":
        freqs = [254 / 8192, 925 / 8192, 1679 / 8192, -573 / 8192]
        window = 8192
        rejections = [image_rejection(got[start:start + window], freqs)
                      for start in range(0, len(got) - window + 1, window)]
        model_rejections = [image_rejection(want[start:start + window], freqs)
                            for start in range(0, len(want) - window + 1, window)]
        figures["image_rejection_first_window_db"] = rejections[0]
        figures["image_rejection_last_window_db"] = rejections[-1]
        figures["model_image_rejection_last_window_db"] = model_rejections[-1]
        settled = next((index for index, value in enumerate(rejections)
                        if all(later >= IQ_IMAGE_REJECTION_DB for later in rejections[index:])), None)
        figures["samples_to_target"] = None if settled is None else (settled + 1) * window
        require(rejections[-1] >= IQ_IMAGE_REJECTION_DB,
                f"image rejection {rejections[-1]:.1f} dB below {IQ_IMAGE_REJECTION_DB}")
    elif test == "restore":
        check_restore(meta, events, taken, snapshots, got_outputs, want, figures)
    elif test == "drop":
        figures["max_error_lsb"] = float(error.max())
        require(len(drops) > 100, "too few drops exercised")
        require(error.max() <= DROP_VALUE_TOLERANCE_LSB, f"output error {error.max():.2f} LSB")
    elif test.startswith("agc_"):
        figures["max_error_lsb"] = float(error.max())
        require(error.max() <= RESET_VALUE_TOLERANCE_LSB, f"output error {error.max():.2f} LSB")
        check_agc(test, meta, got_gains, word_series(got_gains, meta["last_cycle"]), figures,
                  adc_events, got_cycles)
    elif test == "reset":
        figures["max_error_lsb"] = float(error.max())
        require(error.max() <= RESET_VALUE_TOLERANCE_LSB, f"output error {error.max():.2f} LSB")
        releases = [cycle + 1 for cycle, kind, _, _ in events
                    if kind == "reset" and not any(e[0] == cycle + 1 and e[1] == "reset" for e in events)]
        first_outputs = [cycle + model.COND_LATENCY for cycle in releases[1:]]
        require(all(cycle in set(got_cycles) for cycle in first_outputs),
                "a sample in the first clock after a reset was lost")
        figures["resets"] = len(releases)
    return figures


def check_restore(meta, events, taken, snapshots, got_outputs, want, figures):
    """Retained state against the model's loops, and the loops resuming from it after a reset."""
    require(len(taken) == len(snapshots) == 2, "two snapshots expected")
    dc_error = 0.0
    iq_error = 0.0
    for values, (_, dc, stage, gain, eps) in zip(taken, snapshots):
        design = model.retained_state(*values[1:])
        dc_error = max(dc_error, max(abs(a - b) for a, b in zip(design["dc"], dc)))
        iq_error = max(iq_error, abs(design["gain"] - gain), abs(design["eps"] - eps))
        require(design["stage"] == stage, f"retained DC stage {design['stage']}, model {stage}")
    figures["retained_stages"] = "/".join(str(values[3]) for values in taken)
    figures["retained_dc_error_lsb"] = dc_error
    figures["retained_iq_error"] = iq_error
    require(dc_error <= RESTORE_DC_TOLERANCE_LSB, f"retained DC {dc_error:.3f} LSB off the model")
    require(iq_error <= RESTORE_IQ_TOLERANCE,
            f"retained I/Q correction {iq_error:.2e} off the model")

    # each stretch after a restore, against the model restored with the same words
    got = np.array([value for _, value in got_outputs])
    cycles = np.array([cycle for cycle, _ in got_outputs])
    window = 8192
    restore_cycles = [event[0] for event in events if event[1] == "loop_restore"]
    for number, cycle in enumerate(restore_cycles):
        first = int(np.searchsorted(cycles, cycle))
        end = int(np.searchsorted(cycles, restore_cycles[number + 1])) if number + 1 < len(
            restore_cycles) else len(cycles)
        snr = snr_db(want[first:end], got[first:end])
        figures[f"restore{number + 1}_snr_vs_model_db"] = snr
        require(snr >= RESTORE_MODEL_SNR_DB, f"outputs after restore {number + 1} at {snr:.1f} dB "
                f"against the restored model")
    # the settled restore holds the image rejection from its first window on, which a start
    # from identity reaches only after about 36 windows (cond12_iq)
    first = int(np.searchsorted(cycles, restore_cycles[-1]))
    rejection = image_rejection(got[first:first + window], RESTORE_TONES)
    figures["image_rejection_first_window_db"] = rejection
    require(rejection >= IQ_IMAGE_REJECTION_DB, f"image rejection {rejection:.1f} dB in the first "
            "window after the restore")


# Resampler


def rsmp_tones(rng, bandwidth, count, tones=6, amplitude=0.07):
    elementary = prefilter_design.ELEMENTARY_MHZ[bandwidth] * 1e6
    edge = prefilter_design.OCCUPIED_HALF * elementary / ADC_RATE_HZ
    freqs = rng.uniform(-0.95 * edge, 0.95 * edge, tones)
    freqs[0] = 0.95 * edge
    freqs[1] = -0.93 * edge
    amps = np.full(tones, amplitude * (1 << 13))
    n = np.arange(count)
    return tone_sum(n, freqs, amps, rng.uniform(0, 2 * np.pi, tones))


def in_band_power(values):
    """Mean power per output sample within the occupied band."""
    spectrum = np.fft.fft(values)
    band = np.abs(np.fft.fftfreq(values.size)) <= prefilter_design.OCCUPIED_HALF
    return float(np.sum(np.abs(spectrum[band]) ** 2) / values.size ** 2)


def alias_rejection(directory, meta, events, got, want):
    """Rejection of the stopband noise that folds onto the occupied band, design and model.

    The model's outputs for the tones alone are taken from both, which leaves the folded noise
    (and, for the design, its own rounding). The reference is the in-band power that noise of the
    same density would have had inside the band."""
    tones = np.load(os.path.join(directory, "tones.npy"))
    tone_events = []
    index = 0
    for cycle, kind, a, b in events:
        if kind == "sample":
            a, b = tones[index].real, tones[index].imag
            index += 1
        tone_events.append((cycle, kind, a, b))
    tone_out = np.array([row[2] for row in model.resampler(
        tone_events, meta["rate_nominal"], meta["half"], meta["last_cycle"])])
    inputs = np.array([complex(a, b) for _, kind, a, b in events if kind == "sample"])
    density = np.mean(np.abs(inputs - tones) ** 2) / (1.0 - 2.0 * meta["stop"])
    elementary = prefilter_design.ELEMENTARY_MHZ[meta["bandwidth"]] * 1e6
    white = density * 2.0 * prefilter_design.OCCUPIED_HALF * elementary / ADC_RATE_HZ
    settle = slice(RSMP_ALIAS_SETTLE, None)
    return [10.0 * math.log10(white / in_band_power((values - tone_out)[settle]))
            for values in (got, want)]


def stopband_noise(rng, bandwidth, count, peak_room):
    """Complex white noise over the band that folds onto the occupied band, scaled so that no
    rail exceeds peak_room."""
    elementary = prefilter_design.ELEMENTARY_MHZ[bandwidth] * 1e6
    stop = (1.0 - prefilter_design.OCCUPIED_HALF) * elementary / ADC_RATE_HZ
    spectrum = rng.normal(size=count) + 1j * rng.normal(size=count)
    spectrum[np.abs(np.fft.fftfreq(count)) < stop] = 0.0
    noise = np.fft.ifft(spectrum)
    noise *= RSMP_ALIAS_NOISE_RMS / np.sqrt(np.mean(np.abs(noise) ** 2))
    peak = max(np.abs(noise.real).max(), np.abs(noise.imag).max())
    return noise * min(1.0, peak_room / peak), stop


def gen_rsmp(test, directory, seed):
    rng = np.random.default_rng(seed)
    events = []
    reset_start = 6
    for cycle in range(reset_start):
        events.append((cycle, "reset", 0, 0))
    start = reset_start + 5
    bandwidth = 8
    rate_corr = 0
    loads = []
    spacing = ([4], [1.0])
    count = 16000
    resets = []

    if test.startswith("bw"):
        bandwidth = int(test[2:])
    elif test.startswith("alias"):
        bandwidth = int(test[5:])
        count = 24000
    elif test in ("ppm_up", "ppm_down"):
        bandwidth = 7
        sign = 1 if test == "ppm_up" else -1
        rate_corr = sign * int(round(50e-6 * BANDWIDTH_RATE[bandwidth]))
        count = 52000
    elif test == "ppm8":
        rate_corr = -int(round(50e-6 * BANDWIDTH_RATE[bandwidth]))
        count = 30000
    elif test == "load":
        spacing = ([2, 3, 4, 5, 6], [0.3, 0.1, 0.4, 0.1, 0.1])
        count = 20000
    elif test == "reset":
        bandwidth = 6
        spacing = ([2, 4], [0.2, 0.8])
        count = 12000
    else:
        raise Failure(f"unknown resampler test {test}")

    rate_nominal = BANDWIDTH_RATE[bandwidth]
    _, half = prefilter_design.design(bandwidth)
    cycles = spacing_sequence(rng, count, spacing[0], spacing[1], start)
    signal = rsmp_tones(rng, bandwidth, count)
    extra = {}
    if test.startswith("alias"):
        # two of the tones keep the comparison with the model meaningful, the noise is the test
        signal = rsmp_tones(rng, bandwidth, count, tones=2, amplitude=0.1)
        room = (1 << 13) - 64 - max(np.abs(signal.real).max(), np.abs(signal.imag).max())
        noise, stop = stopband_noise(rng, bandwidth, count, room)
        np.save(os.path.join(directory, "tones.npy"), signal)
        signal = signal + noise
        extra = {"stop": stop}
    samples = list(zip(quantize(signal.real, 14), quantize(signal.imag, 14)))
    if rate_corr:
        events.append((start - 3, "rate", rate_corr, 0))
    if test == "load":
        for index in sorted(rng.choice(np.arange(500, count - 500), size=12, replace=False)):
            ppm = float(rng.uniform(-1000, 1000))
            loads.append((cycles[index] + int(rng.integers(0, 3)), int(round(ppm * 1e-6 * rate_nominal))))
        for cycle, value in loads:
            events.append((cycle, "rate", value, 0))
    if test == "reset":
        for index, length in ((3000, 1), (6000, 4), (9000, 12)):
            resets.extend(range(cycles[index] - length, cycles[index]))
        for cycle in resets:
            events.append((cycle, "reset", 0, 0))
        events.append((cycles[2000], "rate", int(300e-6 * rate_nominal), 0))
    reset_set = set(resets)
    for cycle, (re, im) in zip(cycles, samples):
        events.append((cycle, "sample", int(re), int(im)))
    for cycle in resets:
        if cycle not in set(cycles):
            events.append((cycle, "sample", 1000, -1000))
    last_cycle = cycles[-1] + 30
    header = f"cfg {rate_nominal} {last_cycle}"
    write_stimulus(os.path.join(directory, "stim.txt"), header, events,
                   [" ".join(str(value) for value in half)])
    with open(os.path.join(directory, "meta.json"), "w") as handle:
        json.dump({"unit": "rsmp", "test": test, "bandwidth": bandwidth, "rate_nominal": rate_nominal,
                   "half": half, "last_cycle": last_cycle, "rate_corr": rate_corr,
                   "resets": sorted(reset_set), **extra}, handle)


def check_rsmp(test, directory, meta):
    _, events = read_stimulus_events_rsmp(os.path.join(directory, "stim.txt"))
    rows = read_log(os.path.join(directory, "out.txt"))
    expected = model.resampler(events, meta["rate_nominal"], meta["half"], meta["last_cycle"])
    got_rows = [values for kind, values in rows if kind == "O"]
    figures = {}

    got_cycles = [row[0] for row in got_rows]
    want_cycles = [row[0] for row in expected]
    require(got_cycles == want_cycles, f"output cycles differ: {len(got_cycles)} seen, "
            f"{len(want_cycles)} expected, first difference near "
            f"{first_difference(got_cycles, want_cycles)}")
    got_counts = [row[1] for row in got_rows]
    want_counts = [row[1] for row in expected]
    require(got_counts == want_counts, "output counts differ")
    figures["outputs"] = len(got_rows)

    got = np.array([complex(row[2], row[3]) for row in got_rows])
    want = np.array([row[2] for row in expected])
    # settle past the prefilter's start-up from zeros
    snr = snr_db(want, got)
    error = np.abs(got - want)
    figures["snr_vs_model_db"] = snr
    figures["max_error_lsb"] = float(error.max())
    require(snr >= RSMP_SNR_DB, f"SNR against the model {snr:.1f} dB below {RSMP_SNR_DB}")
    require(error.max() <= RSMP_MAX_ERROR_LSB, f"largest error {error.max():.2f} LSB")

    spacing = np.diff(got_cycles)
    figures["mean_clocks_per_output"] = float(np.mean(spacing)) if len(spacing) else None

    if not meta["resets"] and not any(kind == "rate" and cycle > 20 for cycle, kind, _, _ in events):
        # the closed form k*step must give the same outputs as the recursion
        samples = [complex(a, b) for _, kind, a, b in events if kind == "sample"]
        closed = model.resampler_constant_rate(samples, meta["rate_nominal"] + meta["rate_corr"],
                                               meta["half"])
        shared = min(len(closed), len(want))
        require(shared >= len(want) - 2 and np.allclose(closed[:shared], want[:shared]),
                "the model's closed form and recursion disagree")

    if test.startswith("ppm"):
        step = meta["rate_nominal"] + meta["rate_corr"]
        whole = [(k * step) >> model.RATE_FRAC_W for k in range(len(got))]
        advances = np.diff(whole)
        typical = int(np.median(advances))
        wraps = [index + 1 for index, advance in enumerate(advances)
                 if meta["bandwidth"] == 7 and advance != typical]
        figures["whole_sample_crossings"] = len(wraps)
        if meta["bandwidth"] == 7:
            require(len(wraps) >= 2, "the run did not cross a whole sample twice")
            near = [error[max(0, index - 20):index + 20].max() for index in wraps]
            figures["max_error_near_crossings_lsb"] = float(max(near))
    if test.startswith("alias"):
        design, expected = alias_rejection(directory, meta, events, got, want)
        figures["alias_rejection_db"] = design
        figures["model_alias_rejection_db"] = expected
        require(expected >= RSMP_ALIAS_REJECTION_DB,
                f"the model rejects folded noise by {expected:.1f} dB, below {RSMP_ALIAS_REJECTION_DB}")
        require(abs(design - expected) <= RSMP_ALIAS_MODEL_DB,
                f"folded noise rejection {design:.1f} dB against the model's {expected:.1f} dB")
    if test == "load":
        figures["loads"] = sum(1 for event in events if event[1] == "rate")
    if test == "reset":
        figures["resets"] = 3
    return figures


def read_stimulus_events_rsmp(path):
    names = {0: "sample", 1: "rate", 2: "reset"}
    events = []
    with open(path) as handle:
        header = handle.readline().split()
        handle.readline()
        for line in handle:
            fields = line.split()
            require(len(fields) == 4, f"bad stimulus line {line.strip()}")
            cycle, kind, a, b = (int(value) for value in fields)
            events.append((cycle, names[kind], a, b))
    return header, events


def dc_step_outputs(level, count):
    """One rail's outputs for a constant input from an empty estimate, at NCO phase 0.

    Independent integer form of the frontend document: the estimate is the integrator over 2^16
    rounded half up, the integrator takes the difference times 2^(16 - k) for a time constant of
    2^k, with k from 10 stepping up by one every 4,096 samples to 16, and the complex multiply by
    the cosine 32,767 rounds half up to 14 bits.
    """
    final_shift = 16
    integrator = 0
    outputs = np.empty(count, dtype=np.int64)
    for index in range(count):
        shift = min(final_shift, 10 + (index >> 12))
        estimate = (integrator + (1 << (final_shift - 1))) >> final_shift
        difference = level - estimate
        integrator += difference << (final_shift - shift)
        outputs[index] = (difference * COSINE_ZERO + (1 << (OUTPUT_SHIFT - 1))) >> OUTPUT_SHIFT
    return outputs


def snr_db(reference, measured):
    noise = np.sum(np.abs(measured - reference) ** 2)
    power = np.sum(np.abs(reference) ** 2)
    return float("inf") if noise == 0 else 10 * math.log10(power / noise)


def first_difference(got, want):
    for index, (a, b) in enumerate(zip(got, want)):
        if a != b:
            return f"index {index}: {a} against {b}"
    return f"index {min(len(got), len(want))}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["gen", "check"])
    parser.add_argument("test", help="cond_TEST or rsmp_TEST")
    parser.add_argument("directory")
    parser.add_argument("--adc-w", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    unit, _, test = args.test.partition("_")
    os.makedirs(args.directory, exist_ok=True)
    try:
        if args.action == "gen":
            if unit == "cond":
                gen_cond(test, args.directory, args.adc_w, args.seed)
            elif unit == "rsmp":
                gen_rsmp(test, args.directory, args.seed)
            else:
                raise Failure(f"unknown unit {unit}")
            return 0
        meta_path = os.path.join(args.directory, "meta.json")
        require(os.path.exists(meta_path), "no meta.json, run gen first")
        with open(meta_path) as handle:
            meta = json.load(handle)
        figures = check_cond(test, args.directory, meta) if unit == "cond" else check_rsmp(
            test, args.directory, meta)
    except Failure as failure:
        print(f"FAIL {args.test} ({args.directory}): {failure}")
        return 1
    text = ", ".join(f"{key} {value:.3g}" if isinstance(value, float) else f"{key} {value}"
                     for key, value in figures.items())
    print(f"PASS {args.test} ({args.directory}): {text}")
    with open(os.path.join(args.directory, "result.txt"), "w") as handle:
        handle.write(f"PASS {args.test}: {text}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
