"""Generates a channel-estimator test case from the model and checks the testbench log against it.

usage: run_ce.py runs CASE                  prints the testbench runs of CASE (CASE or its parts)
       run_ce.py gen RUN OUTDIR            writes OUTDIR/RUN.stim
       run_ce.py args RUN OUTDIR           prints the testbench plusargs of RUN
       run_ce.py check CASE OUTDIR [LOG]   reads OUTDIR/LOG.log (each part's own log), exits 1 on
                                           any failed check and 2 when a check cannot run
       run_ce.py known CASE                prints the known-issue line of CASE
"""

import os
import sys
import traceback

import numpy as np

import ce_model as m

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.model import channel, mer, rx  # noqa: E402
from dv.model.params import OUT_FRAC_BITS, OUT_IQ_W, Geometry  # noqa: E402

# Error bounds, in carrier LSBs, of the fixed-point unit against the floating-point model
DATA_BOUND = 2.0
CHAN_BOUND = 3.0
LOAD_BOUND = 3.0 * 2 ** (m.FFT_W - m.CE_W - 1)
# Stored pilot rotated to the current window against the current pilot, radians, where |H| is at
# least half the nominal 2^(CE_W-4) (the probe sees pilots before the division by the boost)
PHASE_BOUND = 0.05
PHASE_MIN_MAGNITUDE = 2 ** (m.CE_W - 5)
# Estimate MSE against the true channel, design over model, in dB, where the Wiener map is in force
MSE_BOUND_DB = 0.1
# Mean estimate error against the model over the carriers of symbols with a target window turn, in
# LSB, each error turned by e^{+j k phi} into the frame of the weighted sum. The sum and the turn
# back both round half up, which leaves a mean well below the bound, while a rounding constant that
# is off by a few fraction LSBs of the sum moves this mean long before any other figure. The mean
# is judged over enough carriers that its noise is a few hundredths of an LSB.
TURN_BIAS_BOUND = 0.04
TURN_BIAS_MIN_CARRIERS = 5000
# After a warm start: the first symbol in must leave, valid, in the drain three symbols later (the
# ring's delay), and the MER of the first outputs, held estimates included, must be within the
# specification's 0.5 dB of the reference receiver's two-sided interpolation where a case asks for
# it. After a cold start the first symbol sent is the fourth in, three drains later, the first
# whose time interpolation has pilots on both sides in every class.
WAKE_DRAINS = 3
COLD_FIRST_SENT = 3
WAKE_SYMBOLS = 8
MER_BOUND_DB = 0.5

# Equalized I/Q in the output format. The saturation rule is the top level's (dv/model/mer.py): a
# data carrier at the limit in the design or in the model leaves both MER pools, and the design
# must not reach it alone more often than the model does
OUT_MAX = 2 ** (OUT_IQ_W - 1) - 1

# A deep-fade case must hold estimates this far below the format's unit magnitude 2^(CE_W-4)
NULL_DEPTH = 2.0 ** -5

# Window positions: moves of several sizes and signs, three in a row so that the three buffered
# symbols carry three different windows, and one while the ring is full
MOVES_A = {10: 3, 14: -5, 15: 1, 16: -1, 21: 7, 26: -2}
MOVES_B = {9: -4, 13: 2, 14: 6, 15: -3, 20: 1}


def windows(count, moves, start=0):
    result, window = [], start
    for index in range(count):
        window += moves.get(index, 0)
        result.append(window)
    return result


CASES = {
    "static_moves": dict(mode="2k", profile="static", windows=windows(30, MOVES_A), seed=10,
                         offset=2, pilot_phase=1, first_count=3, invalidate=(), snr_db=50.0,
                         phase_check=True),
    "two_path": dict(mode="2k", profile="two_path", windows=windows(30, MOVES_A), seed=11,
                     offset=0, pilot_phase=1, first_count=0, invalidate=()),
    "three_path": dict(mode="2k", profile="three_path", windows=windows(28, MOVES_B, 40), seed=12,
                       offset=3, pilot_phase=2, first_count=265, invalidate=()),
    "rural": dict(mode="2k", profile="rural", windows=windows(22, MOVES_A, 65530), seed=13,
                  offset=-2, pilot_phase=0, first_count=100, invalidate=(12,), search_walks=2),
    "urban": dict(mode="2k", profile="urban", windows=windows(24, MOVES_B), seed=14, offset=1,
                  pilot_phase=3, first_count=7, invalidate=(), boost=1.5,
                  cuts={9: ("X", 700), 16: ("R", 1000)}),
    "urban_8k": dict(mode="8k", profile="urban", windows=windows(16, {8: 5, 9: -3, 10: 2}),
                     seed=15, offset=-5, pilot_phase=2, first_count=268, invalidate=()),
    # Warm starts: from reset and after an invalidate, at the accuracy target's 25 dB, with a
    # window move among the first outputs
    "wake_static": dict(mode="2k", profile="static", windows=windows(22, {10: 2, 13: -1}),
                        seed=16, offset=0, pilot_phase=2, first_count=130, invalidate=(8,),
                        warm=(0, 8), snr_db=25.0, wake=True, wake_mer_check=True),
    "wake_rural": dict(mode="2k", profile="rural", windows=windows(22, {10: 2, 13: -1}),
                       seed=17, offset=0, pilot_phase=1, first_count=269, invalidate=(8,),
                       warm=(0, 8), snr_db=25.0, wake=True),
    "wake_urban_8k": dict(mode="8k", profile="urban", windows=windows(20, {9: -2}), seed=18,
                          offset=0, pilot_phase=3, first_count=41, invalidate=(8,), warm=(0, 8),
                          snr_db=25.0, wake=True),
    # A carrier loop still settling: the common phase moves 14.3 degrees a symbol, as in 8K
    # 0.035 carrier spacing from the frequency, and the first outputs hold pilots up to three
    # symbols from their target
    "wake_phase_ramp": dict(mode="2k", profile="static", windows=windows(22, {10: 2, 13: -1}),
                            seed=27, offset=0, pilot_phase=2, first_count=130, invalidate=(8,),
                            warm=(0, 8), snr_db=25.0, wake=True, wake_mer_check=True,
                            phase_step=2600),
    # The same ramp with no step from the tracking unit, as after a warm wake: the estimator
    # measures the step on the continual pilots while its ring fills
    "wake_own_step": dict(mode="2k", profile="static", windows=windows(22, {10: 2, 13: -1}),
                          seed=27, offset=0, pilot_phase=2, first_count=130, invalidate=(8,),
                          warm=(0, 8), snr_db=25.0, wake=True, wake_mer_check=True,
                          phase_step=2600, phase_pulses=False),
    # A sampling loop still pulling in as well: the timing drifts by 0.1 sample a symbol, which
    # turns bins K/4 apart by 2,662 units of 2^-16 turn a symbol
    "wake_slope_ramp": dict(mode="2k", profile="static", windows=windows(22, {10: 2, 13: -1}),
                            seed=28, offset=0, pilot_phase=2, first_count=130, invalidate=(8,),
                            warm=(0, 8), snr_db=25.0, wake=True, wake_mer_check=True,
                            phase_step=2600, phase_slope=2662),
    # Cold and warm starts in turn: cold from reset, warm after an invalidate, cold after the next
    # invalidate, and warm after a reset in mid-symbol. A cold start sends nothing before the
    # fourth symbol in, a warm start sends from the first.
    "cold_warm": dict(mode="2k", profile="rural", windows=windows(42, {5: 2, 14: -1, 35: 1}),
                      seed=29, offset=0, pilot_phase=1, first_count=60, invalidate=(10, 21),
                      warm=(10, 32), cuts={31: ("R", 900)}, snr_db=25.0, wake=True),
    # Symbols never sent: the one after the first gap has no pilot of three classes within three
    # symbols and must leave without a valid estimate there
    # Two equal static paths: fades to within a few LSB of zero, at 25 dB
    "null": dict(mode="2k", profile="null", windows=windows(16, {9: 2}), seed=26, offset=0,
                 pilot_phase=1, first_count=20, invalidate=(), snr_db=25.0, null_check=True),
    # Restarts against the IFFT load: just after a symbol's end (load written, done not given),
    # just after a start (nothing written), in mid-symbol and while idle
    "load_cancel": dict(mode="2k", profile="two_path", windows=windows(26, {13: 1}), seed=31,
                        offset=0, pilot_phase=1, first_count=40, invalidate=(21,),
                        cuts={8: ("XE", 0), 9: ("X", 0), 15: ("X", 400)}, cancel_check=True),
    "gaps": dict(mode="2k", profile="two_path", windows=windows(18, {12: 1}), seed=19, offset=-1,
                 pilot_phase=0, first_count=200, invalidate=(), skips={10: 4, 11: 4}),
    # Loads while the held gains are refilled: the first step after each reset comes 2, 7, 12 and
    # 17 clocks before the load of the next symbol (start_gaps), while the twelve gains take up to
    # 17 clocks to refill. That symbol's bypassed pilots are three symbols from its target, so its
    # IFFT load takes them with the turned gains of every band, and each warm start sends the held
    # outputs after it.
    "refill_window": dict(mode="2k", profile="static", windows=windows(24, {9: 1, 15: -2}),
                          seed=30, offset=0, pilot_phase=1, first_count=40, invalidate=(),
                          warm=(0, 6, 12, 18), snr_db=35.0, phase_step=2600, phase_slope=2662,
                          cuts={5: ("R", 900), 11: ("R", 900), 17: ("R", 900)},
                          start_gaps={0: 0, 6: 5, 12: 10, 18: 15}),
}


