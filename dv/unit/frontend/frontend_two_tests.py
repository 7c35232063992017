#!/usr/bin/env python3
"""Stimulus and checks of the front-end unit tests in the two-branch build.

gen TEST DIR writes DIR/stim.txt for the two-branch testbench and DIR/stim_one.txt, branch 0's
part alone, for the one-branch testbench. check TEST DIR compares each branch's log in
DIR/out.txt with the unit model run on that branch's input alone, and branch 0's log with
DIR/out_one.txt of the one-branch build, line for line.
"""

import argparse
import json
import os
import sys

import numpy as np

import frontend_model as model
import frontend_tests as single
import prefilter_design
from frontend_tests import Failure, require

# Per-branch events of branch b carry kind + b * BRANCH_STEP in the stimulus
BRANCH_STEP = 16
COND_CODES = dict(single.COND_KINDS, enable=8)
RSMP_CODES = {"sample": 0, "rate": 1, "reset": 2, "enable": 3}
PER_BRANCH = {"adc", "analog", "restore", "sample"}

# The branches are 12 dB apart
LEVEL_STEP_DB = 12.0
WORDS_PER_DB = 16
# A settled loop reads its target level within 1 dB, in 1/256 octave
LEVEL_TARGET_TOLERANCE = 85
RSMP_AMPLITUDES = (0.14, 0.035)
# clocks from a load of the prefilter's line to the first output computed from it
PREFILTER_DELAY = 5


def write_events(path, header, events, codes, extra_lines=(), branches=(0, 1)):
    """events: (cycle, kind, a, b, branch), branch None for shared events."""
    kept = [event for event in events if event[4] is None or event[4] in branches]
    kept.sort(key=lambda event: (event[0], codes[event[1]], event[4] or 0))
    with open(path, "w") as handle:
        handle.write(header + "\n")
        for line in extra_lines:
            handle.write(line + "\n")
        for cycle, kind, a, b, branch in kept:
            code = codes[kind] + (branch or 0) * BRANCH_STEP
            handle.write(f"{cycle} {code} {a} {b}\n")


def branch_view(events, branch):
    """The single-branch event list (cycle, kind, a, b) that one branch sees."""
    return sorted([(cycle, kind, a, b) for cycle, kind, a, b, owner in events
                   if owner is None or owner == branch], key=lambda event: event[0])


def read_two_log(path):
    """Rows of a two-branch log keyed by branch: outputs, gains and levels."""
    rows = single.read_log(path)
    logs = {branch: {"outputs": [], "gains": [], "levels": []} for branch in (0, 1)}
    drops = []
    for kind, values in rows:
        if kind == "O":
            logs[0]["outputs"].append(values)
        elif kind == "P":
            logs[values[0]]["outputs"].append(values[1:])
        elif kind == "G":
            logs[0]["gains"].append(tuple(values))
        elif kind == "H":
            logs[values[0]]["gains"].append(tuple(values[1:]))
        elif kind == "L":
            logs[values[0]]["levels"].append(tuple(values[1:]))
        elif kind == "D":
            drops.append(values[0])
    return logs, drops


def same_lines(path_two, path_one, kinds):
    """Branch 0's lines of the two-branch log against the one-branch log, line for line."""
    def lines(path, branch_kinds):
        require(os.path.exists(path), f"no simulation log {path}")
        kept = []
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if fields and fields[0] in branch_kinds:
                    kept.append(line.strip())
                elif fields and fields[0] == "L" and fields[1] == "0":
                    kept.append(line.strip())
        return kept

    two = lines(path_two, kinds)
    one = lines(path_one, kinds)
    require(len(one) > 0, "the one-branch log is empty")
    require(two == one, f"branch 0 differs from the one-branch build: {len(two)} against "
            f"{len(one)} lines, first difference near {single.first_difference(two, one)}")
    return len(one)


def level_changes(levels):
    """The level changes the testbench logs, from the model's (cycle, level) per update."""
    changes = []
    shown = 0
    for cycle, level in levels:
        if level != shown:
            changes.append((cycle, level))
            shown = level
    return changes


# Input conditioning


