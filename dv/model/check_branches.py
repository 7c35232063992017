"""Checks of a two-branch run: branch status, combining gain, zero CSI, weights, tuner words,
and the equality of a one-branch run with the one-branch build's run of the same stimulus."""

import os

import numpy as np

from . import check
from .params import CLOCKS_PER_ADC_SAMPLE

# BRANCHa_STATUS fields
STATUS_GAIN_MASK = 0x3FF
STATUS_ENABLED = 1 << 10
STATUS_IN_SERVICE = 1 << 12
STATUS_WEIGHT_SHIFT = 16

# Test bounds of the two-branch build. The weights are compared as the ratio w1 / w0 with the
# specification's tolerance (Interface chapter, Two-branch build). The tuner words are held to
# the word that meets the AGC target for the stream's own power, and their wander to that of the
# model's own AGC loop on the same stream over the same reads.
WEIGHT_MARGIN_DB = 0.5
WEIGHTS_COMPARED = 3
GAIN_TOLERANCE_WORDS = 12
# carriers with zero CSI beyond those that the model's channel power puts below one CSI step
ZERO_CSI_EXTRA = 0.01


def branch_reads(status, name):
    """(cycle, branch, value) of each read of one branch register."""
    return [(int(e[1]), int(e[2]), int(e[3], 16)) for e in status if e[0] == name]


def pooled_db(mers):
    """MER of several symbols pooled over their error power, from per-symbol figures."""
    mers = np.asarray([m for m in mers if not np.isnan(m)])
    if mers.size == 0:
        return float("nan")
    return float(-10 * np.log10(np.mean(10.0 ** (-mers / 10))))


def check_run(outdir, config, out):
    """The two-branch checks that the test's config asks for."""
    status = check.read_status(os.path.join(outdir, "status.txt"))
    ref = dict(np.load(os.path.join(outdir, "reference.npz")))
    reads = branch_reads(status, "branch_status")
    if config.get("branch_poll", 1):
        check_status(reads, ref, out)
    if config.get("combining_gain_db"):
        check_combining_gain(ref, config, out)
    if config.get("zero_csi_check"):
        check_zero_csi(outdir, ref, config, out)
    if config.get("weight_check"):
        check_weights(reads, ref, config, out)
    if config.get("gain_check"):
        check_gain_words(status, ref, out)


def check_status(reads, ref, out):
    """Every branch's status is read, and once a branch is in service its ENABLED bit matches
    BRANCH_ENABLE; a disabled branch never reads enabled, in service or weighted."""
    enabled = ref["branch_enabled"]
    if not reads:
        out.fail("branch status: BRANCHa_STATUS never read")
        return
    seen = {a: False for a in range(enabled.size)}
    for cycle, a, value in reads:
        if a >= enabled.size:
            continue
        if enabled[a]:
            seen[a] |= bool(value & STATUS_IN_SERVICE)
            if seen[a] and not value & STATUS_ENABLED:
                out.fail(f"branch status: branch {a} in service but not enabled at clock {cycle}")
                return
        elif value & (STATUS_ENABLED | STATUS_IN_SERVICE) or value >> STATUS_WEIGHT_SHIFT:
            out.fail(f"branch status: disabled branch {a} reads {value:08x} at clock {cycle}")
            return
    out.figures["branches_in_service"] = [a for a, s in seen.items() if s]


def check_combining_gain(ref, config, out):
    """The model's combiner beats its best single branch by the test's margin over the symbols
    compared, and the design's pooled MER does too."""
    margin = config["combining_gain_db"]
    if "single_mer" not in ref:
        out.fail("combining gain: the reference has no single-branch MER")
        return
    # the symbols of the pooled MER: settled, with a reference figure
    settled = out.figures.get("per_symbol", [])[config.get("settle_symbols", 0):]
    compared = [j for j, _, model in settled if model is not None]
    if not compared or "mer_db" not in out.figures:
        out.fail("combining gain: no symbol compared")
        return
    singles = [pooled_db(single[compared]) for single in ref["single_mer"]]
    best = max(singles)
    combined = pooled_db(ref["ref_mer"][compared])
    design = out.figures["mer_db"]
    out.figures["single_branch_mer_db"] = [round(m, 2) for m in singles]
    out.figures["model_combining_gain_db"] = round(combined - best, 2)
    out.figures["design_combining_gain_db"] = round(design - best, 2)
    if combined - best < margin:
        out.fail(f"combining gain: the model's combiner {combined:.2f} dB is only "
                 f"{combined - best:.2f} dB above its best branch {best:.2f} dB, the seed must "
                 f"give {margin} dB")
    if design - best < margin:
        out.fail(f"combining gain: design MER {design:.2f} dB is only {design - best:.2f} dB above "
                 f"the model's best branch {best:.2f} dB, {margin} dB needed")


