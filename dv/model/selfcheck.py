"""Self-checks of the model, run by the top-level runner before any design test."""

import os
import tempfile
import time

import numpy as np

from . import (bursts, channel, check, check_branches, check_duty, check_search, check_tracking,
               maps, mer, rx, stimulus, tps, tx)
from .params import ADC_RATE_HZ, MODES, Geometry


def _link(mode, guard, profile, snr_db, offset, symbols, seed=3, first_symbol=5, adc_w=12):
    g = Geometry(mode, guard)
    sent = tx.transmit(tx.TxConfig(g, symbols=symbols, first_symbol=first_symbol, seed=seed))
    start = 0.37 * g.symbol_length
    count = int((sent.signal.size - start - g.symbol_length) * ADC_RATE_HZ / g.elementary_rate)
    chan = channel.ChannelConfig(profile, snr_db=snr_db, offset_carriers=offset, start=start,
                                 seed=seed + 5, level=0.1)
    analog, _ = channel.apply(sent.signal, g, chan, count)
    adc = channel.adc_quantize(analog, 512, adc_w)
    got = rx.receive((adc[:, 0] + 1j * adc[:, 1]) / (2 ** (adc_w - 1) - 1), 8)
    index = np.floor((start + got.window_times) / g.symbol_length).astype(int)
    mers = [rx.mer_db(got.equalized[i], sent.carriers[index[i]], sent.data_mask[index[i]])
            for i in np.flatnonzero(got.estimated)]
    return g, sent, got, mers


def run():
    """Return a list of (name, passed, figure) tuples."""
    results = []

    def record(name, passed, figure):
        results.append((name, bool(passed), figure))

    # PRBS register rule against the x^11 + x^2 + 1 recurrence from eleven ones
    bits = maps.prbs(2000)
    expect = [1] * 11
    while len(expect) < 2000:
        expect.append(expect[-9] ^ expect[-11])
    record("prbs matches w(n+11) = w(n+2) xor w(n)", np.array_equal(bits, expect), "2000 bits")

    for mode in MODES:
        cp, tps_list = maps.carrier_maps(mode)
        k = MODES[mode][1]
        ok = (list(cp) == sorted(set(cp)) and list(tps_list) == sorted(set(tps_list))
              and cp[0] == 0 and cp[-1] == k - 1 and all(t % 3 for t in tps_list)
              and not set(cp) & set(tps_list))
        record(f"{mode} maps ascending, edges pilots, TPS off the grid", ok,
               f"{len(cp)} CP, {len(tps_list)} TPS")

    committed = os.path.join(os.path.dirname(__file__), "..", "tests", "cases",
                             "msh_carrier_maps.txt")
    with tempfile.TemporaryDirectory() as scratch:
        fresh = os.path.join(scratch, "maps.txt")
        maps.write_maps(fresh)
        same = os.path.exists(committed) and open(committed).read() == open(fresh).read()
    record("committed carrier maps equal the generator's", same, "dv/tests/cases")

    word = tps.tps_word(1, tps.TpsInfo())
    flipped = word.copy()
    flipped[30] ^= 1
    record("TPS parity: valid word has zero syndrome, one flip not",
           tps.syndrome(word[1:]) == 0 and tps.syndrome(flipped[1:]) != 0, "BCH(67,53)")

    for mode, guard in (("2K", "1/32"), ("8K", "1/4")):
        symbols = 12
        t0 = time.time()
        g, _, got, mers = _link(mode, guard, "AWGN", 50.0, 0.0, symbols)
        per_symbol = (time.time() - t0) / symbols
        record(f"{mode} {guard} AWGN 50 dB: float MER above 35 dB", min(mers) > 35.0,
               f"min {min(mers):.1f} dB over {len(mers)} symbols")
        if mode == "8K":
            record("8K symbol through TX, channel and RX in under 1 s", per_symbol < 1.0,
                   f"{per_symbol:.2f} s per symbol")

    for offset in (64.2, -63.8, 20.3):
        _, _, got, mers = _link("2K", "1/4", "AWGN", 40.0, offset, 10)
        whole = int(np.round(offset))
        record(f"integer search finds {whole} for offset {offset}",
               got.integer_offset == whole and abs(got.acquisition.frac_offset - (offset - whole))
               < 0.02, f"m {got.integer_offset}, fraction {got.acquisition.frac_offset:.3f}")

    g, _, got, mers = _link("2K", "1/8", "RA", 25.0, 3.3, 12)
    record("2K RA 25 dB: float MER above 15 dB", np.mean(mers) > 15.0,
           f"mean {np.mean(mers):.1f} dB")

    # TPS: 210 symbols from frame position 30, every complete frame bit-exact with zero syndrome
    g, sent, got, _ = _link("2K", "1/32", "AWGN", 20.0, -7.6, 210, first_symbol=30)
    bits = rx.tps_bits(got)
    found = tps.decode(bits)
    first_tx = int(np.floor((0.37 * g.symbol_length + got.window_times[0]) / g.symbol_length))
    good = len(found.words) >= 1
    for n, word_bits in enumerate(found.words):
        position = int(sent.positions[first_tx + found.frame_start + 68 * n])
        frame = position // 68
        sent_word = sent.tps_words[frame]
        good &= position % 68 == 0 and np.array_equal(word_bits[1:], sent_word[1:])
        good &= found.syndromes[n] == 0
    record("TPS reference decode bit-exact on every complete frame", good,
           f"{len(found.words)} frames")

    _check_checks(record)
    _check_saturation(record)
    _check_guard_change(record)
    _check_event_keys(record)
    _check_acq_result(record)
    check_tracking.self_checks(record)
    check_search.self_checks(record)
    check_duty.self_checks(record)
    _check_two_branches(record)
    return results