def gen_cond(test, directory, adc_w, seed):
    rng = np.random.default_rng([seed, sum(test.encode())])
    full = 1 << (adc_w - 1)
    cfg = single.cond_config()
    cfg.update(dc_enable=1, iq_enable=1, agc_enable=1)
    events = []
    for cycle in range(6):
        events.append((cycle, "reset", 0, 0, None))
    start = 9
    meta = {"unit": "cond", "test": test, "adc_w": adc_w, "cfg": cfg}

    if test == "dual":
        # unrelated noise on the two branches, branch 1 always 12 dB below branch 0
        cfg["nco_offset"] = single.to_signed(int(rng.integers(-(1 << 20), 1 << 20)), 24)
        powers = ((-10.0, -30.0), (-10.0 - LEVEL_STEP_DB, -30.0 - LEVEL_STEP_DB))
        count = 12000
        cycles = [start + 4 * index for index in range(2 * count)]
        segments = {}
        for branch in (0, 1):
            branch_rng = np.random.default_rng([seed, branch, 7])
            levels = single.analog_levels(branch_rng, [(count, power) for power in powers[branch]],
                                          "noise")
            for cycle, (a, b) in zip(cycles, levels):
                events.append((cycle, "analog", a, b, branch))
            segments[branch] = [
                {"cycle": cycles[number * count], "end": cycles[(number + 1) * count - 1],
                 "ideal": single.ideal_gain(power, cfg["agc_target"], adc_w, 1.0)}
                for number, power in enumerate(powers[branch])]
        # pairs one clock after a sample, dropped together
        for index in sorted(rng.choice(np.arange(100, 2 * count - 100), size=60, replace=False)):
            for branch in (0, 1):
                events.append((cycles[index] + 1, "analog", 1000 * (branch + 1), -700, branch))
        for index, word in ((3000, 12345), (15000, -54321)):
            events.append((cycles[index] + 2, "nco", word, 0, None))
        # one restore with a different word per branch
        restore_cycle = cycles[3000] + 3
        events.append((restore_cycle, "restore", 380, 0, 0))
        events.append((restore_cycle, "restore", 700, 0, 1))
        meta["segments"] = segments
        meta["restore_cycle"] = restore_cycle
        last_cycle = cycles[-1] + 20
    elif test == "enable":
        # branch 1 off from reset, enabled in a clock with a sample, disabled, then enabled
        # between samples; its ADC codes keep coming and must be ignored while it is off
        count = 18000
        cycles = [start + 4 * index for index in range(count)]
        levels = single.analog_levels(np.random.default_rng([seed, 0, 7]), [(count, -20.0)],
                                      "noise")
        for cycle, (a, b) in zip(cycles, levels):
            events.append((cycle, "analog", a, b, 0))
        codes = rng.standard_normal((count, 2)) * 0.05 * full + np.array([0.03, -0.02]) * full
        codes = np.clip(np.round(codes), -full + 1, full - 1).astype(int)
        for cycle, (a, b) in zip(cycles, codes):
            events.append((cycle, "adc", int(a), int(b), 1))
        changes = [(0, 1), (cycles[5000], 3), (cycles[11000] + 2, 1), (cycles[14000] + 2, 3)]
        for cycle, mask in changes:
            events.append((cycle, "enable", mask, 0, None))
        meta["enables"] = changes
        last_cycle = cycles[-1] + 20
    else:
        raise Failure(f"unknown two-branch input conditioning test {test}")

    meta["last_cycle"] = last_cycle
    table = " ".join(str(value) for value in model.tuner_table())
    header = single.cond_header(cfg, last_cycle)
    write_events(os.path.join(directory, "stim.txt"), header, events, COND_CODES, [table])
    one = [event for event in events if event[1] != "enable"]
    write_events(os.path.join(directory, "stim_one.txt"), header, one, COND_CODES, [table],
                 branches=(0,))
    with open(os.path.join(directory, "events.json"), "w") as handle:
        json.dump(events, handle)
    with open(os.path.join(directory, "meta.json"), "w") as handle:
        json.dump(meta, handle)


def cond_model(events, cfg, adc_w, last_cycle):
    """Model outputs, drops, gain changes and level changes of one branch's events."""
    levels = []
    adc_events, gains = model.agc_loop(events, cfg, adc_w, last_cycle, cfg["tuner_delay"],
                                       cfg["tuner_start"], 1.0, levels)
    path = [event for event in events if event[1] in ("nco", "reset")] + adc_events
    path.sort(key=lambda event: event[0])
    drops, outputs = model.input_cond(path, cfg, adc_w, last_cycle)
    return drops, outputs, gains, level_changes(levels)


