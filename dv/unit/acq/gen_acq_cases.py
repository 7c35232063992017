#!/usr/bin/env python3
"""Write the acquisition test cases: a sample file and a plusarg file per case."""

import argparse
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
WARM_TIMING_TOLERANCE = 1
WARM_DRIFT_CFO = 0.1
# fine timing reads delays from -N/24 and the tracking unit loads the window Ng/8 early, so a
# coarse start later than the first path by more than N/24 + Ng/8 - FINE_MARGIN hides that path
FINE_MARGIN = 3
WARM_GATE = 8
# resampler ratio in millionths: 8 MHz channel at -50 ppm (the fastest output) and 5 MHz nominal
RATIO_8MHZ_FAST = 1749913
RATIO_5MHZ = 2800000


def write_case(directory, name, re, im, args):
    path = os.path.join(directory, name)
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
        "warm_shift": 0, "reference": 0,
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


def echo_offset_tolerance(seed, mode, guard, paths):
    """Offset bound for a strong echo. The echo leaves less of the prefix correlated, so the offset
    from three symbols scatters more than the fixed tolerance allows for. We measure the scatter of
    the matched correlation's angle at every symbol end of the case's own stream and allow three
    standard deviations of a three-symbol mean, and never less than the fixed tolerance."""
    rng = np.random.default_rng(seed + 1000)
    cfo = float(rng.uniform(-0.45, 0.45))
    size, guard_length, symbol = model.geometry(mode, guard)
    re, im, first = model.ofdm_stream(seed, mode, guard, BUDGET_SYMBOLS + 2, cfo, SNR_DB, paths)
    stream = re + 1j * im
    errors = []
    for end in range(first + size - 1, len(stream), symbol):
        if end - guard_length + 1 - size < 0:
            continue
        window = np.arange(end - guard_length + 1, end + 1)
        angle = np.angle(np.sum(stream[window] * np.conj(stream[window - size]))) / (2 * np.pi)
        errors.append((angle - cfo + 0.5) % 1.0 - 0.5)
    spread = float(np.sqrt(np.mean(np.square(errors))))
    return max(CFO_TOLERANCE, 3 * spread / np.sqrt(3))