def _verdicts(function, *args):
    out = check.Outcome()
    function(*args, out)
    return out.passed


def _check_checks(record):
    """The register checks of the top-level tests pass a right reading and fail wrong ones."""
    words = np.array([tps.tps_word(f, tps.TpsInfo()) for f in range(4)])
    ref = {"tps_words": words}

    def status(value):
        return [["status", "100", "00000080"], ["tps_word0", "200", f"{value & 0xFFFFFFFF:08x}"],
                ["tps_word1", "202", f"{(value >> 32) & 0xFFFFFFFF:08x}"],
                ["tps_word2", "204", f"{value >> 64:08x}"]]

    exact = sum(int(b) << i for i, b in enumerate(words[2]))
    reversed_order = tps.word_value(words[2])
    one_bit = exact ^ (1 << 45)
    config = {"tps_frames_min": 1}
    record("TPS word check takes s_i in bit i and refuses the other order and a flipped bit",
           _verdicts(check.check_tps_words, status(exact), ref, config)
           and not _verdicts(check.check_tps_words, status(reversed_order), ref, config)
           and not _verdicts(check.check_tps_words, status(one_bit), ref, config),
           "frame 2 word")

    drop = {"adc_early_at": 1000}

    def drops(after):
        return [["adc_drop_count", "900", "0"], ["adc_early", "1001"],
                ["adc_drop_count", "2000", str(after)]]
    record("ADC_DROP check needs exactly one count after one early valid",
           _verdicts(check.check_adc_drop, drops(1), drop)
           and not _verdicts(check.check_adc_drop, drops(2), drop)
           and not _verdicts(check.check_adc_drop, drops(0), drop)
           and not _verdicts(check.check_adc_drop, drops(1), {}), "0, 1, 2 counts")

    echo = {"mode": "2K", "guard": "1/32", "bandwidth": 8, "echo_delay": 60, "echo_gain": 0.7,
            "seed": 52, "isi_settle_symbols": 1}

    def isi(*window_positions):
        status = [["run", "0"]]
        for n, position in enumerate(window_positions):
            # an energy share in the top byte, as any scan gives
            first = (check.expected_first_path(echo, position) & 0xFFFF) | 0xF0000000
            status.append(["fine_timing_status", str(10 + 1000 * n), f"{first:08x}"])
        return _verdicts(check.check_isi_free, status, echo)
    record("ISI check passes a window 2 samples before the first path, fails -3, 9 and 2 then 9",
           isi(2.0) and isi(2.0, 2.0) and not isi(-3.0) and not isi(9.0) and not isi(2.0, 9.0),
           "echo at 60 of 64, 2K")