def check_zero_csi(outdir, ref, config, out):
    """No settled symbol sends more carriers with CSI 0 than the model's channel power puts below
    one CSI step, plus ZERO_CSI_EXTRA of the carriers. The design's CSI scale is fitted to the
    model's combined power per symbol by the median ratio over carriers in range."""
    symbols = [s for s in check.read_beats(os.path.join(outdir, "beats.bin"))
               if not s.truncated and s.data.size == ref["carriers"].shape[1]]
    worst = 0.0
    judged = 0
    for s in symbols[config["settle_symbols"]:]:
        z, csi, *_ = check.decode(s.data)
        j, _ = check.identify(z, ref)
        zero = float(np.mean(csi == 0))
        if j < 0 or np.isnan(ref["ref_mer"][j]):
            # an unnamed symbol with every CSI zero is garbage sent as a symbol
            if zero == 1.0:
                out.fail(f"zero CSI: the symbol at clock {s.cycle} has CSI 0 on every carrier")
                return
            continue
        power = ref["ref_csi"][j]
        usable = (csi >= 4) & (csi <= 250)
        if usable.sum() < csi.size // 2:
            out.fail(f"zero CSI: symbol {j} has CSI in range on only {usable.sum()} carriers")
            return
        scale = float(np.median(csi[usable] / power[usable]))
        expected = float(np.mean(power * scale < 1.0))
        worst = max(worst, zero - expected)
        judged += 1
        if zero > expected + ZERO_CSI_EXTRA:
            out.fail(f"zero CSI: symbol {j} sends {100 * zero:.1f}% of its carriers with CSI 0, "
                     f"the model's power gives {100 * expected:.1f}%")
            return
    out.figures["zero_csi_excess"] = round(worst, 4)
    if not judged:
        out.fail("zero CSI: no settled symbol judged")


def distinct_changes(values, count):
    """The first values of a sequence that differ from the value before them."""
    changes = []
    for before, after in zip(values, values[1:]):
        if after != before:
            changes.append(after)
    return changes[:count]


def measured_ratios(values, count):
    """The first distinct values of a ratio sequence once the weights come from averages: the
    start's ratio of one and reads with no weight yet are left out."""
    kept = [v for v in values if v != 1.0 and v != float("inf")]
    return [v for i, v in enumerate(kept) if i == 0 or v != kept[i - 1]][:count]


def check_weights(reads, ref, config, out):
    """The ratio w1 / w0 of the first averages against the model's: the first WEIGHTS_COMPARED
    values it takes, each within WEIGHT_MARGIN_DB."""
    first = [value >> STATUS_WEIGHT_SHIFT for _, a, value in reads if a == 0]
    second = [value >> STATUS_WEIGHT_SHIFT for _, a, value in reads if a == 1]
    design = [b / a if a else float("inf") for a, b in zip(first, second)]
    weights = ref["weights"]
    model = [b / a if a else float("inf") for a, b in zip(weights[:, 0], weights[:, 1])]
    got = measured_ratios(design, WEIGHTS_COMPARED)
    want = measured_ratios(model, WEIGHTS_COMPARED)
    out.figures["weight_ratios"] = {"design": [round(float(v), 4) for v in got],
                                    "model": [round(float(v), 4) for v in want]}
    if len(want) < WEIGHTS_COMPARED:
        out.fail(f"weights: the model's ratio w1 / w0 changes only {len(want)} times")
        return
    if len(got) < WEIGHTS_COMPARED:
        out.fail(f"weights: BRANCHa_STATUS.WEIGHT gives w1 / w0 changing only {len(got)} times, "
                 f"{WEIGHTS_COMPARED} needed")
        return
    for index, (a, b) in enumerate(zip(got, want)):
        if not 0 < a < float("inf") or abs(10 * np.log10(a / b)) > WEIGHT_MARGIN_DB:
            out.fail(f"weights: change {index} of w1 / w0 is {a:.4f}, the model's {b:.4f}, "
                     f"more than {WEIGHT_MARGIN_DB} dB apart")
            return


def word_spread(tail):
    """Largest distance of each column of a word table from its last row."""
    return np.max(np.abs(tail - tail[-1]), axis=0)


