#!/usr/bin/env python3
"""Write the acquisition test cases: a sample file and a plusarg file per case."""

import argparse
import concurrent.futures
import os

import numpy as np

import acq_model as model

MODE_THRESHOLD = 32768
GUARD_THRESHOLD = 32768
SNR_DB = 15.0
CFO_TOLERANCE = 0.02
BUDGET_SYMBOLS = 10
TIMING_TOLERANCE = 3
TWO_PATH_DELAY = 4
WARM_DRIFT_CFO = 0.1
# warm gate rule of the tracking unit: drift reach, the peak's noise, the gate's end before the
# next window, and fine timing's leakage (first path read early and last path late by that much)
WARM_DRIFT_REACH = 3
WARM_PEAK_NOISE = 1
WARM_LATE_MARGIN = 32
FT_LEAKAGE = 2
# a passing case's noise-free peak lies this far inside its gate
WARM_CLEAR = 4
# place of the first path in the window in force before sleep
WARM_PLACE = 8
# fine timing reads delays from -N/24 and the tracking unit loads the window Ng/8 early, so a
# coarse start later than the first path by more than N/24 + Ng/8 - FINE_MARGIN hides that path
FINE_MARGIN = 3
# resampler ratio in millionths: 8 MHz channel at -50 ppm (the fastest output) and 5 MHz nominal
RATIO_8MHZ_FAST = 1749913
RATIO_5MHZ = 2800000
# static channel of the rural profile that the top-level rural search tests use: delay in
# microseconds and complex gain, about -33 to +7.5 dB across the band
RURAL_STATIC_US = ((0.0, -0.374 - 0.163j), (0.1, 0.752 + 0.034j), (0.2, -0.419 + 0.169j),
                   (0.3, 0.041 - 0.213j), (0.4, 0.030 + 0.083j), (0.5, 0.092 - 0.011j))
# cold target conditions, and the near offset of the high-SNR cases
RURAL_OFFSET = 20.3
RURAL_PPM = 50.0
RURAL_NEAR_OFFSET = 3.0
# a rural stream runs on past the budget, so a late result still shows its time
RURAL_LATE_SYMBOLS = 4
# seeds per condition: the 2K GI 1/32 static channel, every other mode and guard on it, and
# draws of the random rural profile per mode, guard and SNR
RURAL_SEEDS = 32
RURAL_MODE_SEEDS = 4
RURAL_RANDOM_SEEDS = 2
RURAL_RANDOM_SNR_DB = (15.0, 25.0, 40.0)
RURAL_SHARE_STEP = 4  # seed step of the share of the rural set that make test runs
# more seeds of the 2K GI 1/32 static channel at 40 dB, indexed on from RURAL_SEEDS, and those of
# them in the share
RURAL_EXTRA_SEEDS = 96
RURAL_SHARE_EXTRA = ("rural_static40_2k_1_32_84",)
# rural cases of the default set: the 2K GI 1/32 static channel at both SNRs, 4K and 8K on it,
# and two GI 1/8 cases. Next to cases the unit met when the set was written, it holds one of
# each miss it showed then: a guard read one step long, an early start, a late result, a wrong
# mode.
RURAL_DEFAULT_2K = ("rural_static15_2k_1_32_00", "rural_static15_2k_1_32_04",
                    "rural_static15_2k_1_32_08", "rural_static40_2k_1_32_00",
                    "rural_static40_2k_1_32_20", "rural_static40_2k_1_32_22",
                    "rural_static40_2k_1_8_1")
RURAL_DEFAULT_8K = ("rural_static40_4k_1_32_0", "rural_static15_8k_1_32_0",
                    "rural_static40_8k_1_4_2", "rural_random15_8k_1_8_0")

# strong-echo set: the echo's amplitude against the main path and its delay as a share of the
# guard, SNR, offset bound in carriers and clock bound in ppm, drawn per seed; seeds per mode at
# each guard, and the share that make test runs
ECHO_GAIN = (0.8, 1.0)
ECHO_SHARE = (0.80, 0.95)
ECHO_SNR_DB = (15.0, 25.0)
ECHO_OFFSET = 3.0
ECHO_PPM = 20.0
ECHO_GUARDS = ("1/32", "1/16", "1/8")
ECHO_SEEDS = {"2K": 48, "4K": 16, "8K": 16}
# the share: the first two streams of every mode and guard but 8K, the first of 8K, and one or
# two of each miss that the unit showed when the set was written (a wrong guard, a late result,
# no result, a start too early)
ECHO_SHARE_CASES = (
    "echo_strong_2k_1_32_00", "echo_strong_2k_1_32_01", "echo_strong_2k_1_16_00",
    "echo_strong_2k_1_16_01", "echo_strong_2k_1_16_13", "echo_strong_2k_1_16_24",
    "echo_strong_2k_1_16_47", "echo_strong_2k_1_8_00", "echo_strong_2k_1_8_01",
    "echo_strong_2k_1_8_17", "echo_strong_2k_1_8_22", "echo_strong_2k_1_8_23",
    "echo_strong_4k_1_32_00", "echo_strong_4k_1_32_01", "echo_strong_4k_1_16_00",
    "echo_strong_4k_1_16_01", "echo_strong_4k_1_8_00", "echo_strong_4k_1_8_03",
    "echo_strong_8k_1_32_00", "echo_strong_8k_1_16_00", "echo_strong_8k_1_16_03",
    "echo_strong_8k_1_16_11", "echo_strong_8k_1_8_00", "echo_strong_8k_1_8_03")


def write_case(directory, name, re, im, args, lanes=None):
    """One case: re and im of one branch, or lanes as [(re, im), ...] for two branches."""
    path = os.path.join(directory, name)
    if lanes:
        np.savetxt(path + ".smp", np.column_stack([rail for lane in lanes for rail in lane]),
                   fmt="%d")
        re = lanes[0][0]
        args = dict(args, lanes=len(lanes))
    else:
        np.savetxt(path + ".smp", np.column_stack([re, im]), fmt="%d")
    args = dict(args, samples=path + ".smp", name=name, count=len(re))
    with open(path + ".args", "w") as handle:
        handle.write(" ".join(f"+{key}={value}" for key, value in args.items()) + "\n")