def _check_event_keys(record):
    """The transmitter's TPS change and inverted bit reach the reference decode as sent, and the
    event check fails a count outside its range or a status bit never set."""
    g = Geometry("2K", "1/32")
    info = tps.TpsInfo(mode="2K", guard="1/32")
    decoded = {}
    for name, keys in (("change", {"tps_change_at": 136,
                                   "tps_change_info": tps.TpsInfo("2K", "1/32", rate_hp=2)}),
                       ("flip", {"tps_flip_at": 135})):
        sent = tx.transmit(tx.TxConfig(g, first_symbol=0, symbols=204, seed=2, tps_info=info,
                                       **keys))
        found = tps.decode(tps.differential_bits(sent.carriers[:, sent.tps_carrier]))
        decoded[name] = (found.syndromes, [tps.word_value(w[30:33]) for w in found.words])
    fields = decoded["change"][1]
    change = decoded["change"][0] == [0, 0, 0] and fields == [1, 1, 2]
    flip = decoded["flip"][0][0] == 0 and decoded["flip"][0][1] != 0
    record("TX keys: TPS field change from frame 2, inverted parity bit in frame 1",
           change and flip, f"syndromes {decoded['change'][0]} and {decoded['flip'][0]}")

    status = [["end_counter", str(100 + n), str(n), "1" if n == 11 else "0"] for n in range(16)]
    config = {"expect_events": {"LOCK_LOSS": [1, 1]}}
    good = _verdicts(check.check_events, status + [["irq_status", "90", "00000800", "1"]], config)
    no_bit = _verdicts(check.check_events, status, config)
    wrong = _verdicts(check.check_events, status + [["irq_status", "90", "00000800", "1"]],
                      {"expect_events": {"LOCK_LOSS": [2, 2]}})
    record("event check passes the expected count and fails a wrong count or a clear bit",
           good and not no_bit and not wrong, f"{good}, {no_bit}, {wrong}")