def compare_outputs(got, want, label, figures, tolerance=single.RESET_VALUE_TOLERANCE_LSB):
    got_cycles = [row[0] for row in got]
    want_cycles = [row[0] for row in want]
    require(got_cycles == want_cycles, f"{label}: output cycles differ, {len(got_cycles)} seen, "
            f"{len(want_cycles)} expected, first difference near "
            f"{single.first_difference(got_cycles, want_cycles)}")
    require(len(got) > 0, f"{label}: no outputs")
    error = np.abs(np.array([complex(row[1], row[2]) for row in got])
                   - np.array([row[1] for row in want]))
    figures[f"{label}_outputs"] = len(got)
    figures[f"{label}_max_error_lsb"] = float(error.max())
    require(error.max() <= tolerance, f"{label}: output error {error.max():.2f} LSB")


def series_between(changes, last_cycle, first, end):
    return single.word_series(changes, last_cycle)[first:end + 1]


def check_cond(test, directory, meta):
    with open(os.path.join(directory, "events.json")) as handle:
        events = [tuple(event) for event in json.load(handle)]
    cfg = meta["cfg"]
    adc_w = meta["adc_w"]
    last_cycle = meta["last_cycle"]
    logs, got_drops = read_two_log(os.path.join(directory, "out.txt"))
    figures = {}

    # Branch 0 in the two-branch build is the one-branch build, line for line
    figures["lines_equal_to_one_branch_build"] = same_lines(
        os.path.join(directory, "out.txt"), os.path.join(directory, "out_one.txt"),
        ("O", "D", "G", "S"))

    if test == "dual":
        for branch in (0, 1):
            view = branch_view(events, branch)
            drops, want, gains, levels = cond_model(view, cfg, adc_w, last_cycle)
            label = f"b{branch}"
            require(got_drops == drops, f"{label}: drop pulses differ, {len(got_drops)} seen, "
                    f"{len(drops)} expected")
            compare_outputs(logs[branch]["outputs"], want, label, figures)
            got_gains = logs[branch]["gains"]
            require(got_gains == gains, f"{label}: gain words differ from the model, first "
                    f"difference near {single.first_difference(got_gains, gains)}")
            require(logs[branch]["levels"] == levels, f"{label}: levels differ from the model, "
                    f"first difference near "
                    f"{single.first_difference(logs[branch]['levels'], levels)}")
            figures[f"{label}_gain_changes"] = len(got_gains)
            series = single.word_series(got_gains, last_cycle)
            for number, segment in enumerate(meta["segments"][str(branch)]):
                begin, end, ideal = segment["cycle"], segment["end"], segment["ideal"]
                if number == 0:
                    # the restore restarts branch 0's and branch 1's loop from their own words
                    begin = meta["restore_cycle"] + 1
                settle = single.settle_samples(series, begin, end, ideal)
                require(settle is not None, f"{label} segment {number}: the word never settles "
                        f"near {ideal:.1f}")
                require(settle <= single.AGC_SETTLE_LIMIT_SAMPLES, f"{label} segment {number}: "
                        f"settled after {settle:.0f} samples")
                tail = series[end - 4 * 4000:end + 1]
                error = float(np.mean(tail)) - ideal
                figures[f"{label}_settle{number}_samples"] = settle
                figures[f"{label}_word{number}"] = int(series[end])
                figures[f"{label}_steady{number}_error_words"] = error
                require(abs(error) <= single.AGC_STEADY_ERROR_WORDS,
                        f"{label} segment {number}: steady-state error {error:.1f} words")
            target = model.agc_log2(cfg["agc_target"])
            last_level = levels[-1][1]
            figures[f"{label}_last_level"] = last_level
            require(abs(last_level - target) <= LEVEL_TARGET_TOLERANCE,
                    f"{label}: settled level {last_level} against the target's {target}")
        spread = [figures[f"b1_word{number}"] - figures[f"b0_word{number}"] for number in (0, 1)]
        figures["word_spread"] = "/".join(str(value) for value in spread)
        figures["drops"] = len(got_drops)
        require(len(got_drops) >= 50, "too few dropped pairs")
    elif test == "enable":
        view = branch_view(events, 0)
        drops, want, gains, levels = cond_model(view, cfg, adc_w, last_cycle)
        require(got_drops == drops, "drop pulses differ")
        compare_outputs(logs[0]["outputs"], want, "b0", figures)
        require(logs[0]["gains"] == gains, "b0: gain words differ from the model")
        require(logs[0]["levels"] == levels, "b0: levels differ from the model")
        check_enable(events, cfg, adc_w, last_cycle, meta["enables"], logs[1], figures)
    return figures