def base_args(seed):
    return {
        "mode_auto": 1, "mode": 0, "guard_auto": 1, "guard": 0,
        "thr_mode": MODE_THRESHOLD, "thr_guard": GUARD_THRESHOLD, "timeout": 0,
        "action": 0, "start_at": 2, "predicted": 0, "expect": 0, "exp_mode": 0, "exp_guard": 0,
        "true_start": 0, "symbol": 1, "tol_time": 0, "tol_early": 0, "cfo": 0, "tol_cfo": 0,
        "budget": 0,
        "fail_at": 0, "reset_at": -1, "abort_at": -1, "restart_at": -1, "ratio": RATIO_8MHZ_FAST,
        "gate_first": 0, "gate_last": 0, "tick_quality": 0,
        "seed": seed, "count0": 0,
    }


def cold_case(directory, name, seed, mode, guard, paths, count0=None, extra=None, cfo=None):
    rng = np.random.default_rng(seed + 1000)
    if cfo is None:
        cfo = float(rng.uniform(-0.45, 0.45))
    size, guard_length, symbol = model.geometry(mode, guard)
    symbols = BUDGET_SYMBOLS + 2 + (extra or {}).get("late_symbols", 0)
    ppm = (extra or {}).get("ppm", 0.0)
    re, im, first = model.ofdm_stream(seed, mode, guard, symbols, cfo, SNR_DB, paths, ppm=ppm)
    if count0 is None:
        count0 = int(rng.integers(0, model.COUNT_MOD))
    args = base_args(seed)
    delay = max(delay for delay, _ in paths)
    args.update(
        count0=count0, exp_mode=model.MODE_CODE[mode], exp_guard=model.GUARD_CODE[guard],
        true_start=(count0 + first) % model.COUNT_MOD, symbol=symbol,
        tol_time=TIMING_TOLERANCE + delay, tol_early=TIMING_TOLERANCE + delay,
        cfo=int(round(cfo * model.PHASE_SCALE)),
        tol_cfo=int(round(CFO_TOLERANCE * model.PHASE_SCALE)), budget=BUDGET_SYMBOLS * symbol)
    if ppm:
        # the symbols drift against the nominal grid the testbench extends the start on
        drift = int(np.ceil((symbols + 1) * symbol * abs(ppm) * 1e-6))
        args.update(tol_time=args["tol_time"] + drift, tol_early=args["tol_early"] + drift)
    if extra:
        args.update({key: value for key, value in extra.items()
                     if key not in ("late_symbols", "ppm")})
    write_case(directory, name, re, im, args)