# Wiener maps and interpolation settings, applied before the symbol of the given index: a bank is
# ("design", profile kind, spread in samples, SNR in dB) or ("random", seed)
INTERP_CODES = {"linear": 0, "wiener": 1, "hold": 2}
SCHEDULES = {
    "wiener_rural": {0: [("bank", ("design", "exponential", 8.0, 20.0))],
                     8: [("mode", "wiener")]},
    "wiener_urban": {0: [("bank", ("design", "exponential", 1.0, 30.0)), ("mode", "wiener")],
                     10: [("bank", ("design", "uniform", 64.0, 15.0))]},
    "wiener_sets": {0: [("bank", ("random", 31)), ("mode", "wiener")],
                    11: [("bank", ("random", 32))],
                    17: [("mode", "linear")],
                    20: [("mode", "hold")]},
    "wiener_urban_8k": {0: [("bank", ("design", "uniform", 64.0, 25.0)), ("mode", "wiener")]},
    "wiener_long": {0: [("bank", ("random", 33)), ("mode", "wiener")]},
    # The urban paths (0 to 46 samples) 55 to 65 samples into the window, with fine timing's
    # target window 8 samples before the first path, then no target, then the target again in
    # the hold mode
    "target_window": {0: [("target", -8)], 9: [("target", None)], 15: [("target", -8)],
                      21: [("mode", "hold")], 24: [("mode", "linear")]},
}

CASES.update({
    "wiener_rural": dict(mode="2k", profile="rural", windows=windows(22, MOVES_A, 65530), seed=21,
                         offset=-2, pilot_phase=0, first_count=100, invalidate=(), snr_db=20.0,
                         mse_from=8),
    "wiener_urban": dict(mode="2k", profile="urban", windows=windows(24, MOVES_B), seed=22,
                         offset=1, pilot_phase=3, first_count=7, invalidate=(), snr_db=15.0,
                         mse_from=10),
    "wiener_sets": dict(mode="2k", profile="three_path", windows=windows(22, MOVES_B, 40),
                        seed=23, offset=3, pilot_phase=2, first_count=265, invalidate=(),
                        snr_db=30.0),
    "wiener_urban_8k": dict(mode="8k", profile="urban", windows=windows(10, {6: 4, 7: -2}),
                            seed=24, offset=-5, pilot_phase=1, first_count=30, invalidate=(),
                            snr_db=25.0, mse_from=3),
    "wiener_long": dict(mode="2k_long", profile="two_path", windows=windows(12, {7: 2}),
                        seed=25, offset=0, pilot_phase=0, first_count=50, invalidate=(),
                        snr_db=30.0),
    "target_window": dict(mode="2k", profile="urban", windows=windows(28, MOVES_B, 65536 - 59),
                          seed=29, offset=1, pilot_phase=1, first_count=60, invalidate=(),
                          snr_db=25.0, target_check=True),
})

# The documents' typical urban profile at 2K in an 8 MHz channel, static, as in t2k_sleep_agc
POSITION_GEOMETRY = Geometry("2K", "1/4", 8)
TU_DELAYS_US, TU_POWERS_DB = channel.PROFILES["TU"]
m.PROFILES["tu"] = [(delay * 1e-6 * POSITION_GEOMETRY.elementary_rate, power, 0.0)
                    for delay, power in zip(TU_DELAYS_US, TU_POWERS_DB)]

# First path this many samples into the window, with no ISI while the last path stays inside the
# guard: where the reference receiver places it, where t2k_sleep_agc sampled before fine timing's
# placement, a third and two thirds of the room, and as far from its end as the first is from
# its start
POSITION_ROOM = int(POSITION_GEOMETRY.guard_length - m.PROFILES["tu"][-1][0])
POSITIONS = (rx.WINDOW_MARGIN, 59, round(POSITION_ROOM / 3), round(2 * POSITION_ROOM / 3),
             POSITION_ROOM - rx.WINDOW_MARGIN)