def check_enable(events, cfg, adc_w, last_cycle, enables, log, figures):
    """Branch 1 restarts from the reset state at each enable and shows zeros while it is off."""
    got = log["outputs"]
    got_series = single.word_series(log["gains"], last_cycle)
    got_levels = single.word_series(log["levels"], last_cycle)
    adc = [event for event in branch_view(events, 1) if event[1] == "adc"]
    stretches = []
    for index, (cycle, mask) in enumerate(enables):
        end = enables[index + 1][0] if index + 1 < len(enables) else last_cycle + 1
        stretches.append((cycle, end, bool(mask & 2)))
    taken_outputs = set()
    for number, (begin, end, on) in enumerate(stretches):
        if not on:
            # the word and the level hold while the branch is off
            held = got_series[begin:end + 1]
            require(len(set(held.tolist())) == 1, f"off stretch {number}: the word moved")
            require(len(set(got_levels[begin:end + 1].tolist())) == 1,
                    f"off stretch {number}: the level moved")
            if begin == 0:
                require(set(held.tolist()) == {0}, "a branch never enabled shows a word other than 0")
            continue
        view = [(cycle, "reset", 0, 0) for cycle in range(begin)]
        view += [event for event in adc if begin <= event[0] < end]
        view += [(cycle, kind, a, b) for cycle, kind, a, b, owner in events
                 if owner is None and kind == "agc"]
        view.sort(key=lambda event: event[0])
        _, want, gains, levels = cond_model(view, cfg, adc_w, last_cycle)
        want = [row for row in want if row[0] < end + model.COND_LATENCY]
        first, last = begin + model.COND_LATENCY, end + model.COND_LATENCY
        window = [row for row in got if first <= row[0] < last and row[0] in
                  {want_row[0] for want_row in want}]
        compare_outputs(window, want, f"b1_on{number}", figures)
        taken_outputs.update(row[0] for row in window)
        model_series = single.word_series(gains, last_cycle)
        span = slice(begin + 1, end + 1)
        require(np.array_equal(got_series[span], model_series[span]),
                f"on stretch {number}: the word differs from a loop started at {begin}")
        model_levels = single.word_series(levels, last_cycle)
        require(np.array_equal(got_levels[span], model_levels[span]),
                f"on stretch {number}: the level differs from a loop started at {begin}")
        figures[f"b1_on{number}_gain_changes"] = len(set(model_series[span].tolist()))
    # every output of a sample the branch did not take is zero
    untaken = [row for row in got if row[0] not in taken_outputs]
    require(len(untaken) > 1000, "too few outputs while branch 1 is off")
    require(all(row[1] == 0 and row[2] == 0 for row in untaken),
            "an output of a sample branch 1 did not take is not zero")
    figures["b1_zero_outputs"] = len(untaken)


def gen_alone(unit, test, directory, adc_w, seed):
    """A one-branch test's stimulus on branch 1 with branch 0 off and fed other samples.

    The one-branch stimulus of the same test goes to stim_one.txt as it is."""
    probe = os.path.join(directory, "one")
    os.makedirs(probe, exist_ok=True)
    if unit == "cond":
        single.gen_cond(test, probe, adc_w, seed)
        codes = COND_CODES
        header, events = single.read_stimulus_events(os.path.join(probe, "stim.txt"),
                                                     single.COND_KINDS)
    else:
        single.gen_rsmp(test, probe, seed)
        codes = RSMP_CODES
        header, events = single.read_stimulus_events_rsmp(os.path.join(probe, "stim.txt"))
    with open(os.path.join(probe, "stim.txt")) as handle:
        lines = handle.read().splitlines()
    header, extra = lines[0], lines[1:2]
    rng = np.random.default_rng([seed, 5])
    full = (1 << (adc_w - 1)) - 1 if unit == "cond" else (1 << 13) - 1
    moved = [(0, "enable", 2, 0, None)]
    for cycle, kind, a, b in events:
        if kind in PER_BRANCH:
            moved.append((cycle, kind, a, b, 1))
            other = "adc" if unit == "cond" else "sample"
            moved.append((cycle, other, int(rng.integers(-full, full)),
                          int(rng.integers(-full, full)), 0))
        else:
            moved.append((cycle, kind, a, b, None))
    write_events(os.path.join(directory, "stim.txt"), header, moved, codes, extra)
    os.replace(os.path.join(probe, "stim.txt"), os.path.join(directory, "stim_one.txt"))
    with open(os.path.join(directory, "meta.json"), "w") as handle:
        json.dump({"unit": unit, "test": "alone_" + test}, handle)