def lost_case(directory, name, seed, mode, guard, paths, keep, timeout, max_fft=8192):
    """A signal that turns into noise after `keep` samples, so the attempt ends in its timeout."""
    size, guard_length, symbol = model.geometry(mode, guard)
    re, im, _ = model.ofdm_stream(seed, mode, guard, keep // symbol + 2, 0.1, SNR_DB, paths)
    length = (timeout + 1) * (max_fft + max_fft // 4)
    noise_re, noise_im = model.noise_stream(seed, length)
    re = np.concatenate([re[:keep], noise_re[keep:]])
    im = np.concatenate([im[:keep], noise_im[keep:]])
    args = base_args(seed)
    args.update(expect=1, timeout=timeout, count0=int(np.random.default_rng(seed).integers(
        0, model.COUNT_MOD)))
    write_case(directory, name, re, im, args)


def jump_case(directory, name, seed, mode, guard, paths, jump_after, delay):
    """A stream that jumps late by delay samples of noise, jump_after samples after the window
    start of its first whole symbol, and then goes on as before. The result names the window of
    the delayed symbols."""
    rng = np.random.default_rng(seed + 1000)
    cfo = float(rng.uniform(-0.45, 0.45))
    size, guard_length, symbol = model.geometry(mode, guard)
    re, im, first = model.ofdm_stream(seed, mode, guard, BUDGET_SYMBOLS + 2, cfo, 30.0, paths)
    jump = first + jump_after
    noise_re, noise_im = model.noise_stream(seed + 500, delay)
    re = np.concatenate([re[:jump], noise_re, re[jump:]])
    im = np.concatenate([im[:jump], noise_im, im[jump:]])
    count0 = int(rng.integers(0, model.COUNT_MOD))
    args = base_args(seed)
    args.update(
        count0=count0, exp_mode=model.MODE_CODE[mode], exp_guard=model.GUARD_CODE[guard],
        true_start=(count0 + first + delay) % model.COUNT_MOD, symbol=symbol,
        tol_time=TIMING_TOLERANCE, tol_early=TIMING_TOLERANCE,
        cfo=int(round(cfo * model.PHASE_SCALE)),
        tol_cfo=int(round(CFO_TOLERANCE * model.PHASE_SCALE)), budget=BUDGET_SYMBOLS * symbol)
    write_case(directory, name, re, im, args)


def angle_errors(re, im, first, mode, guard, cfo):
    """Error of the matched correlation's angle, in carriers, at every symbol end of a stream."""
    size, guard_length, symbol = model.geometry(mode, guard)
    stream = re + 1j * im
    errors = []
    for end in range(first + size - 1, len(stream), symbol):
        if end - guard_length + 1 - size < 0:
            continue
        window = np.arange(end - guard_length + 1, end + 1)
        angle = np.angle(np.sum(stream[window] * np.conj(stream[window - size]))) / (2 * np.pi)
        errors.append((angle - cfo + 0.5) % 1.0 - 0.5)
    return np.array(errors)


def echo_offset_tolerance(seed, mode, guard, paths):
    """Offset bound for a strong echo. The echo leaves less of the prefix correlated, so the offset
    from three symbols scatters more than the fixed tolerance allows for. We measure the scatter of
    the matched correlation's angle at every symbol end of the case's own stream and allow three
    standard deviations of a three-symbol mean, and never less than the fixed tolerance."""
    rng = np.random.default_rng(seed + 1000)
    cfo = float(rng.uniform(-0.45, 0.45))
    re, im, first = model.ofdm_stream(seed, mode, guard, BUDGET_SYMBOLS + 2, cfo, SNR_DB, paths)
    errors = angle_errors(re, im, first, mode, guard, cfo)
    spread = float(np.sqrt(np.mean(np.square(errors))))
    return max(CFO_TOLERANCE, 3 * spread / np.sqrt(3))


def rural_offset_tolerance(re, im, first, mode, guard, cfo):
    """Offset bound of a rural case, from its own stream. A sampling offset slips the prefix
    against its copy, which turns the angle by the slip times the channel's mean frequency, so a
    tilted channel moves every symbol's angle alike (the static channel by 0.022 carrier in 2K and
    0.089 in 8K at 50 ppm). We allow that mean error plus three standard deviations of a
    three-symbol mean about it, and never less than the fixed tolerance."""
    errors = angle_errors(re, im, first, mode, guard, cfo)
    bound = abs(float(np.mean(errors))) + 3 * float(np.std(errors)) / np.sqrt(3)
    return max(CFO_TOLERANCE, bound)


def echo_case(directory, name, seed, mode, guard, share, extra=None):
    """An echo of 0.9 times the main path at share percent of the guard. The start may be at most
    3 samples early and must stay late by no more than the echo delay plus 3 and no more than the
    fine timing's pre-echo reach allows. Settings in extra replace the defaults."""
    size, guard_length, _ = model.geometry(mode, guard)
    delay = guard_length * share // 100
    paths = [(0, 1.0), (delay, 0.9j)]
    late = min(TIMING_TOLERANCE + delay, size // 24 + guard_length // 8 - FINE_MARGIN)
    tol_cfo = echo_offset_tolerance(seed, mode, guard, paths)
    cold_case(directory, name, seed, mode, guard, paths,
              extra={"tol_time": late, "tol_early": TIMING_TOLERANCE,
                     "tol_cfo": int(round(tol_cfo * model.PHASE_SCALE)), **(extra or {})})


def rural_case(directory, name, seed, mode, guard, channel, snr_db, offset, ppm, extra=None):
    """A cold attempt on the static rural channel (channel "static") or on a draw of the rural
    profile (channel "random", drawn from the seed), with fractional path delays, offset carriers
    and a receiver clock ppm fast. The unit reads the offset's fraction in its own carrier
    spacing, which a fast clock makes wider. The start may be 3 plus the spread early or late,
    the limit of the cold cases without a strong echo, and the clock's drift against the nominal
    symbol grid widens the side it drifts to, up to the latest symbol a result in the budget can
    name. Settings in extra replace the defaults."""
    if channel == "static":
        paths = model.microsecond_paths(RURAL_STATIC_US)
    else:
        paths = model.rural_paths(seed)
    rng = np.random.default_rng(seed + 1000)
    size, guard_length, symbol = model.geometry(mode, guard)
    lead = 1
    symbols = BUDGET_SYMBOLS + 2 + RURAL_LATE_SYMBOLS
    re, im, first = model.ofdm_stream(seed, mode, guard, symbols, offset, snr_db, paths, ppm=ppm,
                                      lead=lead)
    count0 = int(rng.integers(0, model.COUNT_MOD))
    received = offset / (1.0 + ppm * 1e-6)
    fraction = (received + 0.5) % 1.0 - 0.5
    spread = int(np.ceil(max(delay for delay, _ in paths)))
    drift = int(np.ceil((lead + BUDGET_SYMBOLS + 3) * symbol * abs(ppm) * 1e-6))
    tol_cfo = rural_offset_tolerance(re, im, first, mode, guard, fraction)
    args = base_args(seed)
    args.update(
        count0=count0, exp_mode=model.MODE_CODE[mode], exp_guard=model.GUARD_CODE[guard],
        true_start=(count0 + first) % model.COUNT_MOD, symbol=symbol,
        tol_time=TIMING_TOLERANCE + spread + (drift if ppm > 0 else 0),
        tol_early=TIMING_TOLERANCE + spread + (drift if ppm < 0 else 0),
        cfo=int(round(fraction * model.PHASE_SCALE)),
        tol_cfo=int(round(tol_cfo * model.PHASE_SCALE)), budget=BUDGET_SYMBOLS * symbol,
        channel=channel, snr_db=snr_db, offset=offset, ppm=ppm)
    args.update(extra or {})
    write_case(directory, name, re, im, args)


def rural_cases():
    """Every case of the rural set in a fixed order, as name -> rural_case arguments after the
    name. The 15 dB static and random cases take the cold target's offset and sampling offset
    with alternating signs, the others an offset within RURAL_NEAR_OFFSET and no sampling
    offset."""
    # every seed lies from 20000 to 20999, so with the offsets added for the count, the channel
    # draw and the near offset no two streams start from one generator seed
    cases = {}

    def add(name, seed, mode, guard, channel, snr_db, index):
        if snr_db == SNR_DB:
            offset = RURAL_OFFSET * (1 if index % 2 == 0 else -1)
            ppm = RURAL_PPM * (1 if index // 2 % 2 == 0 else -1)
        else:
            near = np.random.default_rng(seed + 6000).uniform(-RURAL_NEAR_OFFSET,
                                                              RURAL_NEAR_OFFSET)
            offset, ppm = round(float(near), 3), 0.0
        cases[name] = (seed, mode, guard, channel, snr_db, offset, ppm)

    for index in range(RURAL_SEEDS):
        add(f"rural_static15_2k_1_32_{index:02d}", 20000 + index, "2K", "1/32", "static", SNR_DB,
            index)
    for index in range(RURAL_SEEDS):
        add(f"rural_static40_2k_1_32_{index:02d}", 20100 + index, "2K", "1/32", "static", 40.0,
            index)
    # the extra seeds lie from 22000 on, clear of the others and of their offsets
    for index in range(RURAL_SEEDS, RURAL_SEEDS + RURAL_EXTRA_SEEDS):
        add(f"rural_static40_2k_1_32_{index:02d}", 22000 + index, "2K", "1/32", "static", 40.0,
            index)
    combos = [(mode, guard) for mode in model.MODES for guard in model.GUARDS]
    for number, (mode, guard) in enumerate(combos):
        tag = f"{mode.lower()}_{guard.replace('/', '_')}"
        # the 2K GI 1/32 static channel has its own seeds above
        if (mode, guard) != ("2K", "1/32"):
            for index in range(RURAL_MODE_SEEDS):
                add(f"rural_static15_{tag}_{index}", 20200 + 10 * number + index, mode, guard,
                    "static", SNR_DB, index)
                add(f"rural_static40_{tag}_{index}", 20400 + 10 * number + index, mode, guard,
                    "static", 40.0, index)
        for level, snr_db in enumerate(RURAL_RANDOM_SNR_DB):
            for index in range(RURAL_RANDOM_SEEDS):
                add(f"rural_random{snr_db:.0f}_{tag}_{index}",
                    20600 + 120 * level + 10 * number + index, mode, guard, "random", snr_db,
                    index)
    return cases


def write_rural(directory, name, case):
    rural_case(directory, name, *case)
    return name


def strong_echo_case(directory, name, seed, mode, guard):
    """A cold attempt on two paths, the second 0.8 to 1.0 times the first at a random phase and
    80 to 95% of the guard later (a fractional delay), at 15 to 25 dB, an offset within 3
    carriers and a receiver clock within 20 ppm, all drawn from the seed. The start may be 3
    samples early and late by no more than the echo delay plus 3 and no more than fine timing's
    pre-echo reach allows, widened by the clock's drift as in the rural set. The offset must lie
    within 0.02 carrier, or three standard deviations of a three-symbol mean of the case's own
    stream."""
    rng = np.random.default_rng(seed + 1000)
    size, guard_length, symbol = model.geometry(mode, guard)
    count0 = int(rng.integers(0, model.COUNT_MOD))
    gain = float(rng.uniform(*ECHO_GAIN))
    phase = float(rng.uniform(0.0, 2 * np.pi))
    share = float(rng.uniform(*ECHO_SHARE))
    snr_db = round(float(rng.uniform(*ECHO_SNR_DB)), 2)
    offset = round(float(rng.uniform(-ECHO_OFFSET, ECHO_OFFSET)), 3)
    ppm = round(float(rng.uniform(-ECHO_PPM, ECHO_PPM)), 2)
    delay = share * guard_length
    paths = [(0.0, 1.0), (delay, gain * np.exp(1j * phase))]
    lead = 1
    symbols = BUDGET_SYMBOLS + 2 + RURAL_LATE_SYMBOLS
    re, im, first = model.ofdm_stream(seed, mode, guard, symbols, offset, snr_db, paths, ppm=ppm,
                                      lead=lead)
    received = offset / (1.0 + ppm * 1e-6)
    fraction = (received + 0.5) % 1.0 - 0.5
    drift = int(np.ceil((lead + BUDGET_SYMBOLS + 3) * symbol * abs(ppm) * 1e-6))
    late = min(TIMING_TOLERANCE + int(np.ceil(delay)),
               size // 24 + guard_length // 8 - FINE_MARGIN)
    errors = angle_errors(re, im, first, mode, guard, fraction)
    tol_cfo = max(CFO_TOLERANCE, 3 * float(np.sqrt(np.mean(np.square(errors)))) / np.sqrt(3))
    args = base_args(seed)
    args.update(
        count0=count0, exp_mode=model.MODE_CODE[mode], exp_guard=model.GUARD_CODE[guard],
        true_start=(count0 + first) % model.COUNT_MOD, symbol=symbol,
        tol_time=late + (drift if ppm > 0 else 0),
        tol_early=TIMING_TOLERANCE + (drift if ppm < 0 else 0),
        cfo=int(round(fraction * model.PHASE_SCALE)),
        tol_cfo=int(round(tol_cfo * model.PHASE_SCALE)), budget=BUDGET_SYMBOLS * symbol,
        channel="echo", snr_db=snr_db, offset=offset, ppm=ppm, echo_gain=round(gain, 3),
        echo_phase=round(float(np.degrees(phase)), 1), echo_delay=round(delay, 2),
        echo_share=round(100 * share, 1))
    write_case(directory, name, re, im, args)
    return name


def strong_echo_cases():
    """Every case of the strong-echo set in a fixed order, as name -> (seed, mode, guard). Seeds
    lie from 30000 to 30999, so with the offset added for the draws no two streams start from one
    generator seed, nor from one of the rural set."""
    cases = {}
    for number, (mode, guard) in enumerate((mode, guard) for mode in model.MODES
                                           for guard in ECHO_GUARDS):
        tag = f"{mode.lower()}_{guard.replace('/', '_')}"
        for index in range(ECHO_SEEDS[mode]):
            cases[f"echo_strong_{tag}_{index:02d}"] = (30000 + 100 * number + index, mode, guard)
    return cases


def write_strong_echo(directory, name, case):
    return strong_echo_case(directory, name, *case)


def urban_paths(seed):
    """The urban profile of the channel model at one sample per 7/64 us (8 MHz channel), as fixed
    amplitudes with random phases."""
    delays = [0, 1, 3, 5, 7, 10, 12, 16, 21, 28, 29, 46]
    powers_db = [-4.0, -3.0, 0.0, -2.6, -3.0, -5.0, -7.0, -5.0, -6.5, -8.6, -11.0, -10.0]
    phases = np.random.default_rng(seed + 3000).uniform(0, 2 * np.pi, len(delays))
    return [(delay, 10 ** (power / 20) * np.exp(1j * phase))
            for delay, power, phase in zip(delays, powers_db, phases)]


def warm_gate(guard_length, profile):
    """Gate around the predicted end of W+1, in samples, from fine timing's retained profile
    (first, spread) or None when it is not valid."""
    last = guard_length - WARM_LATE_MARGIN
    if profile is None:
        return -WARM_PEAK_NOISE, last
    first, spread = profile
    early = max(first - WARM_DRIFT_REACH, 0) - WARM_PEAK_NOISE
    return early, min(first + spread + WARM_DRIFT_REACH + WARM_PEAK_NOISE, last)


def expected_peak(paths, guard_length):
    """Noise-free peak of the guard-matched correlation, in samples after the first path's symbol
    end: each path adds a triangle of its power, Ng wide on either side of its own end."""
    delays = np.array([delay for delay, _ in paths])
    powers = np.abs(np.array([gain for _, gain in paths])) ** 2
    positions = np.arange(-guard_length, delays.max() + guard_length + 1)
    sums = [np.sum(powers * np.maximum(0, guard_length - np.abs(o - delays))) for o in positions]
    top = np.flatnonzero(np.isclose(sums, np.max(sums)))
    return int(positions[top[0]]), int(positions[top[-1]])


def warm_case(directory, name, seed, mode, guard, drift, expect, cfo=None, paths=None,
              profile="channel", predicted_guard=None, predicted_mode=None, noise=False,
              start_margin=None):
    """A warm check of the second whole symbol W+1. The window in force put the first path
    WARM_PLACE samples into the window, and the signal has since drifted by drift samples, so the
    first path now lies WARM_PLACE + drift samples into the predicted window. The stream is at cfo
    carrier spacings (the residual drift after the retained NCO word). The gate comes from the
    channel's profile as fine timing reads it, or from no profile (profile=None). With
    start_margin the start comes that many samples before the last sample that still lets the
    check cover its gate, and a negative margin fails the check."""
    rng = np.random.default_rng(seed + 2000)
    if cfo is None:
        cfo = float(rng.uniform(-0.45, 0.45))
    paths = paths or [(0, 1.0)]
    size, guard_length, symbol = model.geometry(mode, guard)
    re, im, first = model.ofdm_stream(seed, mode, guard, 5, cfo, SNR_DB, paths)
    if noise:
        re, im = model.noise_stream(seed, len(re))
    count0 = int(rng.integers(0, model.COUNT_MOD))
    spread = max(delay for delay, _ in paths)
    if profile == "channel":
        profile = (WARM_PLACE - FT_LEAKAGE, spread + 2 * FT_LEAKAGE)
    gate_first, gate_last = warm_gate(guard_length, profile)
    # A passing case has its noise-free peak clear of the gate's edges. The single-symbol peak
    # can lie anywhere between the first and the last path, so a failing case has the whole
    # spread outside the gate, plus a sample for noise. A late start fails for its own reason.
    wrong = noise or predicted_guard or predicted_mode or (start_margin or 0) < 0
    if not wrong:
        low, high = (WARM_PLACE + drift + offset for offset in expected_peak(paths, guard_length))
        inside = low >= gate_first + WARM_CLEAR and high <= gate_last - WARM_CLEAR
        early, late = WARM_PLACE + drift - 1, WARM_PLACE + drift + spread + 1
        outside = late < gate_first or early > gate_last
        if (expect and not outside) or (not expect and not inside):
            raise ValueError(f"{name}: peak {low}..{high}, spread {early}..{late} against gate "
                             f"{gate_first}..{gate_last} does not give expect={expect}")
    predicted_guard = predicted_guard or guard
    predicted_mode = predicted_mode or mode
    start = first + symbol - WARM_PLACE - drift
    args = base_args(seed)
    if start_margin is not None:
        args.update(start_at=start + gate_first - 1 - guard_length - start_margin)
    args.update(
        action=1, count0=count0, predicted=(count0 + start) % model.COUNT_MOD,
        mode=model.MODE_CODE[predicted_mode], guard=model.GUARD_CODE[predicted_guard],
        expect=expect, exp_mode=model.MODE_CODE[mode], exp_guard=model.GUARD_CODE[guard],
        true_start=(count0 + first) % model.COUNT_MOD, symbol=symbol, tol_time=spread + 2,
        tol_early=2, cfo=int(round(cfo * model.PHASE_SCALE)),
        tol_cfo=int(round(CFO_TOLERANCE * model.PHASE_SCALE)), budget=4 * symbol,
        gate_first=gate_first, gate_last=gate_last)
    write_case(directory, name, re, im, args)


def two_cold_case(directory, name, seed, mode, guard, branches, count0=None, extra=None):
    """A cold attempt with both branches enabled. The branches see one transmission through their
    own channels and noise, and the participants come from each branch's own mode correlation in
    the model. The bounds are those of one branch, with the echo delays of the participants."""
    rng = np.random.default_rng(seed + 1000)
    cfo = float(rng.uniform(-0.45, 0.45))
    size, guard_length, symbol = model.geometry(mode, guard)
    lanes, first = model.branch_streams(seed, mode, guard, BUDGET_SYMBOLS + 2, cfo, branches)
    participants = model.mode_participants(lanes, mode, MODE_THRESHOLD / 65536)
    if count0 is None:
        count0 = int(rng.integers(0, model.COUNT_MOD))
    delay = max(max(d for d, _ in branch[0]) for index, branch in enumerate(branches)
                if participants >> index & 1)
    args = base_args(seed)
    args.update(
        count0=count0, exp_mode=model.MODE_CODE[mode], exp_guard=model.GUARD_CODE[guard],
        true_start=(count0 + first) % model.COUNT_MOD, symbol=symbol,
        tol_time=TIMING_TOLERANCE + delay, tol_early=TIMING_TOLERANCE + delay,
        cfo=int(round(cfo * model.PHASE_SCALE)),
        tol_cfo=int(round(CFO_TOLERANCE * model.PHASE_SCALE)), budget=BUDGET_SYMBOLS * symbol,
        branches=(1 << len(branches)) - 1, exp_branches=participants)
    args.update(extra or {})
    write_case(directory, name, None, None, args, lanes=lanes)


def two_warm_case(directory, name, seed, mode, guard, drift, branches):
    """A warm check of W+1 with both branches in service. The qualified mask comes from each
    branch's own matched correlation over the gate in the model, and a pass must name a peak
    inside the gate as with one branch."""
    rng = np.random.default_rng(seed + 2000)
    cfo = float(rng.uniform(-WARM_DRIFT_CFO, WARM_DRIFT_CFO))
    size, guard_length, symbol = model.geometry(mode, guard)
    lanes, first = model.branch_streams(seed, mode, guard, 5, cfo, branches)
    count0 = int(rng.integers(0, model.COUNT_MOD))
    spread = max(max(d for d, _ in branch[0]) for branch in branches if branch)
    gate_first, gate_last = warm_gate(guard_length,
                                      (WARM_PLACE - FT_LEAKAGE, spread + 2 * FT_LEAKAGE))
    start = first + symbol - WARM_PLACE - drift
    qualified = model.warm_qualified(lanes, size, guard_length, start + size - 1 + gate_first - 1,
                                     start + size - 1 + gate_last + 1, GUARD_THRESHOLD / 65536)
    args = base_args(seed)
    args.update(
        action=1, count0=count0, predicted=(count0 + start) % model.COUNT_MOD,
        mode=model.MODE_CODE[mode], guard=model.GUARD_CODE[guard], expect=int(qualified == 0),
        exp_mode=model.MODE_CODE[mode], exp_guard=model.GUARD_CODE[guard],
        true_start=(count0 + first) % model.COUNT_MOD, symbol=symbol, tol_time=spread + 2,
        tol_early=2, cfo=int(round(cfo * model.PHASE_SCALE)),
        tol_cfo=int(round(CFO_TOLERANCE * model.PHASE_SCALE)), budget=4 * symbol,
        gate_first=gate_first, gate_last=gate_last, branches=(1 << len(branches)) - 1,
        exp_branches=qualified)
    write_case(directory, name, None, None, args, lanes=lanes)


def moved_case(directory, name, source_directory, source, branches, lane):
    """A copy of a one-branch case for the two-branch build: only the given branches are enabled,
    and the case's samples go to the given lane with noise on the other."""
    with open(os.path.join(source_directory, source + ".args")) as handle:
        args = dict(item[1:].split("=", 1) for item in handle.read().split())
    samples = np.loadtxt(args["samples"], dtype=int, ndmin=2)
    args.pop("samples")
    args.pop("count")
    args.update(name=name, branches=branches, exp_branches=branches)
    noise_re, noise_im = model.noise_stream(int(args["seed"]) + 500, len(samples))
    lanes = [(noise_re, noise_im), (samples[:, 0], samples[:, 1])]
    if lane == 0:
        lanes.reverse()
    write_case(directory, name, None, None, args, lanes=lanes)


def timeout_case(directory, name, seed, max_fft, timeout, extra=None, lanes=1):
    tick = max_fft + max_fft // 4
    noise = [model.noise_stream(seed + 17 * lane, (timeout + 1) * tick + 100)
             for lane in range(lanes)]
    args = base_args(seed)
    args.update(expect=1, timeout=timeout, fail_at=timeout * tick,
                count0=int(np.random.default_rng(seed).integers(0, model.COUNT_MOD)))
    if extra:
        args.update(extra)
    if lanes > 1:
        args.update(branches=(1 << lanes) - 1)
        write_case(directory, name, None, None, args, lanes=noise)
    else:
        write_case(directory, name, noise[0][0], noise[0][1], args)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--set", choices=["default", "sweep", "max2k", "limits", "two", "rural",
                                             "echo"],
                        default="default")
    parser.add_argument("--source", help="folder of the default set, for the two set")
    parser.add_argument("--jobs", type=int, default=1,
                        help="cases written at once, rural and echo sets")
    parser.add_argument("--share", action="store_true",
                        help="the share of the rural or echo set only")
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    guards = list(model.GUARDS)
    two_path = [(0, 1.0), (TWO_PATH_DELAY, 0.5j)]
    three_path = [(0, 1.0), (2, 0.4), (TWO_PATH_DELAY + 3, 0.3j)]
    names = []

    def add(name, function, *arguments, **keywords):
        function(options.out, name, *arguments, **keywords)
        names.append(name)

    if options.set in ("default", "max2k"):
        for index, guard in enumerate(guards):
            count0 = model.COUNT_MOD - 9000 if index == 2 else None
            extra = {"ratio": RATIO_5MHZ} if index == 1 else None
            add(f"cold_2k_{guard.replace('/', '_')}", cold_case, 10 + index, "2K", guard,
                two_path, count0=count0, extra=extra)
        # one path only: the timing of these is checked for bias over the set, and both crossing
        # pairs must read the guard
        for index, guard in enumerate(guards):
            add(f"awgn_2k_{guard.replace('/', '_')}", cold_case, 80 + index, "2K", guard,
                [(0, 1.0)], extra={"check_pairs": 1})
        add("warm_pass_2k", warm_case, 40, "2K", "1/8", 1, 0)
        add("warm_fail_2k", warm_case, 41, "2K", "1/8", -15, 1)
        add("reset_2k", cold_case, 50, "2K", "1/16", two_path,
            extra={"reset_at": 3000, "late_symbols": 2})
        add("abort_2k", cold_case, 51, "2K", "1/4", two_path,
            extra={"abort_at": 4000, "late_symbols": 3})
        add("restart_2k", cold_case, 52, "2K", "1/8", two_path,
            extra={"restart_at": 7000, "late_symbols": 4})
        # an abort in the clock in which the first mode pair completes: the registered pair is
        # dropped, and a start 50 samples later acquires within its own budget
        add("abort_hit_2k", cold_case, 57, "2K", "1/16", two_path,
            extra={"abort_hit": 1, "late_symbols": 4})
        add("cfo_high_2k", cold_case, 53, "2K", "1/32", two_path, cfo=0.45)
        add("cfo_low_2k", cold_case, 54, "2K", "1/16", two_path, cfo=-0.45)
        # a timeout tick while the quality divide runs: the result is final and is delivered
        add("quality_tick_2k", cold_case, 56, "2K", "1/8", two_path, extra={"tick_quality": 1})
        # frequency-selective rural channels with fractional path delays (set rural)
        for name in RURAL_DEFAULT_2K:
            add(name, write_rural, rural_cases()[name])
    if options.set == "default":
        for index, guard in enumerate(guards):
            extra = {"ratio": RATIO_5MHZ} if index == 2 else None
            add(f"cold_4k_{guard.replace('/', '_')}", cold_case, 20 + index, "4K", guard,
                three_path, extra=extra)
        add("cold_8k_1_32", cold_case, 30, "8K", "1/32", two_path)
        # one path in 4K and 8K, where the span's first crossing lies one guard into a GI 1/16
        # prefix: both crossing pairs must read the guard
        add("pairs_4k_1_16", cold_case, 36, "4K", "1/16", [(0, 1.0)], extra={"check_pairs": 1})
        add("pairs_8k_1_16", cold_case, 37, "8K", "1/16", [(0, 1.0)], extra={"check_pairs": 1})
        add("override_4k", cold_case, 60, "4K", "1/8", two_path,
            extra={"mode_auto": 0, "mode": 1, "guard_auto": 0, "guard": 2})
        add("warm_early_4k", warm_case, 42, "4K", "1/4", -2, 0)
        add("warm_late_4k", warm_case, 43, "4K", "1/32", 40, 1)
        # drift of the specification's size in both modes and both directions on the urban
        # channel, then checks that must fail: no signal, a wrong guard or mode, and drifts
        # beyond the room the spread leaves on either side
        for mode, guard, seed in (("2K", "1/32", 44), ("8K", "1/8", 45)):
            tag = mode.lower()
            urban = urban_paths(seed)
            for index, (drift, cfo) in enumerate(((2, WARM_DRIFT_CFO), (-2, -WARM_DRIFT_CFO),
                                                  (2, -WARM_DRIFT_CFO), (-2, WARM_DRIFT_CFO))):
                sign = ("p" if drift > 0 else "m") + ("p" if cfo > 0 else "m")
                add(f"warm_drift_{tag}_{sign}", warm_case, seed + 10 * index, mode, guard, drift, 0,
                    cfo=cfo, paths=urban)
            add(f"warm_noise_{tag}", warm_case, seed + 50, mode, guard, 0, 1, noise=True)
            add(f"warm_guard_{tag}", warm_case, seed + 60, mode, "1/32", 0, 1,
                predicted_guard="1/4")
            add(f"warm_out_early_{tag}", warm_case, seed + 80, mode, guard, -58, 1, paths=urban)
        add("warm_out_late_2k", warm_case, 114, "2K", "1/32", 30, 1, paths=urban_paths(114))
        add("warm_out_late_8k", warm_case, 115, "8K", "1/8", 60, 1, paths=urban_paths(115))
        add("warm_mode_2k", warm_case, 116, "2K", "1/8", 0, 1, predicted_mode="4K")
        # no profile retained: the gate holds every peak of a window free of interference
        add("warm_noprofile_2k", warm_case, 117, "2K", "1/32", -2, 0, profile=None)
        add("warm_noprofile_out_2k", warm_case, 118, "2K", "1/32", -14, 1, profile=None)
        # a start on the last sample that still covers the gate, and one sample later
        add("warm_start_last_2k", warm_case, 140, "2K", "1/16", 1, 0, start_margin=0)
        add("warm_start_late_2k", warm_case, 141, "2K", "1/16", 1, 1, start_margin=-1)
        # echoes as strong as the main path near the guard length
        for mode, guard, share, seed in (("2K", "1/32", 50, 90), ("2K", "1/32", 90, 91),
                                         ("2K", "1/8", 90, 92), ("4K", "1/16", 90, 93),
                                         ("8K", "1/32", 90, 94)):
            add(f"echo_{mode.lower()}_{guard.replace('/', '_')}_{share}", echo_case, seed, mode,
                guard, share)
        # restart_2k with the restart a clock later in the gap, while the six-clock spacing of the
        # last sample issued still runs and the next sample is four clocks away: the spacing must
        # count on through the restart, which the bound checker of the correlator holds it to
        add("restart_lag_2k", cold_case, 52, "2K", "1/8", two_path,
            extra={"restart_at": 7000, "restart_lag": 1, "late_symbols": 4})
        # the 4K GI 1/16 echo with the mode programmed, so no mode pair votes and the crossing
        # pairs cannot agree: its first span's N/4 sum lies within 1/16 of the relative GI 1/8
        # limit, so a second span must follow, which the bound checker holds the unit to
        add("echo_fixed_4k_1_16_90", echo_case, 93, "4K", "1/16", 90,
            extra={"mode_auto": 0, "mode": model.MODE_CODE["4K"]})
        # a clock 50 ppm slow slips the prefix 0.4 sample against its copy, and a channel with
        # its power at the band edges turns that into a third off every peak
        add("ppm_8k_1_8", cold_case, 97, "8K", "1/8", [(0, 1.0), (1, -0.7)], extra={"ppm": -50.0})
        # with the mode programmed no mode pair votes, and this stream's first span meets the
        # relative GI 1/8 close test, so the checker's close rule is exercised
        add("ppm_8k_1_8_fixed", cold_case, 98, "8K", "1/8", [(0, 1.0), (1, -0.7)],
            extra={"ppm": -50.0, "mode_auto": 0, "mode": 2})
        add("timeout_8k", timeout_case, 70, 8192, 3)
        register_defaults = {"thr_mode": 0x6000, "thr_guard": 0x4000}
        add("regdefault_2k", cold_case, 55, "2K", "1/32", two_path, extra=register_defaults)
        add("regdefault_noise_8k", timeout_case, 72, 8192, 3, extra=register_defaults)
        # noise with the mode fixed: each guard step finds no guard and starts over until the
        # timeout. A signal lost after 3.1 symbols: its mode is found, then one guard step
        # fails, a second passes, and the gate after it sees noise, so no result may follow.
        add("noise_fixed_2k", timeout_case, 73, 2048, 4, extra={"mode_auto": 0, "mode": 0})
        add("lost_2k", lost_case, 75, "2K", "1/4", two_path, 8000, 6)
        # a stream that jumps 370 samples late after the guard step, so the gate fails inside a
        # delayed prefix and the next guard step starts in the middle of its excursion
        add("jump_2k_1_4", jump_case, 38, "2K", "1/4", [(0, 1.0)], 7050, 370)
        for name in RURAL_DEFAULT_8K:
            add(name, write_rural, rural_cases()[name])
        # the stream of a rural case with the mode programmed and the guard found, so no mode pair
        # votes. The first span's share tests land close to a limit, the average of the second
        # reads GI 1/16, and the span pair's GI 1/32 decides on a best peak above 7/8.
        add("rural_fixed_2k_1_32", rural_case, *rural_cases()["rural_static15_2k_1_32_12"],
            extra={"mode_auto": 0, "mode": model.MODE_CODE["2K"]})
    if options.set == "max2k":
        add("timeout_2k", timeout_case, 71, 2048, 4)
        for guard, share, seed in (("1/32", 90, 95), ("1/8", 50, 96)):
            add(f"echo_2k_{guard.replace('/', '_')}_{share}", echo_case, seed, "2K", guard, share)
    if options.set == "limits":
        # an echo as strong as the main path, at half and at 90% of the guard
        for mode, guard in (("2K", "1/32"), ("2K", "1/8"), ("4K", "1/16")):
            guard_length = model.geometry(mode, guard)[1]
            for share in (50, 90):
                delay = guard_length * share // 100
                add(f"echo_{mode}_{guard.replace('/', '_')}_{share}", cold_case, 700 + delay, mode,
                    guard, [(0, 1.0), (delay, 0.9j)])
    if options.set == "two":
        # both branches live on their own channels, one with noise only, one far weaker
        urban = urban_paths(160)
        add("two_both_2k", two_cold_case, 160, "2K", "1/8", [(two_path, SNR_DB), (urban, SNR_DB)])
        add("two_both_4k", two_cold_case, 161, "4K", "1/32",
            [(three_path, SNR_DB), (two_path, SNR_DB)])
        add("two_dead_2k", two_cold_case, 162, "2K", "1/16", [None, (two_path, SNR_DB)])
        add("two_weak_2k", two_cold_case, 163, "2K", "1/4",
            [(two_path, SNR_DB), (three_path, SNR_DB - 25.0)])
        # the mode programmed: only its correlators may take it, to find the participants
        add("two_override_4k", two_cold_case, 166, "4K", "1/8",
            [(two_path, SNR_DB), (three_path, SNR_DB)],
            extra={"mode_auto": 0, "mode": 1, "guard_auto": 0, "guard": 2})
        add("two_noise_8k", timeout_case, 167, 8192, 3, lanes=2)
        add("two_warm_both_2k", two_warm_case, 164, "2K", "1/8", 1,
            [([(0, 1.0)], SNR_DB), ([(0, 1.0), (3, 0.5j)], SNR_DB)])
        add("two_warm_dead_2k", two_warm_case, 165, "2K", "1/8", 1, [([(0, 1.0)], SNR_DB), None])
        # one-branch cases with one branch enabled give the one-branch build's results, which
        # the run compares line by line (same.list)
        same = [("cold_2k_1_8", 1, 0), ("warm_pass_2k", 1, 0), ("override_4k", 1, 0),
                ("cold_2k_1_16", 2, 1), ("warm_drift_8k_pp", 2, 1)]
        for source, branches, lane in same:
            add(f"same_{source}", moved_case, options.source, source, branches, lane)
        with open(os.path.join(options.out, "same.list"), "w") as handle:
            handle.write("".join(f"same_{source} {source}\n" for source, _, _ in same))
    if options.set == "sweep":
        for mode in model.MODES:
            for index, guard in enumerate(guards):
                for seed in range(3):
                    add(f"sweep_{mode}_{guard.replace('/', '_')}_{seed}", cold_case,
                        100 + 10 * seed + index + 40 * list(model.MODES).index(mode), mode, guard,
                        three_path if seed == 2 else two_path)
    if options.set == "rural":
        # each case is its own stream, so they are written in parallel; the job list runs the 8K
        # cases first and the 2K cases on the 2K build as well
        cases = rural_cases()
        if options.share:
            # the share that make test runs: the first stream of every condition and every
            # fourth seed of the 2K GI 1/32 static channel
            cases = {name: case for name, case in cases.items()
                     if name in RURAL_SHARE_EXTRA
                     or int(name.rsplit("_", 1)[1]) % RURAL_SHARE_STEP == 0
                     and int(name.rsplit("_", 1)[1]) < RURAL_SEEDS}
        with concurrent.futures.ProcessPoolExecutor(options.jobs) as pool:
            names = list(pool.map(write_rural, [options.out] * len(cases), cases,
                                  cases.values()))
        order = sorted(names, key=lambda name: -model.MODES[cases[name][1]][0])
        with open(os.path.join(options.out, "jobs.list"), "w") as handle:
            handle.write("".join(f"8k {name}\n" for name in order))
            handle.write("".join(f"2k {name}\n" for name in order if cases[name][1] == "2K"))
    if options.set == "echo":
        # written in parallel as the rural set is; the 2K cases run on the 2K build as well
        cases = strong_echo_cases()
        if options.share:
            cases = {name: case for name, case in cases.items() if name in ECHO_SHARE_CASES}
        with concurrent.futures.ProcessPoolExecutor(options.jobs) as pool:
            names = list(pool.map(write_strong_echo, [options.out] * len(cases), cases,
                                  cases.values()))
        order = sorted(names, key=lambda name: -model.MODES[cases[name][1]][0])
        with open(os.path.join(options.out, "jobs.list"), "w") as handle:
            handle.write("".join(f"8k {name}\n" for name in order))
            handle.write("".join(f"2k {name}\n" for name in order if cases[name][1] == "2K"))
    with open(os.path.join(options.out, "cases.list"), "w") as handle:
        handle.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
