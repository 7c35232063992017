"""Stimulus, expected log and closed-loop checks of the fine timing unit tests."""

import argparse
import json
import pathlib
import sys

import numpy as np

import ft_model

# Window positions and path delays are in samples; a path at delay A is seen in the CIR of a
# window at position w at A - w.


def steps(base, changes):
    """Delay of the main path per symbol: base plus every change whose symbol has been reached."""
    return lambda symbol: base + sum(d for at, d in changes if symbol >= at)


def single(delay_of):
    return lambda symbol: [(delay_of(symbol), 1.0)]


def echo(delay_of, offset, amplitude):
    return lambda symbol: [(delay_of(symbol), 1.0), (delay_of(symbol) + offset, amplitude)]


TESTS = {
    # Single paths at integer and fractional delays, 2K at GI 1/8 and 8K at GI 1/4
    "paths2k": dict(size=11, guard=2, bound=64, symbols=26,
                    paths=single(lambda s: [30, 12, -9, 45.5, 3, 20.25, 60][s // 4])),
    "paths4k": dict(size=12, guard=1, bound=100, symbols=12, noise=0.05,
                    paths=single(lambda s: [-40, 90.75, 5][s // 4])),
    "paths8k": dict(size=13, guard=3, bound=127, symbols=14,
                    paths=single(lambda s: [200, -100, 57.5, 400][s // 4])),
    # A step in timing gives one move of the step's size (CIR one and two symbols late); some
    # windows acknowledge in the clock of the boundary rather than one clock before it
    "step2k": dict(size=11, guard=0, symbols=30, noise=0.02,
                   paths=single(steps(10, [(10, 10), (20, -8)])), step=[(10, 10), (20, -8)]),
    "step2k_lag2": dict(size=11, guard=0, symbols=30, lag=2, noise=0.02, same_clock=True,
                        paths=single(steps(10, [(10, 10), (20, -8)])), step=[(10, 10), (20, -8)]),
    "step8k": dict(size=13, guard=0, symbols=16, lag=2,
                   paths=single(steps(10, [(6, -10)])), step=[(6, -10)]),
    # Echo near the guard length at GI 1/32: the window stays ISI-free once it is
    "echo2k": dict(size=11, guard=0, symbols=30, noise=0.06, isi=True,
                   paths=echo(steps(20, []), 60, 0.7)),
    "echo8k": dict(size=13, guard=0, symbols=16, noise=0.06, isi=True,
                   paths=echo(steps(-6, []), 240, 0.8)),
    "preecho2k": dict(size=11, guard=2, symbols=16, noise=0.03, isi=True,
                      paths=lambda s: [(10, 1.0), (-2, 0.5)]),
    # Noise on the pilots does not dither a window that is in place
    "noise2k": dict(size=11, guard=1, symbols=40, noise=0.3, quiet=True,
                    paths=single(steps(8, []))),
    # Requests beyond the bound, and below minus the guard length
    "clamp2k": dict(size=11, guard=0, bound=16, symbols=28, same_clock=True,
                    paths=single(steps(8, [(4, 40), (14, -40)]))),
    "clampguard2k": dict(size=11, guard=0, bound=100, symbols=12,
                         paths=single(steps(8, [(4, -80)]))),
    # Reset in mid-scan (both passes) and a CIR in the first clock after reset
    "reset2k": dict(size=11, guard=2, symbols=14, bound=64, resets={4: 700, 9: 1500},
                    paths=single(steps(8, [(3, 30), (8, -20)]))),
    # Tracking not locked: no request; a pending request withdrawn at a boundary
    "enable2k": dict(size=11, guard=1, symbols=24, disabled=range(0, 5), withdraw=[9], late=[15],
                     paths=single(steps(30, [(9, 10), (15, 12)]))),
    # Tracking starts with the backoff window and a grid that gains one pilot class per symbol:
    # the aliased CIRs of the first two make no request, the third places the window
    "fill2k": dict(size=11, guard=3, bound=16, symbols=16, noise=0.02, isi=True, one_way=True,
                   paths=lambda s: [(64, 1.0), (70, 0.6), (90, 0.4)]),
    "fill8k": dict(size=13, guard=3, bound=16, symbols=24, noise=0.02, isi=True, one_way=True,
                   paths=lambda s: [(256, 1.0), (262, 0.5), (300, 0.3)]),
    # Placement after a coarse error of a quarter of the guard (GI 1/8) and of a whole guard
    # (GI 1/32), both signs, 2K and 8K, and of a whole guard early at GI 1/4 in 8K: one move of
    # the error's size, then bounded moves only; two with a drop of the estimator's store, and
    # the 8K whole-guard ones with the CIR two symbols late, so two old symbols follow the move
    **{f"place{k}k_{name}": dict(size=size, guard=guard, bound=16, symbols=16, noise=0.02,
                                  isi=True, place=error, drops=drops, quiet_after=10, lag=lag,
                                  paths=lambda s, e=error: [(8 + e, 1.0), (20 + e, 0.4)])
       for k, size, name, guard, error, drops, lag in [
           (2, 11, "q_early", 2, 64, [1], 1), (2, 11, "q_late", 2, -64, [], 1),
           (2, 11, "g_early", 0, 64, [], 1), (2, 11, "g_late", 0, -64, [], 1),
           (8, 13, "q_early", 2, 256, [], 1), (8, 13, "q_late", 2, -256, [2], 1),
           (8, 13, "g_early", 0, 256, [], 2), (8, 13, "g_late", 0, -256, [], 2),
           (8, 13, "g4_early", 3, 2048, [], 1)]},
    # Room for drift: a roomy channel keeps 2 samples at both ends, a tight one gets the middle
    "room2k_roomy": dict(size=11, guard=2, bound=16, symbols=20, noise=0.02, margins=2,
                         quiet_after=8, paths=lambda s: [(20, 1.0), (50, 0.5)]),
    "room2k_tight": dict(size=11, guard=0, bound=16, symbols=20, noise=0.02, margins=2,
                         quiet_after=10, paths=lambda s: [(30, 1.0), (82, 0.6)]),
    "room2k_mid": dict(size=11, guard=0, bound=16, symbols=20, noise=0.02, margins=2,
                       quiet_after=8, paths=lambda s: [(30, 1.0), (87, 0.6)]),
    # Warm wake: no placement, the partial grids move nothing, and a drift of 8 samples early is
    # corrected by a bounded move from the first complete grid
    "warm2k": dict(size=11, guard=2, bound=16, symbols=16, noise=0.02, warm=True, isi=True,
                   paths=lambda s: [(0, 1.0), (12, 0.4)]),
    # Channel profile: a three-path channel placed from afar, and a late window whose first path
    # reads before the window start (first clipped to 0) until the window has moved back
    "profile8k": dict(size=13, guard=2, bound=127, symbols=14, noise=0.02, profile=True,
                      paths=lambda s: [(100, 1.0), (130, 0.6), (190, 0.4)]),
    "profile2k": dict(size=11, guard=2, bound=16, symbols=14, noise=0.02, profile=True,
                      paths=lambda s: [(-20, 1.0), (15, 0.5)]),
    # Target window: drops between a load and its scan (the second on the step, so a complete
    # grid moves the window and sets no target), a drop before a load, and decisions after them
    "target2k": dict(size=11, guard=2, bound=16, symbols=28, noise=0.02, late_drops=[8, 16],
                     drops=[22], targets=True, paths=single(steps(24, [(16, 14)]))),
    # Hand-made CIRs: threshold ties, empty and saturated CIRs, equal peaks, window edges
    "scan": dict(raw=True),
}


# Drops placed at exact clocks. Offsets count from the edge that takes fft_ft_ready: the load
# (ce_fft_done) is taken at LOAD_EDGE, ft_fft_done comes at N + 5 and the decision is done, its
# request and target valid, at N + 31 (Latency), so it takes them at the edge N + 30. A load in
# the same clock as the drop counts before it (Target window). Points are ("cir", offset) for a drop around a CIR whose load
# completes the grid, or ("boundary", offset, same_clock) for a drop around the pulse of the
# boundary that takes that CIR's move. With `at` 3 every point is a placement, after a fall and
# rise of the enable.
LOAD_EDGE = -4
DECIDE_EDGE = 30


def decision_edge(size_log2):
    return (1 << size_log2) + DECIDE_EDGE


SWEEPS = {
    # (a) around the load, the edge of the load itself included
    "drop2k_load": dict(size=11, guard=2, points=[("cir", k) for k in range(-9, 3)]),
    # (b) through the scan: first reads, mid pass, between the passes, around ft_fft_done
    "drop2k_scan": dict(size=11, guard=2, points=[("cir", k) for k in
                                                  [0, 1, 2, 3, 4, 5, 512, 1026, 1027, 1028, 1029,
                                                   1030, 2050, 2051, 2052, 2053, 2054, 2055]]),
    # (c) around the end of the decision, a clock at a time
    "drop2k_decide": dict(size=11, guard=2,
                          points=[("cir", 2048 + k) for k in range(22, 40)]),
    "drop8k_decide": dict(size=13, guard=1,
                          points=[("cir", 8192 + k) for k in range(26, 35)]),
    # (d) after the decision, and around the boundary that takes its move
    "drop2k_boundary": dict(size=11, guard=2,
                            points=[("cir", 2048 + 31 + k) for k in [10, 40, 200]] +
                            [("boundary", k, 0) for k in range(-2, 3)] +
                            [("boundary", k, 1) for k in range(-1, 3)]),
    # The placement's CIR: before and after its load, in its scan, around its decision and its
    # boundary
    "drop2k_place": dict(size=11, guard=2, at=3,
                         points=[("cir", k) for k in [-6, -5, -3, -2, 600, 2052, 2077, 2078, 2079,
                                                      2080]] +
                         [("boundary", k, 0) for k in range(-2, 3)]),
}


def generate_sweep(name, folder, seed):
    """A sequence of CIRs on a path that steps between two delays. Each point refills the grid,
    and without `at` a fresh complete grid sets the target window before the path steps, so the
    point's own complete grid asks for a move. The point's drop falls at its clock, and the model
    takes it before or after the load and the decision as the clock says."""
    test = SWEEPS[name]
    size, guard = test["size"], test["guard"]
    at = test.get("at", ft_model.GRID_CLASSES)
    cold = at < ft_model.GRID_CLASSES
    rng = np.random.default_rng(seed)
    model = ft_model.FineTimingModel()
    model.size_log2, model.guard, model.bound, model.threshold, model.margin = \
        size, guard, 16, 1024, 8
    model.log_targets = True
    stim = [f"cfg {size - 11} {guard} 16 1024 8", "targetlog"]
    if not cold:
        stim.append("warm 1")
        model.warm = 1
    stim.append("enable 1")
    model.enable = 1
    log = []
    positions = []
    paths = []
    decide = decision_edge(size)
    delay = [20]

    def symbol_step(cir_drop=None, bound_drop=None):
        symbol = len(positions)
        positions.append(model.window_pos)
        paths.append([(delay[0], 1.0)])
        gap = int(rng.integers(5, 40))
        same = 0
        if bound_drop is not None:
            offset, same = bound_drop
            stim.append(f"bounddrop {offset}")
        stim.append(f"boundary {gap} {same}")
        model.boundary(log)
        if bound_drop is not None:
            model.drop(log)
        reference = positions[symbol]
        if cir_drop is not None:
            stim.append(f"cirdrop {cir_drop}")
            if cir_drop < LOAD_EDGE:
                model.drop(log)
        fill = model.load(log)
        classes = None
        if fill < ft_model.GRID_CLASSES:
            classes = {(symbol - k) % 4 for k in range(fill)}
        cir = ft_model.channel_cir(size, [(d - reference, a) for d, a in paths[symbol]], 0.02,
                                   rng, classes=classes)
        stim.append(f"cir {reference} {symbol % 32} -1")
        stim.extend(f"{re} {im}" for re, im in cir)
        if cir_drop is not None and LOAD_EDGE <= cir_drop <= decide:
            model.drop(log)
        line = model.cir(log, cir, reference, fill, defer=True)
        if cir_drop is not None and cir_drop > decide:
            model.drop(log)
        log.append(line + model.target_suffix())

    def bare_boundary():
        stim.append(f"boundary {int(rng.integers(5, 40))} 0")
        model.boundary(log)

    for index, point in enumerate(test["points"]):
        if cold:
            # the path only moves later, so every placement is from a window free of ISI
            delay[0] = 20 + 14 * index
            if model.request is not None:
                bare_boundary()
            stim.append("enable 0")
            model.enable = 0
            bare_boundary()
            stim.append("enable 1")
            model.enable = 1
        else:
            delay[0] = 20 + 14 * (index % 2)
        while model.fill < at - 1:
            symbol_step()
        if not cold:
            # a fresh complete grid sets the target window, and the path then steps, so the
            # point's own CIR asks for a move
            symbol_step()
            delay[0] = 34 - 14 * (index % 2)
        if point[0] == "cir":
            symbol_step(cir_drop=point[1])
        else:
            symbol_step()
            symbol_step(bound_drop=point[1:])
    for _ in range(ft_model.GRID_CLASSES + 1):
        symbol_step()
    stim.append("end")

    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "stim.txt").write_text("\n".join(stim) + "\n")
    (folder / "expected.txt").write_text("\n".join(log) + "\n")
    meta = dict(positions=positions, paths=paths, guard_len=(1 << size) // 32 << guard,
                step=[], isi=False, quiet=False, bound=16)
    (folder / "meta.json").write_text(json.dumps(meta))


def raw_cirs(rng):
    """(size_log2, guard, threshold, CIR by address) for the scan test."""
    cirs = []

    def blank(size_log2):
        return [(0, 0)] * (1 << (size_log2 - 1))

    def put(cir, entries):
        cir = list(cir)
        for address, value in entries.items():
            cir[address] = value
        return cir

    # Exactly at and just below the threshold: 2^24 * 1024 / 2^16 = 2^18 = 512^2
    cirs.append((11, 0, 1024, put(blank(11), {10: (4096, 0), 5: (512, 0), 3: (511, 22),
                                              30: (0, -512), 31: (-511, 0)})))
    cirs.append((11, 0, 1024, blank(11)))
    # Equal peaks, the earlier in delay order (a negative bin) wins
    cirs.append((11, 1, 2048, put(blank(11), {1000: (3000, -4000), 20: (-4000, 3000)})))
    # Saturated values in 2K and 8K
    cirs.append((11, 3, 65535, [(-32768, -32768)] * 1024))
    cirs.append((13, 0, 1, [(-32768, -32768)] * 4096))
    # Energy window edge at 3 Ng / 2 = 96 bins after the first path (GI 1/32, 2K)
    cirs.append((11, 0, 1024, put(blank(11), {900: (2000, 0), 996: (500, 0), 997: (500, 0),
                                              50: (2000, 0)})))
    # Threshold 0: every non-zero bin counts
    cirs.append((11, 2, 0, put(blank(11), {200: (1, 0), 600: (0, -1), 700: (9000, 9000)})))
    # Random CIRs and thresholds
    for _ in range(6):
        size_log2 = int(rng.choice([11, 12, 13]))
        bins = 1 << (size_log2 - 1)
        scale = int(rng.choice([4, 300, 32767]))
        values = rng.integers(-scale, scale + 1, size=(bins, 2))
        threshold = int(rng.choice([0, 1, 8192, 65535, int(rng.integers(0, 65536))]))
        cirs.append((size_log2, int(rng.integers(0, 4)), threshold,
                     [(int(re), int(im)) for re, im in values]))
    return cirs


def generate_raw(folder, seed):
    rng = np.random.default_rng(seed)
    model = ft_model.FineTimingModel()
    model.enable = 1
    # no placement, so every CIR is scanned with its own threshold
    model.warm = 1
    stim = ["warm 1", "enable 1"]
    log = []
    for size_log2, guard, threshold, cir in raw_cirs(rng):
        model.size_log2, model.guard, model.threshold = size_log2, guard, threshold
        stim.append(f"cfg {size_log2 - 11} {guard} {model.bound} {threshold} {model.margin}")
        stim.append(f"boundary {int(rng.integers(0, 40))} 0")
        model.boundary(log)
        reference = model.window_pos
        stim.append(f"cir {reference} 0 -1")
        stim += [f"{re} {im}" for re, im in cir]
        model.cir(log, cir, reference, model.load(log))
    stim.append("end")
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "stim.txt").write_text("\n".join(stim) + "\n")
    (folder / "expected.txt").write_text("\n".join(log) + "\n")
    meta = dict(positions=[], paths=[], guard_len=0, step=[], isi=False, quiet=False)
    (folder / "meta.json").write_text(json.dumps(meta))


# Two-branch build: both lanes' CIRs, each the channel of its own branch scaled by the root of
# its weight, with its own exponent. mask gives the lanes that contribute. The first lane is
# the strong one unless said otherwise.
TWO_LANE_TESTS = {
    # branch 1 sees an early echo that branch 0 lacks; with a high weight it sets the first path
    "two2k_weights": dict(size=11, guard=2, symbols=14, exponents=(4, 2), mask=3,
                          weights=(0.3, 1.0),
                          paths=([(40, 1.0)], [(28, 0.5), (40, 0.8)])),
    # the same channels with branch 1 weak: its early path falls below the threshold
    "two2k_weak": dict(size=11, guard=2, symbols=14, exponents=(4, 2), mask=3,
                       weights=(1.0, 0.02),
                       paths=([(40, 1.0)], [(28, 0.5), (40, 0.8)])),
    # branch 1 out of the profile (weight zero): its strong early path and its larger exponent
    # are ignored
    "two2k_masked": dict(size=11, guard=2, symbols=14, exponents=(2, 6), mask=1,
                         weights=(1.0, 1.0),
                         paths=([(40, 1.0)], [(20, 1.0)])),
    # 8K, the second lane with the larger exponent and a late echo
    "two8k_weights": dict(size=13, guard=1, symbols=10, exponents=(3, 5), mask=3,
                          weights=(0.6, 1.0),
                          paths=([(100, 1.0)], [(100, 0.4), (170, 0.7)])),
}


def generate_two(name, folder, seed):
    """Lag-one CIRs of two branches over a filling grid, scanned and decided by the model."""
    test = TWO_LANE_TESTS[name]
    size, guard = test["size"], test["guard"]
    bound, threshold, margin = 16, 1024, 8
    rng = np.random.default_rng(seed)
    model = ft_model.FineTimingModel()
    model.size_log2, model.guard, model.bound = size, guard, bound
    model.threshold, model.margin = threshold, margin
    stim = [f"cfg {size - 11} {guard} {bound} {threshold} {margin}"]
    log = []
    positions = []
    stim.append("enable 1")
    model.enable = 1
    contributing = [bool(test["mask"] >> lane & 1) for lane in range(2)]
    for symbol in range(test["symbols"]):
        positions.append(model.window_pos)
        stim.append(f"boundary {int(rng.integers(0, 40))} 0")
        model.boundary(log)
        reference = positions[symbol]
        fill = model.load(log)
        classes = None
        if fill < ft_model.GRID_CLASSES:
            classes = {(symbol - k) % 4 for k in range(fill)}
        cirs = []
        for lane in range(2):
            # the exponent scales the lane down as the FFT would, so larger exponents mean
            # larger channels; the root of the weight scales the amplitude
            scale = 8192.0 * np.sqrt(test["weights"][lane]) / 2 ** test["exponents"][lane]
            paths = [(d - reference, a) for d, a in test["paths"][lane]]
            cirs.append(ft_model.channel_cir(size, paths, 0.01, rng, scale=scale,
                                             classes=classes))
        lanes = ft_model.Lanes(cirs, test["exponents"], contributing)
        stim.append(f"cir2 {reference} {test['exponents'][0]} {test['exponents'][1]} "
                    f"{test['mask']} -1")
        stim += [f"{a[0]} {a[1]} {b[0]} {b[1]}" for a, b in zip(*cirs)]
        model.cir(log, lanes, reference, fill)
    stim.append("end")
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "stim.txt").write_text("\n".join(stim) + "\n")
    (folder / "expected.txt").write_text("\n".join(log) + "\n")
    meta = dict(positions=positions, paths=[], guard_len=(1 << size) // 32 << guard, step=[],
                isi=False, quiet=False, one_way=False, profile=False, place=None, margins=None,
                bound=bound, quiet_after=None, warm=False, targets=False)
    (folder / "meta.json").write_text(json.dumps(meta))


def isi_free(paths, position, guard_len):
    delays = [d for d, _ in paths]
    return min(delays) - position >= 0 and max(delays) - position <= guard_len


def generate(name, folder, seed):
    if name in SWEEPS:
        generate_sweep(name, folder, seed)
        return
    if name in TWO_LANE_TESTS:
        generate_two(name, folder, seed)
        return
    test = TESTS[name]
    if test.get("raw"):
        generate_raw(folder, seed)
        return
    size, guard = test["size"], test["guard"]
    bound, threshold, margin = test.get("bound", 16), test.get("threshold", 1024), 8
    lag = test.get("lag", 1)
    rng = np.random.default_rng(seed)
    model = ft_model.FineTimingModel()
    model.size_log2, model.guard, model.bound = size, guard, bound
    model.threshold, model.margin = threshold, margin
    stim = [f"cfg {size - 11} {guard} {bound} {threshold} {margin}"]
    log = []
    positions = []
    disabled = test.get("disabled", range(0))
    resets = test.get("resets", {})
    skip_boundary = False

    def cir_lines(symbol, reference, reset_at=-1, fill=0):
        # the grid holds the classes of the last `fill` symbols loaded
        classes = None
        if 0 < fill < ft_model.GRID_CLASSES:
            classes = {(symbol - k) % 4 for k in range(fill)}
        cir = ft_model.channel_cir(size, [(d - reference, a) for d, a in test["paths"](symbol)],
                                   test.get("noise", 0.0), rng, classes=classes)
        lines = [f"cir {reference} {symbol % 32} {reset_at}"]
        lines += [f"{re} {im}" for re, im in cir]
        return cir, lines

    if test.get("warm"):
        stim.append("warm 1")
        model.warm = 1
    after_reset = False
    for symbol in range(test["symbols"]):
        enable = 0 if symbol in disabled else 1
        if enable != model.enable:
            stim.append(f"enable {enable}")
            model.enable = enable
        positions.append(model.window_pos)
        if skip_boundary:
            skip_boundary = False
        else:
            same = int(rng.integers(0, 2)) if test.get("same_clock") else 0
            stim.append(f"boundary {int(rng.integers(0, 40))} {same}")
            model.boundary(log)
        source = symbol - lag + 1
        if source < 0:
            continue
        reference = positions[source]
        if symbol in test.get("drops", []):
            stim.append("drop")
            model.drop(log)
        if symbol in resets:
            fill = 0 if after_reset else model.load(log)
            _, lines = cir_lines(source, reference, resets[symbol], fill)
            stim += lines
            model.reset_unit()
            log.append("ready_after_reset")
            after_reset = True
        fill = 0 if after_reset else model.load(log)
        after_reset = False
        cir, lines = cir_lines(source, reference, fill=fill)
        if symbol in test.get("late_drops", []):
            # the drop falls between the estimator's load and the scan of its CIR
            stim.append("droplate")
            model.drop(log)
        stim += lines
        model.cir(log, cir, reference, fill)
        if symbol in test.get("withdraw", []) and model.request is not None:
            stim.append("enable 0")
            stim.append("notake")
            model.enable = 0
            model.boundary(log, take=False)
            stim.append("enable 1")
            model.enable = 1
            skip_boundary = True
        if symbol in test.get("late", []) and model.request is not None:
            stim.append("notake")
            model.boundary(log, take=False)
            skip_boundary = True
    stim.append("end")

    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "stim.txt").write_text("\n".join(stim) + "\n")
    (folder / "expected.txt").write_text("\n".join(log) + "\n")
    paths = [test["paths"](s) for s in range(len(positions))]
    meta = dict(positions=positions, paths=paths, guard_len=(1 << size) // 32 << guard,
                step=test.get("step", []), isi=test.get("isi", False), quiet=test.get("quiet", False),
                one_way=test.get("one_way", False), profile=test.get("profile", False),
                place=test.get("place"), margins=test.get("margins"), bound=bound,
                quiet_after=test.get("quiet_after"), warm=test.get("warm", False),
                targets=test.get("targets", False))
    (folder / "meta.json").write_text(json.dumps(meta, default=lambda c: [c.real, c.imag]))


def check(name, folder):
    folder = pathlib.Path(folder)
    expected = (folder / "expected.txt").read_text().split("\n")
    out_file = folder / "out.txt"
    if not out_file.exists():
        print(f"{name}: FAIL, no simulator output")
        return False
    got = out_file.read_text().split("\n")
    failures = []
    if got and got[-1].strip() == "":
        got = got[:-1]
    if expected and expected[-1].strip() == "":
        expected = expected[:-1]
    if not got or got[-1] != "end":
        failures.append("simulation did not reach the end of the stimulus")
    else:
        got = got[:-1]
    for index, (want, have) in enumerate(zip(expected, got)):
        if want != have:
            failures.append(f"line {index + 1}: expected '{want}', got '{have}'")
            break
    if len(expected) != len(got):
        failures.append(f"{len(got)} log lines, expected {len(expected)}")

    # Closed-loop properties of the model's trajectory, which is the design's when the logs agree
    meta = json.loads((folder / "meta.json").read_text())
    positions = [ft_model.wrap16(w) for w in meta["positions"]]
    paths, guard_len = meta["paths"], meta["guard_len"]
    moves = [int(line.split()[1]) for line in expected if line.startswith(("move", "place"))]
    places = [int(line.split()[1]) for line in expected if line.startswith("place")]
    bounded = [int(line.split()[1]) for line in expected if line.startswith("move")]
    move_symbols = [s for s in range(1, len(positions)) if positions[s] != positions[s - 1]]
    figures = [f"{len(moves)} moves"]
    for at, size in meta["step"]:
        after = [positions[s] - positions[s - 1] for s in move_symbols if at < s <= at + 6]
        if after != [size]:
            failures.append(f"step of {size} at symbol {at}: moves {after}")
    if meta["step"]:
        settled = [s for s in move_symbols if all(not (at < s <= at + 6) for at, _ in meta["step"])
                   and s > 6]
        if settled:
            failures.append(f"moves outside the step responses at symbols {settled}")
    if meta["isi"]:
        free = [isi_free(p, w, guard_len) for p, w in zip(paths, positions)]
        if True not in free:
            failures.append("window never reached the ISI-free region")
        else:
            locked = free.index(True)
            left = [s for s in range(locked, len(free)) if not free[s]]
            if left:
                failures.append(f"window left the ISI-free region at symbols {left}")
            figures.append(f"ISI-free from symbol {locked}")
    if meta.get("one_way") and moves and min(moves) < 0 < max(moves):
        failures.append(f"moves {moves} go both ways")
    if meta.get("bound") is not None and any(abs(m) > meta["bound"] for m in bounded):
        failures.append(f"moves {bounded} beyond the bound {meta['bound']}")
    if meta.get("place") is not None:
        # the first path reads up to 3 samples early, so the move lands it on the margin
        if len(places) != 1 or abs(places[0] - meta["place"]) > 4 or not moves or \
                moves[0] != places[0]:
            failures.append(f"placements {places} of moves {moves}, expected one of about"
                            f" {meta['place']} first")
        figures.append(f"placement {places}")
    if meta.get("warm") and places:
        failures.append(f"placement {places} after a warm wake")
    if meta.get("quiet_after") is not None:
        late = [s for s in move_symbols if s > meta["quiet_after"]]
        if late:
            failures.append(f"moves at symbols {late} on a static channel")
    if meta.get("margins") is not None:
        need = meta["margins"]
        for s in range(len(positions) - 6, len(positions)):
            delays = [d for d, _ in paths[s]]
            early = min(delays) - positions[s]
            late = positions[s] + guard_len - max(delays)
            if early < need or late < need:
                failures.append(f"symbol {s}: first path {early} inside the window, last path"
                                f" {late} inside the guard, want {need}")
                break
        figures.append(f"first path {min(d for d, _ in paths[-1]) - positions[-1]} inside,"
                       f" last {positions[-1] + guard_len - max(d for d, _ in paths[-1])}"
                       " inside the guard")
    if meta.get("profile"):
        fields = [line.split() for line in expected if line.startswith("scan")][-1]
        at = fields.index("profile")
        valid, first, spread = (int(v) for v in fields[at + 1:at + 4])
        delays = [d for d, _ in paths[-1]]
        true_first = min(delays) - positions[-1]
        true_spread = max(delays) - min(delays)
        # leakage reads the first path up to 3 samples early and the last as much late
        if not valid or abs(first - true_first) > 3 or not 0 <= spread - true_spread <= 6:
            failures.append(f"profile {valid} {first} {spread}, paths from {true_first} over"
                            f" {true_spread} samples")
        figures.append(f"profile {first} {spread} for paths at {true_first} over {true_spread}")
    scans = [line.split() for line in expected if line.startswith("scan")]
    targets = [int(fields[-1]) for fields in scans if fields[-2:-1] == ["1"]]
    target_drops = expected.count("target_drop")
    figures.append(f"{len(set(targets))} target positions, {target_drops} target drops")
    if meta.get("targets"):
        # every drop clears a target, a complete grid loaded before a drop sets none, and the
        # decisions after the last drop set it again
        stale = [index for index, line in enumerate(expected) if line == "target_drop"
                 and index + 1 < len(expected) and expected[index + 1].startswith("scan")
                 and expected[index + 1].endswith("target 0")]
        if target_drops < 3 or len(stale) < 2 or scans[-1][-2:-1] != ["1"]:
            failures.append(f"{target_drops} target drops, {len(stale)} stale scans,"
                            f" last scan {' '.join(scans[-1][-3:])}")
    if meta["quiet"] and moves:
        failures.append(f"moves {moves} on a window in place")
    if failures:
        print(f"{name}: FAIL")
        for failure in failures:
            print(f"  {failure}")
        return False
    result = f"{name}: PASS, {len(expected)} log lines match, " + ", ".join(figures)
    (folder / "result.txt").write_text(result + "\n")
    print(result)
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["gen", "check"])
    parser.add_argument("name", choices=sorted(TESTS) + sorted(SWEEPS) + sorted(TWO_LANE_TESTS))
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.action == "gen":
        generate(args.name, args.folder, args.seed)
        return 0
    return 0 if check(args.name, args.folder) else 1


if __name__ == "__main__":
    sys.exit(main())