def echo_case(directory, name, seed, mode, guard, share):
    """An echo of 0.9 times the main path at share percent of the guard. The start may be at most
    3 samples early and must stay late by no more than the echo delay plus 3 and no more than the
    fine timing's pre-echo reach allows."""
    size, guard_length, _ = model.geometry(mode, guard)
    delay = guard_length * share // 100
    paths = [(0, 1.0), (delay, 0.9j)]
    late = min(TIMING_TOLERANCE + delay, size // 24 + guard_length // 8 - FINE_MARGIN)
    tol_cfo = echo_offset_tolerance(seed, mode, guard, paths)
    cold_case(directory, name, seed, mode, guard, paths,
              extra={"tol_time": late, "tol_early": TIMING_TOLERANCE,
                     "tol_cfo": int(round(tol_cfo * model.PHASE_SCALE))})


def warm_case(directory, name, seed, mode, guard, error, expect, cfo=None, predicted_guard=None,
              noise=False, start_margin=None, reference=False):
    """A warm check of the second whole symbol, with the prediction off by error samples and the
    stream at cfo carrier spacings (the residual drift after the retained NCO word). With
    start_margin the start comes that many samples before the last sample that still lets the
    check run on the predicted symbol (2 Ng + 8 before its window), and a negative margin moves
    the check on by one symbol. A reference check takes any peak within 15 samples."""
    rng = np.random.default_rng(seed + 2000)
    if cfo is None:
        cfo = float(rng.uniform(-0.45, 0.45))
    size, guard_length, symbol = model.geometry(mode, guard)
    re, im, first = model.ofdm_stream(seed, mode, guard, 5, cfo, SNR_DB, [(0, 1.0)])
    if noise:
        re, im = model.noise_stream(seed, len(re))
    count0 = int(rng.integers(0, model.COUNT_MOD))
    predicted_guard = predicted_guard or guard
    args = base_args(seed)
    predicted = (count0 + first + symbol + error) % model.COUNT_MOD
    if start_margin is not None:
        args.update(start_at=first + symbol + error - 2 * guard_length - WARM_GATE - start_margin,
                    warm_shift=0 if start_margin >= 0 else 1)
    args.update(
        action=1, count0=count0, predicted=predicted, mode=model.MODE_CODE[mode],
        guard=model.GUARD_CODE[predicted_guard], expect=expect, exp_mode=model.MODE_CODE[mode],
        exp_guard=model.GUARD_CODE[guard], true_start=(count0 + first) % model.COUNT_MOD,
        symbol=symbol, tol_time=WARM_TIMING_TOLERANCE, tol_early=WARM_TIMING_TOLERANCE,
        cfo=int(round(cfo * model.PHASE_SCALE)),
        tol_cfo=int(round(CFO_TOLERANCE * model.PHASE_SCALE)), budget=4 * symbol,
        reference=int(reference))
    write_case(directory, name, re, im, args)


def timeout_case(directory, name, seed, max_fft, timeout, extra=None):
    tick = max_fft + max_fft // 4
    re, im = model.noise_stream(seed, (timeout + 1) * tick + 100)
    args = base_args(seed)
    args.update(expect=1, timeout=timeout, fail_at=timeout * tick,
                count0=int(np.random.default_rng(seed).integers(0, model.COUNT_MOD)))
    if extra:
        args.update(extra)
    write_case(directory, name, re, im, args)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--set", choices=["default", "sweep", "max2k", "limits"],
                        default="default")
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
        # one path only: the timing of these is checked for bias over the set
        for index, guard in enumerate(guards):
            add(f"awgn_2k_{guard.replace('/', '_')}", cold_case, 80 + index, "2K", guard,
                [(0, 1.0)])
        add("warm_pass_2k", warm_case, 40, "2K", "1/8", 1, 0)
        add("warm_fail_2k", warm_case, 41, "2K", "1/8", 5, 1)
        add("reset_2k", cold_case, 50, "2K", "1/16", two_path,
            extra={"reset_at": 3000, "late_symbols": 2})
        add("abort_2k", cold_case, 51, "2K", "1/4", two_path,
            extra={"abort_at": 4000, "late_symbols": 3})
        add("restart_2k", cold_case, 52, "2K", "1/8", two_path,
            extra={"restart_at": 7000, "late_symbols": 4})
        add("cfo_high_2k", cold_case, 53, "2K", "1/32", two_path, cfo=0.45)
        add("cfo_low_2k", cold_case, 54, "2K", "1/16", two_path, cfo=-0.45)
    if options.set == "default":
        for index, guard in enumerate(guards):
            extra = {"ratio": RATIO_5MHZ} if index == 2 else None
            add(f"cold_4k_{guard.replace('/', '_')}", cold_case, 20 + index, "4K", guard,
                three_path, extra=extra)
        add("cold_8k_1_32", cold_case, 30, "8K", "1/32", two_path)
        add("override_4k", cold_case, 60, "4K", "1/8", two_path,
            extra={"mode_auto": 0, "mode": 1, "guard_auto": 0, "guard": 2})
        add("warm_early_4k", warm_case, 42, "4K", "1/4", -2, 0)
        add("warm_late_4k", warm_case, 43, "4K", "1/32", -4, 1)
        # drift of the specification's size in both modes and both directions, then checks that
        # must fail: no signal, a guard longer than the true one and boundaries out of range
        for mode, guard, seed in (("2K", "1/32", 44), ("8K", "1/8", 45)):
            tag = mode.lower()
            for index, (error, cfo) in enumerate(((2, WARM_DRIFT_CFO), (-2, -WARM_DRIFT_CFO),
                                                  (2, -WARM_DRIFT_CFO), (-2, WARM_DRIFT_CFO))):
                sign = ("p" if error > 0 else "m") + ("p" if cfo > 0 else "m")
                add(f"warm_drift_{tag}_{sign}", warm_case, seed + 10 * index, mode, guard, error, 0,
                    cfo=cfo)
            add(f"warm_noise_{tag}", warm_case, seed + 50, mode, guard, 0, 1, noise=True)
            add(f"warm_guard_{tag}", warm_case, seed + 60, mode, "1/32", 0, 1,
                predicted_guard="1/4")
            add(f"warm_out_late_{tag}", warm_case, seed + 70, mode, guard, 5, 1)
            add(f"warm_out_early_{tag}", warm_case, seed + 80, mode, guard, -12, 1)
        # a start on the last sample that still checks the predicted symbol, and one sample later
        add("warm_start_last_2k", warm_case, 140, "2K", "1/16", 1, 0, start_margin=0)
        add("warm_start_late_2k", warm_case, 141, "2K", "1/16", 1, 0, start_margin=-1)
        # reference checks: a guess of the lead 12 late or 14 early passes, 20 late fails
        add("reference_late_2k", warm_case, 142, "2K", "1/8", 12, 0, reference=True)
        add("reference_early_2k", warm_case, 143, "2K", "1/32", -14, 0, reference=True)
        add("reference_out_2k", warm_case, 144, "2K", "1/8", 20, 1, reference=True)
        # echoes as strong as the main path near the guard length
        for mode, guard, share, seed in (("2K", "1/32", 50, 90), ("2K", "1/32", 90, 91),
                                         ("2K", "1/8", 90, 92), ("4K", "1/16", 90, 93),
                                         ("8K", "1/32", 90, 94)):
            add(f"echo_{mode.lower()}_{guard.replace('/', '_')}_{share}", echo_case, seed, mode,
                guard, share)
        # a clock 50 ppm slow slips the prefix 0.4 sample against its copy, and a channel with
        # its power at the band edges turns that into a third off every peak
        add("ppm_8k_1_8", cold_case, 97, "8K", "1/8", [(0, 1.0), (1, -0.7)], extra={"ppm": -50.0})
        add("timeout_8k", timeout_case, 70, 8192, 3)
        register_defaults = {"thr_mode": 0x6000, "thr_guard": 0x4000}
        add("regdefault_2k", cold_case, 55, "2K", "1/32", two_path, extra=register_defaults)
        add("regdefault_noise_8k", timeout_case, 72, 8192, 3, extra=register_defaults)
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
    if options.set == "sweep":
        for mode in model.MODES:
            for index, guard in enumerate(guards):
                for seed in range(3):
                    add(f"sweep_{mode}_{guard.replace('/', '_')}_{seed}", cold_case,
                        100 + 10 * seed + index + 40 * list(model.MODES).index(mode), mode, guard,
                        three_path if seed == 2 else two_path)
    with open(os.path.join(options.out, "cases.list"), "w") as handle:
        handle.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