POSITION_BANK = ("design", "uniform", 64.0, 25.0)
# window_positions drives fine timing's target window as after its placement, the window that
# puts the first path at the reference receiver's margin; window_positions_fixed drives none
POSITION_GROUPS = {"window_positions": True, "window_positions_fixed": False}
GROUPS = {group: [] for group in POSITION_GROUPS}
for group, turned in POSITION_GROUPS.items():
    for interp in ("linear", "wiener"):
        for position in POSITIONS:
            part = "%s_%s_%d" % (group, interp, position)
            GROUPS[group].append(part)
            CASES[part] = dict(mode="2k", profile="tu", windows=windows(20, {}), seed=29,
                               offset=1, pilot_phase=0, first_count=20, invalidate=(),
                               snr_db=25.0, first_path=position, interp=interp, mse_from=3,
                               group=group)
            actions = []
            if interp == "wiener":
                actions += [("bank", POSITION_BANK), ("mode", "wiener")]
            if turned:
                target = CASES[part]["windows"][0] + position - rx.WINDOW_MARGIN
                actions.append(("target", target))
                CASES[part]["reference_check"] = True
            if actions:
                SCHEDULES[part] = {0: actions}

# Two-branch build: branch 1's instance with a weight below one and with a weight of one, with and
# without the target window turn; invalidates given as the branch's own drop; search walks given as
# symbols whose branch valid bit is low
TWO_BRANCH = {"branch_weight": ("target_window", dict(weight=23170)),
              "branch_unit_weight": ("target_window", dict(weight=m.WEIGHT_ONE)),
              "branch_drop": ("cold_warm", dict(drop=True)),
              "branch_walks": ("rural", dict(branch_walks=True))}
for part, (base, extra) in TWO_BRANCH.items():
    CASES[part] = dict(CASES[base], **extra)
    if base in SCHEDULES:
        SCHEDULES[part] = SCHEDULES[base]
# G against w times the model's estimate, in LSB: the estimate's bound scaled by the weight, and
# the rounding of G
WEIGHTED_ROUNDING = 1.0

KNOWN_ISSUES = {}


def bank_words(bank, n_fft):
    if bank[0] == "random":
        rng = np.random.default_rng(bank[1])
        return m.quantize_sets(rng.uniform(-0.25, 0.25, (m.WIENER_SETS, m.WIENER_TAPS)))
    _, kind, spread, snr_db = bank
    return m.quantize_sets(m.wiener_design(kind, spread, snr_db, n_fft))


def stimulus_lines(name, n_fft):
    """Testbench lines of the schedule: L loads the inactive bank, W swaps, M sets the mode."""
    lines = {}
    for index, actions in SCHEDULES.get(name, {}).items():
        for action, value in actions:
            if action == "bank":
                words = bank_words(value, n_fft)
                lines.setdefault(index, []).append("L " + " ".join(str(w) for w in words.ravel()))
                lines[index].append("W")
            elif action == "target":
                lines.setdefault(index, []).append(
                    "T 0 0" if value is None else "T 1 %d" % (value % 65536))
            else:
                lines.setdefault(index, []).append("M %d" % INTERP_CODES[value])
    return lines


def set_start_gaps(path, gaps):
    """Sets the clocks between a phase step pulse and the start of the symbol that follows it, for
    the symbols (by index) in gaps. The start comes gap + 1 clocks after the pulse and the load one
    clock later."""
    with open(path) as stimulus:
        lines = stimulus.read().split("\n")
    index, placed = 0, set()
    for number, line in enumerate(lines):
        fields = line.split()
        if not fields or fields[0] != "S" or fields[6] != "0":
            continue
        if index in gaps:
            if not lines[number - 1].startswith("P "):
                raise ValueError("symbol %d does not follow a phase step" % index)
            fields[7] = str(gaps[index])
            lines[number] = " ".join(fields)
            placed.add(index)
        index += 1
    if placed != set(gaps):
        raise ValueError("no symbol start for %s" % sorted(set(gaps) - placed))
    with open(path, "w") as stimulus:
        stimulus.write("\n".join(lines))


def build(name):
    case = CASES[name]
    stream = m.Stream(case["mode"], case["profile"], case["windows"], case["seed"],
                      offset=case["offset"], pilot_phase=case["pilot_phase"],
                      first_count=case["first_count"], snr_db=case.get("snr_db", 35.0),
                      boost=case.get("boost", m.BOOST), search_walks=case.get("search_walks", 0),
                      skips=case.get("skips"), phase_step=case.get("phase_step", 0),
                      phase_pulses=case.get("phase_pulses", True),
                      phase_slope=case.get("phase_slope", 0),
                      first_path=case.get("first_path", 0.0))
    return case, stream


def model(name, case, stream):
    est = m.Estimator(stream)
    interp, words, target = "linear", None, None
    for index in range(len(stream.symbols)):
        if index in case["invalidate"]:
            est.invalidate()
        if index in case.get("warm", ()):
            est.warm_start()
        for action, value in SCHEDULES.get(name, {}).get(index, ()):
            if action == "bank":
                words = bank_words(value, stream.n_fft)
            elif action == "target":
                target = value
            else:
                interp = value
        cut = case.get("cuts", {}).get(index)
        before = len(est.outputs)
        # an invalidate after the symbol's end cuts the same way as one inside it
        est.drain(index, ("X" if cut[0] == "XE" else cut[0]) if cut else None, interp, words,
                  target)
        if len(est.outputs) > before:
            est.outputs[-1]["drain"] = index
            est.outputs[-1]["tau"] = turn_offset(target, stream.symbols[index]["win"])
    return est


def turn_offset(target, window):
    """tau of the target window turn: the target less the symbol's window, signed modulo 2^16, or
    0 with no target."""
    if target is None:
        return 0
    return ((target - window + 32768) % 65536) - 32768


def parse_log(path):
    """Output symbols, IFFT loads, pilot probes, the accepted starts, the warm segments and the
    scaled sine and cosine pairs of the two-branch build.

    Every output symbol also gets its segment (the log is cut into segments at each invalidate
    and reset) and the index of the drain it left in among that segment's accepted starts. A
    segment is warm when the warm start was given in it.
    """
    symbols, loads, probes = [], [], []
    scaled = []
    # each restart with the cancel the IFFT-load rule asks for, and each cancel's distance from
    # its restart
    restarts, cancels = [], []
    load_open = False
    segments = [[]]
    warm = set()
    current = None
    load = []
    with open(path) as log:
        for line in log:
            parts = line.split()
            kind, values = parts[0], [int(v) for v in parts[1:]]
            if kind == "A":
                segments[-1].append(values[0])
            elif kind == "B":
                current = {"tag": values, "rows": [], "ended": False, "cut": None,
                           "segment": len(segments) - 1, "drain": len(segments[-1]) - 1}
                symbols.append(current)
            elif kind in ("X", "R"):
                if kind == "X":
                    restarts.append(load_open)
                load_open = False
                if current is not None and not current["ended"]:
                    current["cut"] = kind
                    current["ended"] = kind == "R"
                if segments[-1]:
                    segments.append([])
                load = []
            elif kind == "O":
                if current is None or current["ended"]:
                    raise SystemExit("FAIL: carrier outside a framed symbol")
                current["rows"].append(values)
            elif kind == "G":
                current.setdefault("weighted", []).append(values)
            elif kind == "W":
                scaled.append(values)
            elif kind == "E":
                if current is None or current["ended"]:
                    raise SystemExit("FAIL: symbol end without start")
                current["ended"] = True
            elif kind == "V":
                warm.add(len(segments) - 1)
            elif kind == "F":
                load.append(values)
                load_open = True
            elif kind == "D":
                loads.append((values[0], load))
                load = []
                load_open = False
            elif kind == "K":
                cancels.append(values[0])
            elif kind == "P":
                probes.append(values)
    return symbols, loads, probes, segments, warm, scaled, (restarts, cancels)