def check_alone(unit, directory):
    """Branch 1 alone gives the one-branch build's log, and branch 0 shows zeros and word 0."""
    def lines(path):
        require(os.path.exists(path), f"no simulation log {path}")
        with open(path) as handle:
            return [line.split() for line in handle if line.strip()]

    two = lines(os.path.join(directory, "out.txt"))
    one = lines(os.path.join(directory, "out_one.txt"))
    require(two and two[-1][0] == "E" and one and one[-1][0] == "E", "a log is cut off")
    mapped = []
    zeros = 0
    for fields in two:
        if fields[0] == "P" and fields[1] == "1":
            mapped.append(["O"] + fields[2:])
        elif fields[0] == "H" and fields[1] == "1":
            mapped.append(["G"] + fields[2:])
        elif fields[0] == "L" and fields[1] == "1":
            mapped.append(["L", "0"] + fields[2:])
        elif fields[0] in ("D", "E"):
            mapped.append(fields)
        elif fields[0] == "O":
            require(all(value == "0" for value in fields[-2:]), "branch 0 is off and not zero")
            zeros += 1
        elif fields[0] in ("G", "L"):
            raise Failure(f"branch 0 is off and its word or level moved: {' '.join(fields)}")
    wanted = [fields for fields in one if fields[0] in ("O", "G", "L", "D", "E")]
    require(mapped == wanted, f"branch 1 alone differs from the one-branch build: {len(mapped)} "
            f"against {len(wanted)} lines, first difference near "
            f"{single.first_difference(mapped, wanted)}")
    return {"lines_equal_to_one_branch_build": len(wanted), "branch0_zero_outputs": zeros}


# Resampler


def gen_rsmp(test, directory, seed):
    rng = np.random.default_rng([seed, sum(test.encode())])
    events = []
    for cycle in range(6):
        events.append((cycle, "reset", 0, 0, None))
    start = 11
    bandwidth = 7
    rate_nominal = single.BANDWIDTH_RATE[bandwidth]
    _, half = prefilter_design.design(bandwidth)
    meta = {"unit": "rsmp", "test": test, "bandwidth": bandwidth, "rate_nominal": rate_nominal,
            "half": half}
    if test == "dual":
        count = 30000
        cycles = single.spacing_sequence(rng, count, [2, 3, 4, 5, 6], [0.2, 0.1, 0.5, 0.1, 0.1],
                                         start)
        events.append((start - 3, "rate", int(round(50e-6 * rate_nominal)), 0, None))
        events.append((cycles[15000] + 1, "rate", -int(round(50e-6 * rate_nominal)), 0, None))
    elif test == "enable":
        count = 14000
        cycles = [start + 4 * index for index in range(count)]
        changes = [(0, 1), (cycles[3000], 3), (cycles[7000] + 1, 1), (cycles[9000] + 2, 3)]
        for cycle, mask in changes:
            events.append((cycle, "enable", mask, 0, None))
        meta["enables"] = changes
    else:
        raise Failure(f"unknown two-branch resampler test {test}")
    for branch in (0, 1):
        branch_rng = np.random.default_rng([seed, branch, 11])
        signal = single.rsmp_tones(branch_rng, bandwidth, count, amplitude=RSMP_AMPLITUDES[branch])
        samples = zip(single.quantize(signal.real, 14), single.quantize(signal.imag, 14))
        for cycle, (re, im) in zip(cycles, samples):
            events.append((cycle, "sample", int(re), int(im), branch))
    last_cycle = cycles[-1] + 30
    meta["last_cycle"] = last_cycle
    header = f"cfg {rate_nominal} {last_cycle}"
    coefficients = [" ".join(str(value) for value in half)]
    write_events(os.path.join(directory, "stim.txt"), header, events, RSMP_CODES, coefficients)
    one = [event for event in events if event[1] != "enable"]
    write_events(os.path.join(directory, "stim_one.txt"), header, one, RSMP_CODES, coefficients,
                 branches=(0,))
    with open(os.path.join(directory, "events.json"), "w") as handle:
        json.dump(events, handle)
    with open(os.path.join(directory, "meta.json"), "w") as handle:
        json.dump(meta, handle)