def check_gain_words(status, ref, out):
    """Each branch's tuner word over the last third of the run: it moves from its last value by
    no more than the model's AGC loop does at the same reads, and the last value is within
    GAIN_TOLERANCE_WORDS of the word that meets the AGC target for the branch's stream."""
    words = [(int(e[1]), int(e[2]), int(e[3])) for e in status if e[0] == "tuner_words"]
    if len(words) < 6:
        out.fail(f"tuner words: {len(words)} reads, 6 needed")
        return
    if "agc_words" not in ref:
        out.fail("tuner words: the reference has no AGC word sequence")
        return
    kept = words[2 * len(words) // 3:]
    tail = np.array([w[1:] for w in kept])
    model = ref["agc_words"]
    samples = [min(cycle // CLOCKS_PER_ADC_SAMPLE, model.shape[1] - 1) for cycle, *_ in kept]
    allowed = word_spread(model[:, samples].T)
    expected = ref["gain_words"]
    out.figures["tuner_words"] = [int(v) for v in tail[-1]]
    out.figures["tuner_words_expected"] = [round(float(v), 1) for v in expected]
    out.figures["tuner_wander_words"] = {"design": [int(v) for v in word_spread(tail)],
                                         "model": [int(v) for v in allowed]}
    for a in range(tail.shape[1]):
        if np.isnan(expected[a]):
            continue
        spread = int(np.max(np.abs(tail[:, a] - tail[-1, a])))
        if spread > allowed[a]:
            out.fail(f"tuner words: branch {a} moves {spread} words over the last third, the "
                     f"model's loop {int(allowed[a])}")
        if abs(tail[-1, a] - expected[a]) > GAIN_TOLERANCE_WORDS:
            out.fail(f"tuner words: branch {a} settles at {tail[-1, a]}, the AGC target needs "
                     f"{expected[a]:.1f}")


def check_equal_streams(two_dir, one_dir, out):
    """The two-branch build's beats and status equal the one-branch build's, record for record
    and clock for clock, leaving out the lines of branch 1's tuner that only the two-branch
    harness writes."""
    paths = [os.path.join(d, "beats.bin") for d in (two_dir, one_dir)]
    if not all(os.path.exists(p) for p in paths):
        out.fail("equality: a run left no beats file")
        return
    two, one = (np.fromfile(p, dtype=np.uint64).reshape(-1, 3) for p in paths)
    out.figures["equal_records"] = int(min(len(two), len(one)))
    if len(one) == 0:
        out.fail("equality: the one-branch run sent no beat")
        return
    common = min(len(two), len(one))
    differ = np.flatnonzero(np.any(two[:common] != one[:common], axis=1))
    if differ.size:
        i = int(differ[0])
        out.fail(f"equality: record {i} differs, two-branch clock {int(two[i][0])} data "
                 f"{int(two[i][1]):016x}, one-branch clock {int(one[i][0])} data "
                 f"{int(one[i][1]):016x}")
        return
    if len(two) != len(one):
        out.fail(f"equality: {len(two)} records from the two-branch build, {len(one)} from the "
                 "one-branch build")
        return

    def lines(directory):
        with open(os.path.join(directory, "status.txt")) as f:
            return [line for line in f if not line.startswith("tuner1 ")]
    status_two, status_one = lines(two_dir), lines(one_dir)
    for index, (a, b) in enumerate(zip(status_two, status_one)):
        if a != b:
            out.fail(f"equality: status line {index} differs: {a.strip()} / {b.strip()}")
            return
    if len(status_two) != len(status_one):
        out.fail(f"equality: {len(status_two)} status lines against {len(status_one)}")


def _write_beats(path, words, first_cycle=1000):
    """A beats.bin of the harness's record format from (tdata, tuser, tlast) words."""
    from . import beat
    records = [(first_cycle + 2 * i, data, (beat.LAST_FLAG if last else 0) <<
                beat.RECORD_FLAGS_LOW | user) for i, (data, user, last) in enumerate(words)]
    np.array(records, dtype=np.uint64).tofile(path)


def self_checks(record):
    """The two-branch checks pass the model's own run and fail planted faults."""
    import shutil
    import tempfile

    from . import beat, stimulus

    def verdict(function, *args):
        out = check.Outcome()
        function(*args, out)
        return out

    test = {"mode": "2K", "guard": "1/8", "profile": "RA", "snr_db": 25.0, "offset": 3.3,
            "symbols": 44, "seed": 4, "branches": [{"snr_db": 15.0}], "single_branch_mer": 1,
            "weight_check": 1}
    folder = tempfile.mkdtemp(prefix="msh_branches_")
    try:
        config = stimulus.generate(test, os.path.join(folder, "two"))
        run = os.path.join(folder, "two")
        ref = dict(np.load(os.path.join(run, "reference.npz")))
        words = stimulus.expected_beats(run, "2K")
        _write_beats(os.path.join(run, "beats.bin"), words)
        good = verdict(check_zero_csi, run, ref, config).passed
        carriers = ref["carriers"].shape[1]
        mask = np.uint64(~beat.data_mask("csi") & (2 ** 64 - 1))
        spoiled = [(int(np.uint64(d) & mask) if i // carriers == config["settle_symbols"] + 1
                    else d, u, last) for i, (d, u, last) in enumerate(words)]
        _write_beats(os.path.join(run, "beats.bin"), spoiled)
        bad = verdict(check_zero_csi, run, ref, config).passed
        record("zero-CSI check passes the model's beats and fails a symbol sent with CSI 0",
               good and not bad, f"{len(words) // carriers} symbols")

        def reads(scale):
            lines = []
            for i, (w0, w1) in enumerate(ref["weights"]):
                for a, w in enumerate((w0, int(round(w1 * scale)))):
                    lines.append((100 * i, a, STATUS_IN_SERVICE | STATUS_ENABLED
                                  | int(w) << STATUS_WEIGHT_SHIFT))
            return lines
        good = verdict(check_weights, reads(1.0), ref, config)
        bad = verdict(check_weights, reads(1.15), ref, config).passed
        record("weight check passes the model's ratios and fails them 0.6 dB off",
               good.passed and not bad, str(good.figures.get("weight_ratios")))

        # a model loop that wanders 3 words about the AGC target's word, read every 400 samples
        base = np.round(ref["gain_words"]).astype(int)
        wander = np.repeat(np.array([0, 3, -1, 2, 0, -3, 1, 0, 2, -1, 0, 1]), 400)
        looped = dict(ref, agc_words=base[:, None] + wander[None, :])

        def words_at(offset, swing=0):
            return [["tuner_words", str(1600 * i), str(base[0] + wander[400 * i]),
                     str(base[1] + wander[400 * i] + offset + swing * (-1) ** i)]
                    for i in range(12)]
        good = verdict(check_gain_words, words_at(0), looped).passed
        far = verdict(check_gain_words, words_at(20), looped).passed
        loose = verdict(check_gain_words, words_at(0, 4), looped).passed
        bare = verdict(check_gain_words, words_at(0), ref).passed
        record("tuner word check passes the model loop's words and fails one 20 words off, one "
               "that swings 4 words more than the model's loop, and a reference without the loop",
               good and not far and not loose and not bare,
               f"expected {np.round(ref['gain_words'], 1)}")

        compared = [j for j in range(ref["ref_mer"].size) if not np.isnan(ref["ref_mer"][j])]
        best = max(pooled_db(s[compared]) for s in ref["single_mer"])
        gain = pooled_db(ref["ref_mer"][compared]) - best

        def combining(design_gain):
            out = check.Outcome()
            out.figures["per_symbol"] = [(j, 0.0, ref["ref_mer"][j]) for j in compared]
            out.figures["mer_db"] = best + design_gain
            check_combining_gain(ref, {"combining_gain_db": gain - 0.1}, out)
            return out.passed
        record("combining-gain check passes a design at the model's gain and fails one 0.3 dB "
               "short of the margin", combining(gain) and not combining(gain - 0.4),
               f"model gain {gain:.2f} dB over the best branch")

        other = os.path.join(folder, "one")
        shutil.copytree(run, other)
        _write_beats(os.path.join(run, "beats.bin"), words)
        _write_beats(os.path.join(other, "beats.bin"), words)
        for name in (run, other):
            with open(os.path.join(name, "status.txt"), "w") as f:
                f.write("run 10\nstatus 4096 00000001\n" + ("tuner1 9 1\n" if name == run else ""))
        good = verdict(check_equal_streams, run, other).passed
        _write_beats(os.path.join(other, "beats.bin"), words, first_cycle=1001)
        bad = verdict(check_equal_streams, run, other).passed
        record("equality check passes equal streams and fails a stream one clock late",
               good and not bad, f"{len(words)} records")
    finally:
        shutil.rmtree(folder, ignore_errors=True)