def expected_valid(stream, accepted, count):
    """Valid estimate per carrier of the output symbol of this count, in the linear and hold
    modes, computed from the starts accepted so far in its segment, the current one last.

    A grid position needs a pilot of its class no more than HOLD_LIMIT symbols from the symbol's
    own count, among those the two-slot store still holds: the latest of each class and slot
    (count div 4) mod 2, where the current symbol's pilot has taken its slot.
    """
    store = {}
    for c in accepted:
        store[(m.pilot_class(c, stream.pilot_phase), (c >> 2) & 1)] = c
    classes = {cls for (cls, _), c in store.items() if abs(m.relative(c, count)) <= m.HOLD_LIMIT}
    grid = (stream.k - 1) // 3 + 1
    grid_valid = [g % 4 in classes for g in range(grid)]
    return [grid_valid[k // 3] and (grid_valid[k // 3 + 1] if k // 3 + 1 < grid else True)
            for k in range(stream.k)]


def equalize(received, estimate):
    """Y / H, zero where the estimate is zero, as the equalizer sends such a carrier."""
    z = np.zeros(len(received), dtype=complex)
    usable = estimate != 0
    z[usable] = received[usable] / estimate[usable]
    return z


def output_format(z):
    """Equalized values rounded to the output format, and where they sit at its limit."""
    re = np.clip(np.round(z.real * 2 ** OUT_FRAC_BITS), -OUT_MAX - 1, OUT_MAX)
    im = np.clip(np.round(z.imag * 2 ** OUT_FRAC_BITS), -OUT_MAX - 1, OUT_MAX)
    value = (re + 1j * im) / 2 ** OUT_FRAC_BITS
    return value, mer.saturated(value)


class MerPools:
    """Pooled MER of equalized data carriers, design against model, without the carriers that
    either one puts at the output format's limit."""

    def __init__(self):
        self.error = {"design": 0.0, "model": 0.0}
        self.power = 0.0
        self.compared = 0
        self.saturated = {"both": 0, "design": 0, "model": 0}
        self.design_alone = []
        self.last = (float("nan"), float("nan"))

    def add(self, z_design, z_model, sent, mask):
        design, design_limit = output_format(z_design[mask])
        model, model_limit = output_format(z_model[mask])
        sent = sent[mask]
        kept = ~(design_limit | model_limit)
        self.compared += int(np.sum(mask))
        self.saturated["both"] += int(np.sum(design_limit & model_limit))
        self.saturated["design"] += int(np.sum(design_limit & ~model_limit))
        self.saturated["model"] += int(np.sum(model_limit & ~design_limit))
        self.design_alone.extend(np.flatnonzero(mask)[design_limit & ~model_limit])
        power = np.sum(np.abs(sent[kept]) ** 2)
        errors = [np.sum(np.abs(z[kept] - sent[kept]) ** 2) for z in (design, model)]
        self.error["design"] += errors[0]
        self.error["model"] += errors[1]
        self.power += power
        self.last = tuple(10 * np.log10(power / e) for e in errors)

    def mer(self, key):
        return 10 * np.log10(self.power / self.error[key])

    def count(self):
        return mer.SaturationCount(compared=self.compared, design_only=self.saturated["design"],
                                   model_only=self.saturated["model"])

    def saturation_text(self, model_name="model"):
        return ("%d data carriers compared, left out at the output limit: %d in both, %d in the "
                "design alone, %d in the %s alone (%s)" % (
                    self.compared, self.saturated["both"], self.saturated["design"],
                    self.saturated["model"], model_name, self.count().text()))

    def check(self, failures, where):
        count = self.count()
        if count.failed:
            failures.append("%s: %s" % (where, count.failure()))


def wake_report(case, stream, est, symbols, segments, warm, failures):
    """First output after every start, and the MER of the first outputs after each warm start
    that follows an invalidate, against the reference receiver's two-sided time interpolation
    (dv/model)."""
    lines = []
    for number, accepted in enumerate(segments):
        if not accepted:
            continue
        outputs = [s for s in symbols if s["segment"] == number and s["rows"]]
        if not outputs:
            failures.append("segment %d: no output symbol" % number)
            continue
        first = outputs[0]
        entered = accepted.index(first["tag"][0])
        drains = first["drain"] - entered
        kind = "warm" if number in warm else "cold"
        expected = 0 if number in warm else COLD_FIRST_SENT
        lines.append("%s start %d: first output is input symbol %d, after %d drains" % (
            kind, number, entered + 1, drains))
        if entered != expected or drains != WAKE_DRAINS:
            failures.append("segment %d (%s): first output is input %d after %d drains, expected "
                            "input %d after %d" % (number, kind, entered + 1, drains,
                                                   expected + 1, WAKE_DRAINS))
        if not all(row[6] for row in first["rows"]):
            failures.append("segment %d: first output has carriers without an estimate" % number)

    g = Geometry(case["mode"].upper(), "1/4")
    carriers = np.array([s["re"] + 1j * s["im"] for s in stream.symbols], dtype=complex)
    phases = np.array([s["class"] for s in stream.symbols])
    reference = (1 - 2 * stream.prbs).astype(float)
    window_pos = np.array([s["window"] for s in stream.symbols], dtype=float)
    h_ref, full, _ = rx.channel_estimate(carriers, phases, g, reference, window_pos)
    index_of = {s["count"]: i for i, s in enumerate(stream.symbols)}
    true_of = {exp["count"]: np.array([row[5] for row in exp["rows"]]) for exp in est.outputs}
    for start in case["invalidate"]:
        if start not in case.get("warm", ()):
            continue
        pools = MerPools()
        per_symbol = []
        estimate_error = []
        for got in symbols:
            i = index_of.get(got["tag"][0], -1)
            if not start <= i < start + WAKE_SYMBOLS:
                continue
            if not full[i]:
                failures.append("symbol %d has no reference estimate" % i)
                continue
            sym = stream.symbols[i]
            data = ~(sym["scattered"] | stream.continual | stream.tps)
            rows = np.array(got["rows"])
            chan = rows[:, 3] + 1j * rows[:, 4]
            pools.add(equalize(rows[:, 1] + 1j * rows[:, 2], chan),
                      equalize(carriers[i], h_ref[i]), sym["tx"], data)
            per_symbol.append("%.2f/%.2f" % pools.last)
            # estimate error against the true channel, each in its own window reference
            true_design = true_of[got["tag"][0]]
            true_ref = sym["channel"] * m.CARRIER_SCALE * np.exp(
                2j * np.pi * stream.bins * sym["window"] / stream.n_fft)
            scale = np.sum(np.abs(true_ref) ** 2)
            estimate_error.append("%.1f/%.1f" % (
                10 * np.log10(np.sum(np.abs(chan - true_design) ** 2) / scale),
                10 * np.log10(np.sum(np.abs(h_ref[i] - true_ref) ** 2) / scale)))
        if len(per_symbol) != WAKE_SYMBOLS:
            failures.append("%d outputs compared after the invalidate, %d needed" % (
                len(per_symbol), WAKE_SYMBOLS))
            continue
        design, reference_mer = pools.mer("design"), pools.mer("model")
        lines.append(pools.saturation_text("reference"))
        pools.check(failures, "after the invalidate")
        lines.append("MER of the first %d outputs after the invalidate %.2f dB, reference %.2f "
                     "dB, loss %.2f dB (per symbol, design/reference: %s)" % (
                         WAKE_SYMBOLS, design, reference_mer, reference_mer - design,
                         " ".join(per_symbol)))
        lines.append("estimate error against the true channel, dB, design/reference: %s" % (
            " ".join(estimate_error)))
        if case.get("wake_mer_check") and design < reference_mer - MER_BOUND_DB:
            failures.append("MER after the invalidate %.2f dB, reference %.2f dB, more than "
                            "%.1f dB below" % (design, reference_mer, MER_BOUND_DB))
    return lines


def check(name, outdir, log_name):
    case, stream = build(name)
    est = model(name, case, stream)
    symbols, loads, probes, segments, warm, scaled, (restarts, cancels) = parse_log(
        "%s/%s.log" % (outdir, log_name))
    failures = []
    # A restart after a load write and before its done gives exactly one cancel, in the next clock,
    # and any other restart none
    if len(cancels) != sum(restarts):
        failures.append("%d IFFT-load cancels, %d restarts with a load open" % (
            len(cancels), sum(restarts)))
    if any(delay != 1 for delay in cancels):
        failures.append("IFFT-load cancel %s clocks after its restart" % cancels)
    if case.get("cancel_check") and (not any(restarts) or all(restarts)):
        failures.append("restarts %s do not cover both sides of the cancel rule" % restarts)
    skip_counts = set()
    if len(symbols) != len(est.outputs):
        failures.append("output symbols %d, model %d" % (len(symbols), len(est.outputs)))
    data_err = chan_err = edge_err = null_err = 0.0
    null_rows = 0
    edge_rows = 0
    invalid_rows = 0
    true_err = []
    signal = []
    # Wiener symbols from mse_from on: design, model and the model's linear interpolation
    wiener_err = {"design": 0.0, "model": 0.0, "linear": 0.0}
    wiener_signal = 0.0
    # linear-mode estimate error against the true channel, with and without a target window
    turn_err = {True: [0.0, 0.0], False: [0.0, 0.0]}
    # summed error in the frame of the weighted sum, and its carrier count
    turn_bias = [0j, 0]
    for got, exp in zip(symbols, est.outputs):
        tag = exp["tag"]
        if got["tag"] != [tag["count"], tag["sym_in_frame"], tag["frame"], tag["frame_known"]]:
            failures.append("tag %s, model count %d" % (got["tag"], tag["count"]))
        if not got["ended"]:
            failures.append("symbol %d not ended" % tag["count"])
        if got["cut"] != exp["cut"]:
            failures.append("symbol %d cut %s, model %s" % (tag["count"], got["cut"], exp["cut"]))
        if not exp["cut"] and len(got["rows"]) != len(exp["rows"]):
            failures.append("symbol %d has %d carriers, model %d" % (
                tag["count"], len(got["rows"]), len(exp["rows"])))
            continue
        measured = exp["interp"] == "wiener" and exp["drain"] >= case.get("mse_from", 1 << 20)
        phi = 2 * np.pi * exp["tau"] / stream.n_fft
        if exp["interp"] != "wiener" and got["rows"]:
            accepted = segments[got["segment"]][:got["drain"] + 1]
            rule = expected_valid(stream, accepted, got["tag"][0])
            wrong = sum(1 for row in got["rows"] if row[6] != int(rule[row[0]]))
            invalid_rows += sum(1 for row in got["rows"] if not row[6])
            if wrong:
                failures.append("symbol %d: %d carriers break the hold rule's valid flag" % (
                    tag["count"], wrong))
        for row, (k, data, chan, valid, scattered, true), linear in zip(got["rows"], exp["rows"],
                                                                        exp["linear"]):
            index, dre, dim, cre, cim, flags, valid_est = row
            if index != k:
                failures.append("index %d, model %d" % (index, k))
                break
            expected_flags = (int(scattered) << 5) | (int(stream.continual[k]) << 4) \
                | (int(stream.tps[k]) << 3) | (int(k == 0) << 2) \
                | (int(k == stream.k - 1) << 1) | int(stream.prbs[k])
            if flags != expected_flags:
                failures.append("symbol %d carrier %d flags %x, model %x" % (
                    tag["count"], k, flags, expected_flags))
            if valid_est != int(valid):
                failures.append("symbol %d carrier %d valid_estimate" % (tag["count"], k))
            data_err = max(data_err, abs(complex(dre, dim) - data))
            if valid:
                chan_err = max(chan_err, abs(complex(cre, cim) - chan))
                if abs(chan) < NULL_DEPTH * 2 ** (m.CE_W - 4):
                    null_err = max(null_err, abs(complex(cre, cim) - chan))
                    null_rows += 1
                true_err.append(abs(complex(cre, cim) - true) ** 2)
                signal.append(abs(true) ** 2)
                if exp["tau"]:
                    turn_bias[0] += (complex(cre, cim) - chan) * np.exp(1j * k * phi)
                    turn_bias[1] += 1
                if exp["interp"] == "linear":
                    turn_err[exp["turned"]][0] += abs(complex(cre, cim) - true) ** 2
                    turn_err[exp["turned"]][1] += abs(true) ** 2
                if exp["interp"] == "wiener" and (k <= 8 or k >= stream.k - 9):
                    edge_err = max(edge_err, abs(complex(cre, cim) - chan))
                    edge_rows += 1
                if measured:
                    wiener_err["design"] += abs(complex(cre, cim) - true) ** 2
                    wiener_err["model"] += abs(chan - true) ** 2
                    wiener_err["linear"] += abs(linear - true) ** 2
                    wiener_signal += abs(true) ** 2
    if data_err > DATA_BOUND:
        failures.append("data error %.2f LSB over %.1f" % (data_err, DATA_BOUND))
    if chan_err > CHAN_BOUND:
        failures.append("estimate error %.2f LSB over %.1f" % (chan_err, CHAN_BOUND))
    turn_text = ""
    if turn_bias[1] >= TURN_BIAS_MIN_CARRIERS:
        bias = abs(turn_bias[0]) / turn_bias[1]
        turn_text = ", turn bias %.3f LSB over %d carriers" % (bias, turn_bias[1])
        if bias > TURN_BIAS_BOUND:
            failures.append("mean estimate error %.3f LSB in the frame of the sum, over %.2f" % (
                bias, TURN_BIAS_BOUND))
    if case.get("null_check") and null_rows == 0:
        failures.append("no estimate in a deep fade")
    wiener_symbols = sum(1 for exp in est.outputs if exp["interp"] == "wiener")
    if name in SCHEDULES and wiener_symbols and edge_rows == 0:
        failures.append("no band-edge carrier checked under the Wiener map")
    wiener_text = ""
    if wiener_signal > 0:
        mse = {key: 10 * np.log10(value / wiener_signal) for key, value in wiener_err.items()}
        wiener_text = (", Wiener MSE design %.2f dB, model %.2f dB, model linear %.2f dB, "
                       "improvement %.2f dB" % (mse["design"], mse["model"], mse["linear"],
                                                mse["linear"] - mse["design"]))
        if mse["design"] > mse["model"] + MSE_BOUND_DB:
            failures.append("Wiener MSE %.2f dB, model %.2f dB, over the %.1f dB bound" % (
                mse["design"], mse["model"], MSE_BOUND_DB))
        # A position case keeps one map for every position, and where the model's own Wiener
        # estimate is no better than linear the design's need not be either
        gain_expected = "first_path" not in case or mse["model"] < mse["linear"]
        if gain_expected and mse["design"] >= mse["linear"]:
            failures.append("Wiener MSE %.2f dB not below linear %.2f dB" % (mse["design"],
                                                                            mse["linear"]))
    if wiener_symbols:
        wiener_text += ", %d Wiener symbols, edge carriers %d, edge err %.2f LSB" % (
            wiener_symbols, edge_rows, edge_err)

    # IFFT-load port
    load_err = 0.0
    if len(loads) != len(est.loads):
        failures.append("IFFT loads %d, model %d" % (len(loads), len(est.loads)))
    scale = 2 ** (m.FFT_W - m.CE_W - 1)
    for (win, rows), exp in zip(loads, est.loads):
        if win != exp["win"]:
            failures.append("load window %d, model %d" % (win, exp["win"]))
        if [r[1] for r in rows] != list(range(len(exp["values"]))):
            failures.append("load grid indices out of order")
            continue
        for r in rows:
            if r[0] != exp["win"]:
                failures.append("load word window %d, model %d" % (r[0], exp["win"]))
                break
            value = exp["values"][r[1]] * scale if exp["valid"][r[1]] else 0j
            load_err = max(load_err, abs(complex(r[2], r[3]) - value))
    if load_err > LOAD_BOUND:
        failures.append("load error %.1f over %.1f" % (load_err, LOAD_BOUND))

    # Stored against current pilot phase, every grid class, once both slots could be filled
    first = stream.symbols[0]["count"]
    for index in case.get("cuts", {}):
        for later in range(index, index + 9):
            skip_counts.add((first + later) % m.SYM_MOD)
    phase_max = np.zeros(4)
    phase_seen = np.zeros(4, dtype=int)
    for index in case["invalidate"]:
        for later in range(index, index + 8):
            skip_counts.add((first + later) % m.SYM_MOD)
    for count, grid, scattered, slot, pre, pim, r0re, r0im, r1re, r1im in probes:
        age = (count - first) % m.SYM_MOD
        if not scattered or age < 8 or count in skip_counts:
            continue
        other = complex(r1re, r1im) if slot == 0 else complex(r0re, r0im)
        current = complex(pre, pim)
        if abs(current) / stream.boost < PHASE_MIN_MAGNITUDE:
            continue
        error = abs(np.angle(other * np.conj(current)))
        cls = grid % 4
        phase_max[cls] = max(phase_max[cls], error)
        phase_seen[cls] += 1
    for cls in range(4):
        if not case.get("phase_check"):
            break
        if phase_seen[cls] == 0:
            failures.append("no phase probe for grid class %d" % cls)
        elif phase_max[cls] > PHASE_BOUND:
            failures.append("class %d stored-current phase %.3f rad over %.3f" % (
                cls, phase_max[cls], PHASE_BOUND))

    # Model's own pilot pairs, to show the bound holds for the specification too
    model_phase = 0.0
    for count, grid, cls, pilot, rotated in est.phase_pairs:
        if abs(pilot) * 1 >= PHASE_MIN_MAGNITUDE and (count - first) % m.SYM_MOD >= 8 \
                and count not in skip_counts:
            model_phase = max(model_phase, abs(np.angle(rotated * np.conj(pilot))))

    turn_lines = []
    if case.get("target_check"):
        if min(turn_err[True][1], turn_err[False][1]) == 0:
            failures.append("no linear output with and without a target window")
        else:
            mse = {key: 10 * np.log10(e / p) for key, (e, p) in turn_err.items()}
            turn_lines.append("linear estimate vs true channel %.1f dB with the target window, "
                              "%.1f dB without" % (mse[True], mse[False]))
            if mse[True] >= mse[False]:
                failures.append("estimate with the target window %.1f dB not below %.1f dB "
                                "without" % (mse[True], mse[False]))
    wake_lines = turn_lines + (wake_report(case, stream, est, symbols, segments, warm, failures)
                               if case.get("wake") else [])
    figures = {"data_err": data_err, "chan_err": chan_err}
    if "first_path" in case:
        wake_lines.extend(position_report(case, stream, est, symbols, failures, figures))
    if "weight" in case:
        wake_lines.extend(weighted_report(case, est, symbols, failures))
        wake_lines.extend(scaled_report(case, scaled, failures))
    if case.get("skips") and invalid_rows == 0:
        failures.append("no carrier left without a valid estimate across the gaps")
    mse = 10 * np.log10(np.sum(true_err) / np.sum(signal)) if signal else float("nan")
    lines = ["%d symbols, data err %.2f LSB, estimate err %.2f LSB, load err %.1f, "
             "phase per class %s rad (model %.3f), estimate vs true channel %.1f dB%s%s" % (
                 len(symbols), data_err, chan_err, load_err,
                 np.array2string(phase_max, precision=3), model_phase, mse, wiener_text,
                 turn_text)]
    if null_rows:
        lines.append("%d estimates below %.0f LSB, worst error there %.2f LSB" % (
            null_rows, NULL_DEPTH * 2 ** (m.CE_W - 4), null_err))
    if invalid_rows:
        lines.append("%d carriers without a valid estimate, as the hold rule gives" % (
            invalid_rows))
    for line in lines + wake_lines:
        print("%s: %s" % (name, line))
    for failure in failures[:20]:
        print("FAIL: %s: %s" % (name, failure))
    if not failures:
        print("PASS", name)
    return failures, figures


def weighted_report(case, est, symbols, failures):
    """The weighted estimate G of the two-branch build against w times the model's estimate, the
    chapter's integer rule where no turn is active, G = H at a weight of one, and no part of G
    with the sign opposite to H's."""
    weight = case["weight"]
    bound = weight / m.WEIGHT_ONE * CHAN_BOUND + WEIGHTED_ROUNDING
    worst = 0.0
    counts = {"turned": 0, "unturned": 0, "unequal": 0, "sign": 0, "rule": 0}
    for got, exp in zip(symbols, est.outputs):
        rows, weighted_rows = got["rows"], got.get("weighted", [])
        if len(weighted_rows) != len(rows):
            failures.append("symbol %d: %d weighted estimates for %d carriers" % (
                got["tag"][0], len(weighted_rows), len(rows)))
            continue
        for row, (gre, gim), (k, data, chan, valid, scattered, true) in zip(rows, weighted_rows,
                                                                           exp["rows"]):
            cre, cim = row[3], row[4]
            counts["turned" if exp["tau"] else "unturned"] += 1
            if valid:
                worst = max(worst, abs(complex(gre, gim) - m.weighted(chan, weight)))
            if gre * cre < 0 or gim * cim < 0:
                counts["sign"] += 1
            if weight == m.WEIGHT_ONE and (gre, gim) != (cre, cim):
                counts["unequal"] += 1
            if not exp["tau"] and (gre, gim) != m.weighted_unturned(cre, cim, weight):
                counts["rule"] += 1
    if worst > bound:
        failures.append("weighted estimate error %.2f LSB over %.2f" % (worst, bound))
    if counts["turned"] == 0 or counts["unturned"] == 0:
        failures.append("weighted estimates not seen both with and without the turn")
    for key, text in (("sign", "with a part of sign opposite to H"),
                      ("unequal", "unlike H at a weight of one"),
                      ("rule", "off the unturned rule")):
        if counts[key]:
            failures.append("%d weighted estimates %s" % (counts[key], text))
    return ["weight %d: G vs w times the model, worst %.2f LSB (bound %.2f), %d carriers turned "
            "and %d not, all of the chapter's rules held" % (
                weight, worst, bound, counts["turned"], counts["unturned"])
            if not (counts["sign"] or counts["unequal"] or counts["rule"]) else
            "weight %d: G vs w times the model, worst %.2f LSB" % (weight, worst)]


def scaled_report(case, pairs, failures):
    """The scaled sine and cosine of the weighted turn against the chapter's rule
    floor((w c + 2^14) / 2^15), from the unscaled pair beside them."""
    weight = case["weight"]
    wrong = [pair for pair in pairs if pair[2:] != [(weight * c + (m.WEIGHT_ONE >> 1)) >> 15
                                                    for c in pair[:2]]]
    if not pairs:
        failures.append("no scaled sine and cosine logged")
    elif wrong:
        failures.append("%d of %d scaled pairs off the rule, first %s" % (len(wrong), len(pairs),
                                                                         wrong[0]))
    return ["weight %d: %d scaled sine and cosine pairs, %d off the rule" % (weight, len(pairs),
                                                                             len(wrong))]


def position_report(case, stream, est, symbols, failures, figures):
    """MER of the equalized data carriers, design against the model at the same first-path
    position, and where in the band the estimates part from the model and the true channel."""
    index_of = {s["count"]: i for i, s in enumerate(stream.symbols)}
    pools = MerPools()
    per_symbol = []
    by_phase = {r: {"model": [], "design_true": [], "model_true": [], "power": []}
                for r in range(3)}
    eighths = [[] for _ in range(8)]
    k = np.arange(stream.k)
    alone_seen = 0
    alone_estimates = []
    for got, exp in zip(symbols, est.outputs):
        if len(got["rows"]) != stream.k:
            continue
        sym = stream.symbols[index_of[exp["count"]]]
        rows = np.array(got["rows"])
        scattered = np.array([row[4] for row in exp["rows"]])
        data = ~(scattered | stream.continual | stream.tps)
        # a carrier without a valid estimate leaves the equalizer as zero
        chan = np.where(rows[:, 6] != 0, rows[:, 3] + 1j * rows[:, 4], 0)
        model_chan = np.array([row[2] if row[3] else 0 for row in exp["rows"]])
        model_data = np.array([row[1] for row in exp["rows"]])
        true = np.array([row[5] for row in exp["rows"]])
        pools.add(equalize(rows[:, 1] + 1j * rows[:, 2], chan), equalize(model_data, model_chan),
                  sym["tx"], data)
        for carrier in pools.design_alone[alone_seen:]:
            alone_estimates.append((abs(chan[carrier]), abs(model_chan[carrier])))
        alone_seen = len(pools.design_alone)
        per_symbol.append("%.1f/%.1f" % pools.last)
        for r in range(3):
            on = k % 3 == r
            by_phase[r]["model"].append(np.abs(chan[on] - model_chan[on]))
            by_phase[r]["design_true"].append(np.abs(chan[on] - true[on]) ** 2)
            by_phase[r]["model_true"].append(np.abs(model_chan[on] - true[on]) ** 2)
            by_phase[r]["power"].append(np.abs(true[on]) ** 2)
        for part in range(8):
            eighths[part].append(np.abs(chan - model_chan)[k * 8 // stream.k == part])
    if not per_symbol:
        failures.append("no output symbol to compare")
        return []
    design, model_mer = pools.mer("design"), pools.mer("model")
    figures.update(design_mer=design, model_mer=model_mer, saturated=dict(pools.saturated),
                   compared=pools.compared)
    pools.check(failures, "first path %d samples in" % case["first_path"])
    if design < model_mer - MER_BOUND_DB:
        failures.append("MER %.2f dB, model %.2f dB at the same position, more than %.1f dB "
                        "below" % (design, model_mer, MER_BOUND_DB))
    lines = ["first path %d samples into the window, %s interpolation: MER %.2f dB, model %.2f "
             "dB (per symbol, design/model: %s)" % (case["first_path"], case["interp"], design,
                                                     model_mer, " ".join(per_symbol)),
             pools.saturation_text()]
    if case.get("reference_check"):
        reference = reference_mer(case)
        figures["reference_mer"] = reference
        lines.append("MER %.2f dB against the model's %.2f dB with the first path at the "
                     "reference receiver's %d samples" % (design, reference, rx.WINDOW_MARGIN))
        if design < reference - MER_BOUND_DB:
            failures.append("MER %.2f dB, model %.2f dB at the reference position, more than "
                            "%.1f dB below" % (design, reference, MER_BOUND_DB))
    phase_text = []
    for r in range(3):
        diff = np.concatenate(by_phase[r]["model"])
        power = np.sum(np.concatenate(by_phase[r]["power"]))
        phase_text.append("k mod 3 = %d: against the model RMS %.2f max %.2f LSB, against the "
                          "true channel %.1f dB (model %.1f dB)" % (
                              r, np.sqrt(np.mean(diff ** 2)), np.max(diff),
                              10 * np.log10(np.sum(np.concatenate(by_phase[r]["design_true"]))
                                            / power),
                              10 * np.log10(np.sum(np.concatenate(by_phase[r]["model_true"]))
                                            / power)))
    lines.append("estimate by carrier phase on the grid, " + "; ".join(phase_text))
    lines.append("estimate against the model by eighth of the band (carriers %d at a time), RMS "
                 "LSB: %s" % (stream.k // 8 + 1, " ".join(
                     "%.2f" % np.sqrt(np.mean(np.concatenate(part) ** 2)) for part in eighths)))
    if pools.design_alone:
        alone = np.array(pools.design_alone)
        magnitudes = np.array(alone_estimates)
        lines.append("at the output limit in the design alone: k mod 3 = 0, 1, 2: %s; by eighth "
                     "of the band: %s; |H| there %.1f to %.1f LSB, model %.1f to %.1f LSB" % (
                         " ".join(str(np.sum(alone % 3 == r)) for r in range(3)),
                         " ".join(str(np.sum(alone * 8 // stream.k == e)) for e in range(8)),
                         magnitudes[:, 0].min(), magnitudes[:, 0].max(),
                         magnitudes[:, 1].min(), magnitudes[:, 1].max()))
    return lines


REFERENCE_MERS = {}


def reference_mer(case):
    """The model's own MER with the first path at the reference receiver's margin, where its
    window sits on fine timing's target, in the case's interpolation mode."""
    part = "%s_%s_%d" % (case["group"], case["interp"], rx.WINDOW_MARGIN)
    if part not in REFERENCE_MERS:
        reference_case, stream = build(part)
        est = model(part, reference_case, stream)
        index_of = {s["count"]: i for i, s in enumerate(stream.symbols)}
        pools = MerPools()
        for exp in est.outputs:
            sym = stream.symbols[index_of[exp["count"]]]
            scattered = np.array([row[4] for row in exp["rows"]])
            data = ~(scattered | stream.continual | stream.tps)
            chan = np.array([row[2] if row[3] else 0 for row in exp["rows"]])
            z = equalize(np.array([row[1] for row in exp["rows"]]), chan)
            pools.add(z, z, sym["tx"], data)
        REFERENCE_MERS[part] = pools.mer("model")
    return REFERENCE_MERS[part]


def check_case(name, outdir, log_name=None):
    """Every part of a case against its own log; exits 1 on a failed check, 2 where a log is
    missing."""
    parts = GROUPS.get(name, [name])
    results = {}
    for part in parts:
        path = "%s/%s.log" % (outdir, log_name if log_name and len(parts) == 1 else part)
        if not os.path.exists(path):
            print("FAIL: %s: no log %s" % (part, path))
            sys.exit(2)
        try:
            results[part] = check(part, outdir, os.path.basename(path)[:-4])
        except SystemExit as stop:
            # a log that is not a framed stream cannot be checked
            print("FAIL: %s: %s" % (part, stop))
            sys.exit(2)
    if name in GROUPS:
        position_table(name, results)
    failed = [part for part, (failures, _) in results.items() if failures]
    if failed:
        print("FAIL %s: %s" % (name, " ".join(failed)))
        sys.exit(1)
    if name in GROUPS:
        print("PASS", name)


def position_table(name, results):
    """The position runs side by side, with each one's loss against the model at the first
    position, where the reference receiver places its window."""
    print("%s: position  interp  design MER  model MER  design-model  model loss from %d  "
          "design loss from %d  estimate err  result" % (name, POSITIONS[0], POSITIONS[0]))
    for interp in ("linear", "wiener"):
        base = results.get("%s_%s_%d" % (name, interp, POSITIONS[0]))
        for position in POSITIONS:
            failures, figures = results["%s_%s_%d" % (name, interp, position)]
            if "design_mer" not in figures or base is None or "model_mer" not in base[1]:
                print("%s: %8d  %6s  not compared" % (name, position, interp))
                continue
            reference = figures.get("reference_mer", base[1]["model_mer"])
            print("%s: %8d  %6s  %8.2f dB  %7.2f dB  %9.2f dB  %14.2f dB  %15.2f dB  %8.2f LSB  %s"
                  % (name, position, interp, figures["design_mer"], figures["model_mer"],
                     figures["design_mer"] - figures["model_mer"],
                     reference - figures["model_mer"], reference - figures["design_mer"],
                     figures["chan_err"], "FAIL" if failures else "pass"))


def main():
    action, name = sys.argv[1:3]
    if action == "runs":
        print(" ".join(GROUPS.get(name, [name])))
        return
    if action == "known":
        print("KNOWN ISSUE %s: %s" % (name, KNOWN_ISSUES[name]))
        return
    outdir = sys.argv[3]
    log_name = sys.argv[4] if len(sys.argv) > 4 else None
    if action == "args":
        case = CASES[name]
        print("+mode=%d +boost=%d +weight=%d +drop=%d +branch_walks=%d" % (
            {"2k": 0, "4k": 1, "8k": 2, "2k_long": 0}[case["mode"]],
            int(round(case.get("boost", m.BOOST) * (1 << 14))), case.get("weight", m.WEIGHT_ONE),
            int(case.get("drop", False)), int(case.get("branch_walks", False))))
        return
    if action == "gen":
        case, stream = build(name)
        path = "%s/%s.stim" % (outdir, name)
        stream.write(path, set(case["invalidate"]), case.get("cuts"),
                     before=stimulus_lines(name, stream.n_fft),
                     warm_before=set(case.get("warm", ())))
        if case.get("start_gaps"):
            set_start_gaps(path, case["start_gaps"])
    else:
        check_case(name, outdir, log_name)


if __name__ == "__main__":
    try:
        main()
    except Exception:
        # a check that cannot run is never taken for a failed check of the design
        traceback.print_exc()
        sys.exit(2)