def _check_acq_result(record):
    """The acquisition checks fail a wrong mode or guard in ACQ_RESULT, a result never read, and
    ACQ_DONE read later than the test's bound after the run start."""
    clocks = Geometry("2K", "1/32").clocks_per_symbol
    ref = {"symbol_clocks": clocks}
    config = {"mode": "2K", "guard": "1/32", "acq_result_check": 1, "acquisition_symbols": 10}

    def run(done_at=5.0, result=0x9C400000, read_result=True):
        status = [["run", "100"]]
        for n in range(int(12 * clocks) // 64):
            cycle = 101 + 64 * n
            done = cycle - 100 >= done_at * clocks
            status.append(["status", str(cycle), f"{0x12 if done else 0x01:08x}"])
            if done:
                if read_result:
                    status.append(["acq_result", str(cycle + 3), f"{result:08x}"])
                break
        out = check.Outcome()
        check.measure_lock(status, ref, config, out)
        check.check_acq_result(status, ref, config, out)
        return out.passed
    record("acquisition checks pass 2K at GI 1/32 read at 5 symbols, fail GI 1/16, 4K, no "
           "ACQ_RESULT read and ACQ_DONE read at 10.05 symbols",
           run() and run(done_at=9.98) and not run(result=0x9C400010)
           and not run(result=0x9C400001) and not run(read_result=False)
           and not run(done_at=10.05), "ACQ_RESULT 0x9c400000, reads every 64 clocks")


def _check_guard_change(record):
    """A guard change keeps the index of every symbol, from its first sample to its last, and the
    TPS word check takes a word of the new guard only after the change."""
    old, new = Geometry("2K", "1/8"), Geometry("2K", "1/32")
    timeline = bursts.Timeline(old.symbol_length, {"symbol": 10, "length": new.symbol_length})
    index = np.arange(1, 20)
    first = np.where(index < 10, index * old.symbol_length,
                     10 * old.symbol_length + (index - 10) * new.symbol_length)
    kept = np.array_equal(timeline.index(first), index)
    kept &= np.array_equal(timeline.index(first - 1), index - 1)

    words = {g: np.array([tps.tps_word(f, tps.TpsInfo(guard=g)) for f in range(4)])
             for g in ("1/8", "1/32")}
    ref = {"tps_words": words["1/8"], "tps_words_after": words["1/32"],
           "tps_change_clock": np.array(1000)}
    value = sum(int(b) << i for i, b in enumerate(words["1/32"][1]))

    def read_at(cycle):
        return [["status", str(cycle - 10), "00000080"],
                ["tps_word0", str(cycle), f"{value & 0xFFFFFFFF:08x}"],
                ["tps_word1", str(cycle + 2), f"{(value >> 32) & 0xFFFFFFFF:08x}"],
                ["tps_word2", str(cycle + 4), f"{value >> 64:08x}"]]

    after = _verdicts(check.check_tps_words, read_at(1500), ref, {})
    before = _verdicts(check.check_tps_words, read_at(500), ref, {})
    record("guard change keeps symbol indices; a new guard's TPS word passes only after it",
           kept and after and not before, f"index kept {kept}, after {after}, before {before}")


def _saturation_stream():
    g = Geometry("2K", "1/4")
    return g, tx.transmit(tx.TxConfig(g, symbols=10, first_symbol=30, seed=7))


def _saturated_run(scratch, design_only, model_only=(), both=()):
    """check_run on a synthetic 2K stream whose beats are the model's carriers rounded to the
    output format, with saturated I or Q put in at (symbol, carrier) positions of the design,
    of the model or of both. Returns the outcome and the data carriers compared."""
    g, sent = _saturation_stream()
    symbols = sent.carriers.shape[0]
    rng = np.random.default_rng(11)
    shape = sent.carriers.shape
    model = sent.carriers + 0.05 * (rng.normal(size=shape) + 1j * rng.normal(size=shape))
    csi = rng.uniform(0.5, 1.5, shape)
    ref_mer = np.array([rx.mer_db(model[j], sent.carriers[j], sent.data_mask[j])
                        for j in range(symbols)])
    config = stimulus.full_config({"mode": "2K", "guard": "1/4", "settle_symbols": 0,
                                   "min_compared": symbols, "symbol_check": 1})
    stimulus.save_reference(config, scratch, g, sent, 0.0, model, csi, ref_mer)
    beats = stimulus.expected_beats(scratch, "2K")
    limit = 2 ** 15 - 1
    for j, k in list(design_only) + list(both):
        data, user, last = beats[j * g.carriers + k]
        # the negative end of the format on odd symbols
        beats[j * g.carriers + k] = ((data & ~0xFFFF) | (0x8000 if j % 2 else limit), user, last)
    far = 10 * 2 ** 11
    for j, k in model_only:
        # far off, inside the format, so that keeping it in the design's pool would show
        data, user, last = beats[j * g.carriers + k]
        beats[j * g.carriers + k] = ((data & ~0xFFFFFFFF) | far | (far << 16), user, last)
    for j, k in list(model_only) + list(both):
        model[j, k] = limit / 2.0 ** 11 + 0.3j
    stimulus.save_reference(config, scratch, g, sent, 0.0, model, csi, ref_mer)
    rows = [(4 * n, data, (last << 32) | user) for n, (data, user, last) in enumerate(beats)]
    np.array(rows, dtype=np.uint64).tofile(os.path.join(scratch, "beats.bin"))
    with open(os.path.join(scratch, "status.txt"), "w") as f:
        f.write("window 10 0\n")
    out = check.check_run(scratch, config)
    mer.judge(out)
    return out, int(np.count_nonzero(sent.data_mask))


def _rule_only(out):
    return len(out.failures) == 1 and out.failures[0].startswith(mer.FAILURE + ":")


def _check_saturation(record):
    _check_saturation_rule(record)
    _check_saturation_pools(record)
    _check_saturation_run(record)


def _check_saturation_rule(record):
    """The count alone, at the rule's edges: d carriers at the limit in the design alone and m in
    the model alone, among C compared."""
    cases = [
        # (C, d, m, fails)
        (1_000, 1, 0, False),
        (270_000, 54, 0, False),
        (270_000, 55, 0, True),
        (1_000, 9, 0, False),
        (1_000, 10, 0, True),
        (270_811, 81, 96, False),
        (270_000, 80, 50, False),
        (270_000, 120, 50, True),
        (15_000, 14, 2, False),
        (15_000, 15, 2, True),
    ]
    wrong = []
    for compared, design_only, model_only, fails in cases:
        count = mer.SaturationCount(compared, design_only, model_only)
        if count.failed != fails:
            wrong.append(count.text())
    record(f"MER rule: {len(cases)} saturation counts pass or fail as the rule says",
           not wrong, f"wrong: {wrong}" if wrong else "d 1 to 120, m 0 to 96, C 1,000 to 270,811")


def _check_saturation_pools(record):
    """symbol_pool, record and judge on 180 symbols of 1,512 data carriers, where the model
    saturates 100 carriers, the design keeps 50 of them at the limit and saturates more carriers
    of its own on top."""
    rng = np.random.default_rng(23)
    symbols, carriers = 180, 1512
    limit = 2 ** 15 / 2.0 ** 11
    sent = (rng.choice([-1.0, 1.0], (symbols, carriers))
            + 1j * rng.choice([-1.0, 1.0], (symbols, carriers)))
    model = sent + 0.05 * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
    design = model + 0.01 * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
    places = rng.permutation(symbols * carriers)[:220]
    shared, model_alone, extra = places[:50], places[50:100], places[100:]
    model.flat[np.concatenate([shared, model_alone])] = limit
    design.flat[shared] = -limit
    mask = np.ones(carriers, bool)

    def judged(own):
        hit = design.copy()
        hit.flat[extra[:own]] = limit * 1j
        out = check.Outcome()
        mer.record(out, "pool", [mer.symbol_pool(hit[j], model[j], sent[j], mask, j, j)
                                 for j in range(symbols)])
        mer.judge(out)
        return out

    within, above = judged(80), judged(120)
    counted = [(o.figures["saturated"]["design_only"], o.figures["saturated"]["model_only"])
               for o in (within, above)]
    record("MER rule: 80 design-only saturations on top of the model's pass against 50 "
           "model-only, 120 fail",
           within.passed and _rule_only(above) and counted == [(80, 50), (120, 50)],
           f"80: {within.failures or 'pass'}; 120: {above.failures[:1]}")


def _check_saturation_run(record):
    """check_run on a 2K stream of ten symbols: two carriers saturated in the model alone and one
    in both. Fourteen design-only saturations pass (bound 2 + 3 sqrt(16) = 14), 15
    fail, and the model-only carriers leave both pools. The design's value there is 10+10j, so
    the pools could not agree if either kept it."""
    _, sent = _saturation_stream()
    data = [(j, k) for j in range(sent.data_mask.shape[0])
            for k in np.flatnonzero(sent.data_mask[j])[::97]]
    model_only, both, design_only = data[:2], data[2:3], data[3:18]
    with tempfile.TemporaryDirectory() as scratch:
        within, compared = _saturated_run(scratch, design_only[:14], model_only, both)
        above, _ = _saturated_run(scratch, design_only, model_only, both)
    figures = within.figures
    saturated = figures.get("saturated", {})
    equal = abs(figures.get("mer_db", 0) - figures.get("reference_mer_db", 99)) < 0.02
    counted = (saturated.get("design_only"), saturated.get("model_only")) == (14, 2)
    listed = len(saturated.get("carriers", [])) == 14 + 2 + 1
    record(f"MER rule: 14 design-only saturations of {compared} data carriers pass against 2 "
           f"model-only, 15 fail; model-only and shared ones leave both pools",
           within.passed and equal and counted and listed and _rule_only(above),
           f"pooled {figures.get('mer_db')} against {figures.get('reference_mer_db')} dB, "
           f"{figures.get('mer_left_out')}; 15: {above.failures[:2]}")


BRANCH_LINK = {"mode": "2K", "guard": "1/8", "profile": "RA", "snr_db": 25.0, "offset": 3.3,
               "symbols": 30, "seed": 4}
WEIGHT_TOLERANCE_DB = 0.5  # on w1 / w0, the specification's comparison of the weights
DIVERSITY_GAIN_DB = 3.0
INDEPENDENT_CORRELATION = 0.5  # of the two branches' channels over the band
DEAD_MER_BOUND_DB = 0.1
TAG_LOSS_DB = 3.0
# The slope per bin is the sampling loop's approximation, which leaves about a sixth of the
# slope in the noise sum; without the slope removal 50 ppm in 2K raises it by about 7 dB.
DRIFT_NOISE_DB = 2.0


def _branch_link(seed=4, profile="RA", ppm=0.0, **branch):
    """A two-branch run of BRANCH_LINK with branch 1's settings: the config, transmission and
    each branch's receiver input."""
    c = stimulus.full_config(dict(BRANCH_LINK, seed=seed, profile=profile, ppm=ppm,
                                  branches=[branch]))
    g, sent, start, chan, _, branches, streams = stimulus.branch_chain(c)
    return c, g, sent, start, chan, stimulus.branch_inputs(c, branches, streams)


def _pooled_mer(g, sent, start, got, symbols=None):
    """MER in dB over the data carriers of every sent symbol (of those given)."""
    index = np.floor((start + got.window_times) / g.symbol_length).astype(int)
    power = error = 0.0
    for i in np.flatnonzero(got.estimated):
        j = index[i]
        if (symbols is None or i in symbols) and 0 <= j < sent.carriers.shape[0]:
            mask = sent.data_mask[j]
            power += np.sum(np.abs(sent.carriers[j][mask]) ** 2)
            error += np.sum(np.abs(got.equalized[i][mask] - sent.carriers[j][mask]) ** 2)
    return float(10 * np.log10(power / error))


def _same_result(one, two):
    sent = one.estimated
    return (np.array_equal(sent, two.estimated) and one.window_start == two.window_start
            and one.integer_offset == two.integer_offset
            and np.array_equal(one.equalized[sent], two.equalized[sent])
            and np.array_equal(one.csi[sent], two.csi[sent]))


def _check_two_branches(record):
    """The two-branch channel and receiver against the one-branch model and the weight rules."""
    c = stimulus.full_config(dict(BRANCH_LINK, branches=[{"fault": "dead"}]))
    alone = stimulus.signal_chain(c)[-1]
    streams = stimulus.branch_chain(c)[-1]
    record("two-branch channel: branch 0 equals the one-branch channel to the bit",
           np.array_equal(alone, streams[0]), f"{alone.size} ADC samples")

    c, g, sent, start, _, inputs = _branch_link(fault="dead")
    one = rx.receive(inputs[0], 8)
    dead = rx.receive_branches(inputs, 8)
    off = rx.receive_branches(inputs, 8, enable_at=[0, None])
    single = rx.receive_branches(inputs[:1], 8)
    same = [_same_result(one, got) for got in (dead, off, single)]
    tps_same = np.array_equal(rx.tps_bits(one), rx.tps_bits_branches(dead))
    record("two-branch receiver with one branch in service equals the one-branch receiver to the "
           "bit: branch 1 dead, off, absent", all(same) and tps_same,
           f"{np.count_nonzero(one.estimated)} symbols, equal {same}, TPS bits {tps_same}")

    states = dead.states
    averaged = ~np.isnan(states.noise[:, 1])
    difference = _pooled_mer(g, sent, start, dead) - _pooled_mer(g, sent, start, one)
    record("dead branch: not in acquisition, weight 0 and never qualified once averaged, "
           "combined MER equal to the live branch's",
           not dead.participants[1] and averaged.any() and not states.qualified[:, 1].any()
           and not states.weights[:, 1].any() and abs(difference) <= DEAD_MER_BOUND_DB,
           f"first average at symbol {np.argmax(averaged)}, MER difference {difference:+.3f} dB")
    _check_lost_branch(record)
    _check_faulty_branches(record)
    _check_combining_gain(record)
    _check_weaker_branch(record)
    _check_held_weights(record)
    check_branches.self_checks(record)


def _check_lost_branch(record):
    """Branch 1 takes part in acquisition and loses its signal before its first average. The
    three symbols before that average's boundary drain after it, and still combine the noise of
    branch 1 with the weight one of their tags."""
    c, g, sent, start, _, inputs = _branch_link(signal_until_symbol=7)
    got = rx.receive_branches(inputs, 8)
    one = rx.receive(inputs[0], 8)
    states = got.states
    first = int(np.argmax(~np.isnan(states.noise[:, 1])))
    weights = states.weights[:, 1]
    after = set(range(first, weights.size))
    difference = (_pooled_mer(g, sent, start, got, after)
                  - _pooled_mer(g, sent, start, one, after))
    tagged = set(range(first - 3, first))
    loss = _pooled_mer(g, sent, start, one, tagged) - _pooled_mer(g, sent, start, got, tagged)
    record("lost branch: weight one until its first average, 0 from then on, combined MER then "
           "equal to the live branch's",
           got.participants.all() and first > 0 and (weights[:first] == rx.WEIGHT_ONE).all()
           and not weights[first:].any() and abs(difference) <= DEAD_MER_BOUND_DB,
           f"weight 0 from symbol {first}, MER difference {difference:+.3f} dB over "
           f"{np.count_nonzero(got.estimated[first:])} symbols")
    record("lost branch: the three symbols before the first average keep their tags' weights",
           loss > TAG_LOSS_DB, f"{loss:.2f} dB below the live branch alone")


def _check_faulty_branches(record):
    """A stuck ADC and an ADC with one LSB of noise never qualify, so never set the weights."""
    figures = []
    good = True
    for fault in ({"fault": "stuck", "code": [517, -203]}, {"fault": "lsb"}):
        _, _, _, _, _, inputs = _branch_link(**fault)
        states = rx.receive_branches(inputs, 8).states
        averaged = ~np.isnan(states.noise[:, 1])
        good &= (averaged.any() and not states.qualified[:, 1].any()
                 and not states.in_service[:, 1].any() and not states.weights[:, 1].any()
                 and (states.weights[:, 0] == rx.WEIGHT_ONE).all())
        figures.append(f"{fault['fault']}: N {states.noise[-1, 1]:.2g}, "
                       f"P {states.pilot[-1, 1]:.2g}")
    record("stuck and one-LSB branches are never qualified and never the weight reference", good,
           ", ".join(figures))


def _check_combining_gain(record):
    """Two branches at 25 dB on independent urban channels: the combination beats either by
    more than the array gain of two branches of equal noise would give alone."""
    c, g, sent, start, chan, inputs = _branch_link(seed=3, profile="TU")
    got = rx.receive_branches(inputs, 8)
    singles = [_pooled_mer(g, sent, start, rx.receive(x, 8)) for x in inputs]
    combined = _pooled_mer(g, sent, start, got)
    h = [channel.frequency_response(g, chan, branch=a) for a in range(2)]
    correlation = abs(np.vdot(h[0], h[1])) / (np.linalg.norm(h[0]) * np.linalg.norm(h[1]))
    gain = combined - max(singles)
    record(f"two branches on independent channels: combined MER more than {DIVERSITY_GAIN_DB} dB "
           f"above the better branch", gain > DIVERSITY_GAIN_DB and got.participants.all()
           and correlation < INDEPENDENT_CORRELATION,
           f"combined {combined:.2f} dB, branches {singles[0]:.2f} and {singles[1]:.2f} dB, "
           f"gain {gain:.2f} dB, channel correlation {correlation:.2f}")


def _check_weaker_branch(record):
    """Branch 1 at 15 dB beside branch 0 at 25 dB, both at the same level: every weight from
    a full average of both is 0.1 within the tolerance. The same run with a sampling offset left
    uncorrected reads nearly the same noise, because the slope is removed with the common phase."""
    _, _, _, _, _, inputs = _branch_link(snr_db=15.0)
    states = rx.receive_branches(inputs, 8).states
    _, _, _, _, _, inputs = _branch_link(snr_db=15.0, ppm=50.0)
    drifting = rx.receive_branches(inputs, 8).states
    rise_db = 10 * np.log10(drifting.noise[-1, 0] / states.noise[-1, 0])
    record(f"50 ppm left uncorrected raises the noise average by less than {DRIFT_NOISE_DB} dB",
           rise_db < DRIFT_NOISE_DB, f"{rise_db:.2f} dB on branch 0")
    formed = ~np.isnan(states.noise).any(axis=1)
    ratio_db = 10 * np.log10(states.weights[formed, 1] / states.weights[formed, 0] / 0.1)
    record("branch 10 dB weaker: weight within 0.5 dB of 0.1",
           formed.any() and (np.abs(ratio_db) <= WEIGHT_TOLERANCE_DB).all()
           and (states.weights[formed, 0] == rx.WEIGHT_ONE).all(),
           f"{np.count_nonzero(formed)} symbols, w1 / w0 from "
           f"{np.min(states.weights[formed, 1]) / rx.WEIGHT_ONE:.3f} to "
           f"{np.max(states.weights[formed, 1]) / rx.WEIGHT_ONE:.3f}")


def _check_held_weights(record):
    """branch_states on continual pilots of one with noise of power 0.01 (branch 0) and 0.02
    (branch 1) until symbol 20 and 0.6 on both from then on, where the pilots still correlate but
    no average qualifies: the weights 1 and 0.5 and both branches in service are held."""
    g = Geometry("2K", "1/4")
    cp, _ = maps.carrier_maps("2K")
    rng = np.random.default_rng(31)
    symbols = 40
    carriers = []
    for quiet in (0.01, 0.02):
        power = np.where(np.arange(symbols) < 20, quiet, 0.6)[:, None]
        values = np.zeros((symbols, g.carriers), dtype=complex)
        values[:, cp] = 1.0 + np.sqrt(power / 2) * (rng.normal(size=(symbols, len(cp)))
                                                     + 1j * rng.normal(size=(symbols, len(cp))))
        carriers.append(values)
    states = rx.branch_states(carriers, g, np.zeros(symbols), cp, [True, True], [0, 0])
    failing = ~states.qualified.any(axis=1) & ~np.isnan(states.noise[:, 0])
    first = int(np.argmax(failing))
    before = states.weights[first - 1]
    held = failing.any() and all(
        np.array_equal(states.weights[i], before) and states.in_service[i].all()
        for i in np.flatnonzero(failing))
    near = abs(before[1] / rx.WEIGHT_ONE - 0.5) < 0.1 and before[0] == rx.WEIGHT_ONE
    record("no branch qualified: the branches in service and their weights are held",
           held and near and not states.low[first:].any(),
           f"{np.count_nonzero(failing)} symbols held from symbol {first} at weights "
           f"{before.tolist()}")


if __name__ == "__main__":
    outcome = run()
    for name, passed, figure in outcome:
        print(f"{'PASS' if passed else 'FAIL'} model: {name} ({figure})")
    print(f"{sum(p for _, p, _ in outcome)} passed, {sum(not p for _, p, _ in outcome)} failed")