def mask_at(enables, cycle):
    mask = 3
    for change, value in enables:
        if change <= cycle:
            mask = value
    return mask


def check_rsmp(test, directory, meta):
    with open(os.path.join(directory, "events.json")) as handle:
        events = [tuple(event) for event in json.load(handle)]
    logs, _ = read_two_log(os.path.join(directory, "out.txt"))
    figures = {}
    figures["lines_equal_to_one_branch_build"] = same_lines(
        os.path.join(directory, "out.txt"), os.path.join(directory, "out_one.txt"), ("O",))
    enables = meta.get("enables", [])
    counts = None
    for branch in (0, 1):
        view = branch_view(events, branch)
        gaps = []
        if branch == 1 and enables:
            # the model's branch 1 is zero wherever the branch is off
            zeroed = []
            for cycle, kind, a, b in view:
                if kind == "sample" and not mask_at(enables, cycle) & 2:
                    a, b = 0, 0
                zeroed.append((cycle, kind, a, b))
            view = zeroed
            # a branch that was on and is off holds its window and sends zeros
            ever_on = False
            for index, (cycle, mask) in enumerate(enables):
                end = enables[index + 1][0] if index + 1 < len(enables) else meta["last_cycle"]
                if mask & 2:
                    ever_on = True
                elif ever_on:
                    gaps.append((cycle, end))
        want = model.resampler(view, meta["rate_nominal"], meta["half"], meta["last_cycle"])
        got = logs[branch]["outputs"]
        label = f"b{branch}"
        require([row[0] for row in got] == [row[0] for row in want],
                f"{label}: output cycles differ from the model")
        require([row[1] for row in got] == [row[1] for row in want],
                f"{label}: output counts differ from the model")
        if counts is not None:
            require(counts == [row[1] for row in got], "the branches' counts differ")
        counts = [row[1] for row in got]
        # outputs of samples taken while the branch was off are not defined
        # outputs leaving while the Farrow window is off are zeros, and those of windows from
        # before the start are not defined
        skipped = {row[0] for row in want for begin, end in gaps
                   if begin + PREFILTER_DELAY <= row[0] < end + model.RSMP_OUTPUT_LATENCY}
        pairs = [(g, w) for g, w in zip(got, want) if g[0] not in skipped]
        got_values = np.array([complex(g[2], g[3]) for g, _ in pairs])
        want_values = np.array([w[2] for _, w in pairs])
        error = np.abs(got_values - want_values)
        snr = single.snr_db(want_values, got_values)
        figures[f"{label}_outputs"] = len(pairs)
        figures[f"{label}_snr_vs_model_db"] = snr
        figures[f"{label}_max_error_lsb"] = float(error.max())
        require(snr >= single.RSMP_SNR_DB, f"{label}: SNR against the model {snr:.1f} dB")
        require(error.max() <= single.RSMP_MAX_ERROR_LSB,
                f"{label}: largest error {error.max():.2f} LSB")
        if skipped:
            figures[f"{label}_outputs_not_compared"] = len(skipped)
            quiet = [row for row in got for begin, end in gaps
                     if begin + PREFILTER_DELAY <= row[0] < end + PREFILTER_DELAY]
            require(len(quiet) > 100, f"{label}: too few outputs while the branch is off")
            require(all(row[2] == 0 and row[3] == 0 for row in quiet),
                    f"{label}: an output while the branch is off is not zero")
            figures[f"{label}_zero_outputs"] = len(quiet)
    return figures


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
            if test.startswith("alone_"):
                gen_alone(unit, test[len("alone_"):], args.directory, args.adc_w, args.seed)
            elif unit == "cond":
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
        if test.startswith("alone_"):
            figures = check_alone(unit, args.directory)
        elif unit == "cond":
            figures = check_cond(test, args.directory, meta)
        else:
            figures = check_rsmp(test, args.directory, meta)
    except Failure as failure:
        print(f"FAIL two-branch {args.test} ({args.directory}): {failure}")
        return 1
    text = ", ".join(f"{key} {value:.3g}" if isinstance(value, float) else f"{key} {value}"
                     for key, value in figures.items())
    print(f"PASS two-branch {args.test} ({args.directory}): {text}")
    with open(os.path.join(args.directory, "result.txt"), "w") as handle:
        handle.write(f"PASS two-branch {args.test}: {text}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
