"""Tracking checks of a top-level run: window moves and stability, ISI-free window from lock on,
loop settling, every output symbol against its reference, and the MER pool around a move."""

import numpy as np

from . import beat, channel, mer
from .params import ADC_RATE_HZ, CLOCKS_PER_ADC_SAMPLE, Geometry

REVERSAL_SYMBOLS = 8  # no move back within this many symbols of a move the other way
STABILITY = "window stability"  # name of that check, which begins its failure lines
SYMBOL_MER_MARGIN_DB = 3.0  # a valid symbol keeps at most twice the reference's error power
CARRIER_SETTLED = 0.01  # NCO within this many carrier spacings of the channel's fraction
RATE_SETTLED_PPM = 5.0  # RATE_CORR within this of the channel's clock offset
ISI_LAG_SYMBOLS = 6  # a FIRST_PATH read describes a window at most this many symbols old
STRADDLE_BEFORE, STRADDLE_AFTER = 3, 2  # symbols whose time interpolation spans a step


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def _run_start(status):
    run = [int(e[1]) for e in status if e[0] == "run"]
    return run[-1] if run else 0


def _reads(status, name, start):
    return [(int(e[1]), int(e[2], 16)) for e in status if e[0] == name and int(e[1]) > start]


def _polls(status, start):
    return _reads(status, "status", start)


def _last_acquisition(status):
    """Clock of the last STATUS read before the final acquisition of the run, so a soft reset or
    a restart starts the window history again."""
    start = _run_start(status)
    idle = [c for c, v in _polls(status, start) if not (v >> 4) & 1]
    return idle[-1] if idle else start


def _acquired_at(status, start):
    acquired = [c for c, v in _polls(status, start) if (v >> 4) & 1]
    return acquired[0] if acquired else None


def _locked_at(status, start):
    locked = [c for c, v in _polls(status, start) if (v >> 6) & 1]
    return locked[0] if locked else None


def window_moves(status, start, settle=0):
    """(clock, samples) of every WIN_POS change read after the run start. WIN_POS shows the window
    that ended last, so a move taken at the last boundary before a restart shows one boundary
    after it: reads before the clock settle only set the reference."""
    moves, last = [], None
    for cycle, value in _reads(status, "window", start):
        if cycle < settle:
            last = value & 0xFFFF
            continue
        position = value & 0xFFFF
        if last is not None and position != last:
            moves.append((cycle, _signed(position - last, 16)))
        last = position
    return moves


def tx_index_at(cycle, ref, config):
    """Index of the transmitted symbol at the tuner input at a clock (constant clock offset)."""
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    adc = cycle / CLOCKS_PER_ADC_SAMPLE
    t = float(ref["start"]) + adc / (1.0 + config["ppm"] * 1e-6) * g.elementary_rate / ADC_RATE_HZ
    return int(t // g.symbol_length)


def report_tracking(status, ref, config, out):
    """Window moves and loop settling, in symbols after acquisition complete."""
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    start = _last_acquisition(status)
    acquired = _acquired_at(status, start)
    if acquired is None:
        return
    per_symbol = g.clocks_per_symbol
    out.figures["moves_after_acquisition"] = [
        (round((c - acquired) / per_symbol, 1), d)
        for c, d in window_moves(status, start, acquired + per_symbol)]

    # settled from the last read outside the tolerance on
    def settled(reads, error, tolerance):
        late = [c for c, v in reads if c > acquired]
        if not late:
            return None
        outside = [c for c, v in reads if c > acquired and abs(error(v)) > tolerance]
        if outside and outside[-1] == late[-1]:
            return "never"
        return round(((outside[-1] if outside else acquired) - acquired) / per_symbol, 1)

    if config.get("ppm_ramp") or config.get("offset_ramp"):
        return
    per_ppm = 1e-6 * (14.0 / config["bandwidth"]) * 2 ** 30
    rate = _reads(status, "rate_corr", start)
    out.figures["rate_settled_symbol"] = settled(
        rate, lambda v: _signed(v, 32) / per_ppm - config["ppm"], RATE_SETTLED_PPM)
    inside = [c for c, v in rate if c > acquired
              and abs(_signed(v, 32) / per_ppm - config["ppm"]) <= RATE_SETTLED_PPM]
    out.figures["rate_pull_in_symbol"] = (round((inside[0] - acquired) / per_symbol, 1)
                                          if inside else "never")
    tail = [_signed(v, 32) / per_ppm for c, v in rate[-8:]]
    if tail:
        out.figures["rate_end_ppm"] = (round(min(tail), 1), round(max(tail), 1))
    offsets = _reads(status, "offset", start)
    if offsets:
        whole = _signed(offsets[-1][1], 8)
        per_carrier = (config["bandwidth"] / 14.0) / g.fft_size * 2 ** 24
        nco = _reads(status, "nco_freq", start)
        out.figures["carrier_settled_symbol"] = settled(
            nco, lambda v: _signed(v, 24) / per_carrier - (config["offset"] - whole),
            CARRIER_SETTLED)


def check_window_stability(status, ref, config, out):
    """Static channel, no clock offset: after fine timing's first placement (the first moves,
    all in one direction) no move goes back within REVERSAL_SYMBOLS of a move the other way."""
    static = (not config.get("ppm") and not config.get("ppm_ramp") and not config["delay_step"]
              and not config.get("doppler"))
    if not static:
        return
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    start = _last_acquisition(status)
    acquired = _acquired_at(status, start)
    settle = acquired + g.clocks_per_symbol if acquired is not None else 0
    moves = window_moves(status, start, settle)
    windows = _reads(status, "window", start)
    if not windows:
        out.fail(f"{STABILITY}: no WINDOW read after acquisition, stability not checked")
        return
    if not moves:
        out.figures["moves_per_100_symbols"] = 0.0
        return
    placement = 1
    while placement < len(moves) and np.sign(moves[placement][1]) == np.sign(moves[0][1]):
        placement += 1
    later = moves[placement:]
    span = (windows[-1][0] - moves[placement - 1][0]) / g.clocks_per_symbol
    out.figures["moves_per_100_symbols"] = round(100.0 * len(later) / span, 1) if span > 0 else 0.0
    reversals = []
    for n, (cycle, delta) in enumerate(moves):
        if n < placement:
            continue
        for before, other in moves[:n]:
            gap = round((cycle - before) / g.clocks_per_symbol)
            if np.sign(other) != np.sign(delta) and gap < REVERSAL_SYMBOLS:
                reversals.append((cycle, delta, other, gap))
                break
    for cycle, delta, other, gap in reversals[:3]:
        out.fail(f"{STABILITY}: window moved {delta:+d} at clock {cycle}, {gap} symbols after a "
                 f"move of {other:+d}")


def expected_first_path(config, position):
    """FIRST_PATH the CIR rule of doc/fine_timing.rst reads for the test's static channel with its
    direct path position samples after the window start (no noise)."""
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    chan = channel.ChannelConfig(profile=config["profile"], echo_delay=config["echo_delay"],
                                 echo_gain=config["echo_gain"], seed=config["seed"] + 5,
                                 **channel.path_settings(config, g.elementary_rate))
    delays, gains = channel.path_gains(chan, np.array([0.0]), g.elementary_rate)
    grid = np.arange(0, g.carriers, 3)
    estimate = np.zeros(grid.size, complex)
    for delay, gain in zip(delays * g.elementary_rate, gains[:, 0]):
        estimate += gain * np.exp(-2j * np.pi * grid * (delay + position) / g.fft_size)
    half = g.fft_size // 2
    spectrum = np.zeros(half, complex)
    spectrum[:grid.size] = estimate
    power = np.abs(np.fft.ifft(spectrum)) ** 2
    threshold = power.max() / 64.0
    signed = np.where(np.arange(half) < 7 * g.fft_size // 16, np.arange(half),
                      np.arange(half) - half)
    significant = (power >= threshold) & (signed >= -g.fft_size // 16)
    return int(signed[significant].min())


def channel_spread(config):
    """Delay of the last path after the first, elementary samples."""
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    chan = channel.ChannelConfig(profile=config["profile"], echo_delay=config["echo_delay"],
                                 echo_gain=config["echo_gain"], seed=config["seed"] + 5,
                                 **channel.path_settings(config, g.elementary_rate))
    delays, _ = channel.path_gains(chan, np.array([0.0]), g.elementary_rate)
    return float(np.max(delays) * g.elementary_rate)


def check_isi_from_lock(status, ref, config, out):
    """Every FIRST_PATH read that describes a window taken after TRACK_LOCK (reads from
    ISI_LAG_SYMBOLS after it) maps, through the model's CIR of the channel, to a direct-path
    position between 0 and Ng less the channel's spread."""
    if not config.get("isi_lock_check"):
        return
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    start = _run_start(status)
    locked = _locked_at(status, start)
    if locked is None:
        out.fail("TRACK_LOCK never read, the ISI-free window was not checked")
        return
    from_clock = locked + ISI_LAG_SYMBOLS * g.clocks_per_symbol
    reads = [(c, _signed(v, 16)) for c, v in _reads(status, "fine_timing_status", start)
             if c >= from_clock and v]
    if not reads:
        out.fail("no FINE_TIMING_STATUS scan result read after lock")
        return
    free_high = g.guard_length - channel_spread(config)
    positions = np.arange(-g.guard_length / 2, g.guard_length + 8.0, 0.125)
    table = np.array([expected_first_path(config, p) for p in positions])
    spans, outside = {}, []
    for cycle, first in reads:
        if first not in spans:
            match = positions[np.abs(table - first) <= 1]
            spans[first] = (float(match.min()), float(match.max())) if match.size else None
        span = spans[first]
        if span is None or not 0 <= 0.5 * (span[0] + span[1]) <= free_high:
            outside.append((cycle, first, span))
    out.figures["isi_free_region"] = (0.0, round(free_high, 1))
    out.figures["direct_path_in_window"] = sorted(
        {round(0.5 * (s[0] + s[1]), 1) for s in spans.values() if s})
    out.figures["isi_reads_outside"] = f"{len(outside)} of {len(reads)}"
    for cycle, first, span in outside[:3]:
        where = "no position" if span is None else f"{0.5 * (span[0] + span[1]):.1f} samples"
        out.fail(f"{(cycle - locked) / g.clocks_per_symbol:.1f} symbols after lock FIRST_PATH "
                 f"{first} puts the direct path at {where}, outside the ISI-free 0 to "
                 f"{free_high:.1f}")


def check_lock_held(status, config, out):
    """From the first TPS lock on, the receiver stays in TRACK with TPS locked and counts no lock
    loss."""
    if not config.get("lock_hold"):
        return
    start = _run_start(status)
    polls = _polls(status, start)
    first = next((n for n, (_, v) in enumerate(polls) if (v >> 7) & 1), None)
    if first is None:
        out.fail("TPS never locked, lock holding not checked")
        return
    dropped = [(c, v) for c, v in polls[first:] if (v & 0xF) != 4 or not (v >> 7) & 1]
    losses = [int(e[2]) for e in status if e[0] == "lock_loss_count" and int(e[1]) > start]
    out.figures["lock_losses"] = max(losses) if losses else None
    if not losses:
        out.fail("LOCK_LOSS counter never read")
    elif max(losses):
        out.fail(f"LOCK_LOSS counted {max(losses)}")
    for cycle, value in dropped[:3]:
        out.fail(f"STATUS {value:08x} at clock {cycle}: out of TRACK or TPS lock after lock")


def symbol_errors(z, ref, j, config, usable=None):
    """Hard-decision symbol error rates over the data carriers of transmitted symbol j, or over
    the usable ones that the MER rule keeps: of the output z, and of the reference's equalized
    carriers (NaN without a reference)."""
    from .tx import qam_points
    points = qam_points(config.get("constellation", "16QAM"))
    mask = ref["data_mask"][j] if usable is None else usable
    sent = ref["carriers"][j][mask]

    def rate(values):
        decided = points[np.argmin(np.abs(values[:, None] - points[None, :]), axis=1)]
        return float(np.mean(np.abs(decided - sent) > 1e-6))
    reference = ref["ref_eq"][j][mask]
    return rate(z[mask]), (np.nan if np.isnan(reference).any() else rate(reference))


def all_invalid(data):
    """An output symbol sent with its estimate marked invalid: zero I/Q and CSI on every beat."""
    return data.size > 0 and not np.any(data & np.uint64(beat.data_mask("re", "im", "csi")))


def missing_counts(counts, modulo):
    """Count tags skipped between successive symbols of one stream segment."""
    missing = []
    for before, after in zip(counts, counts[1:]):
        missing.extend((before + step) % modulo for step in range(1, (after - before) % modulo))
    return missing


def report_invalid_and_dropped(symbols, out):
    """Symbols sent invalid leave the match, and count tags never sent are listed. Both are the
    specification's outcome for a symbol whose estimate cannot be trusted, so neither fails."""
    from .params import SYMBOL_COUNT_MODULO
    invalid, dropped, segments = [], [], {}
    for s in symbols:
        count = beat.user_field(s.user, "count")
        segments.setdefault(s.segment, []).append(count)
        if not s.truncated and all_invalid(s.data):
            invalid.append(count)
    for counts in segments.values():
        dropped.extend(missing_counts(counts, SYMBOL_COUNT_MODULO))
    if invalid:
        out.figures["invalid_symbols"] = invalid
    if dropped:
        out.figures["dropped_symbols"] = dropped


def check_symbols(compared, decisions, config, out):
    """Every output symbol is the transmitted symbol its count names, settling symbols included:
    its hard-decision error rate is nearer the reference's for that symbol than the 1 - 1/M of an
    unrelated symbol, and its MER is within SYMBOL_MER_MARGIN_DB of the reference's."""
    if not config.get("symbol_check"):
        return
    from .tx import QAM_LEVELS
    unrelated = 1.0 - 1.0 / QAM_LEVELS[config.get("constellation", "16QAM")] ** 2
    checked, worst, worst_errors, pools = 0, None, None, []
    for j, symbol_mer, ref_mer, index, _, pool in compared:
        errors, ref_errors = decisions[j]
        if np.isnan(ref_mer) or np.isnan(ref_errors):
            continue
        checked += 1
        pools.append(pool)
        shortfall = ref_mer - symbol_mer
        worst = shortfall if worst is None else max(worst, shortfall)
        excess = errors - ref_errors
        worst_errors = excess if worst_errors is None else max(worst_errors, excess)
        if errors > 0.5 * (ref_errors + unrelated):
            out.fail(f"symbol {j} (output {index}): {100 * errors:.0f}% symbol errors against "
                     f"{100 * ref_errors:.0f}% for the reference, nearer an unrelated symbol")
        if shortfall > SYMBOL_MER_MARGIN_DB:
            out.fail(f"symbol {j} (output {index}): MER {symbol_mer:.2f} dB against the reference "
                     f"{ref_mer:.2f} dB, more than {SYMBOL_MER_MARGIN_DB} dB below")
    out.figures["symbols_checked"] = f"{checked} of {len(compared)}"
    mer.record(out, "symbols_checked", pools)
    if worst is not None:
        out.figures["worst_symbol_shortfall_db"] = round(float(worst), 2)
        out.figures["worst_symbol_error_excess"] = round(float(worst_errors), 3)
    if checked < len(compared):
        out.notes.append(f"{len(compared) - checked} symbols have no reference and were not "
                         "checked one by one")


def check_move_pool(compared, status, ref, config, out):
    """Accuracy with a window move: the pooled MER leaves out only the symbols whose time
    interpolation spans the channel's timing step, and pools at least min_after_move symbols
    from the design's move on."""
    if not config.get("move_pool"):
        return
    step = config["delay_step_symbol"]
    straddle = range(step - STRADDLE_BEFORE, step + STRADDLE_AFTER + 1)
    start = _run_start(status)
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    step_clock = ((step * g.symbol_length - float(ref["start"])) * (1.0 + config["ppm"] * 1e-6)
                  * ADC_RATE_HZ / g.elementary_rate * CLOCKS_PER_ADC_SAMPLE)
    after = [(c, d) for c, d in window_moves(status, start) if c > step_clock]
    if not after:
        out.fail("no window move read after the channel's timing step")
        return
    moved = tx_index_at(after[0][0], ref, config)
    settled = [c for c in compared if c[3] >= config["settle_symbols"] and not np.isnan(c[2])]
    pool = [c for c in settled if c[0] not in straddle]
    left_out = [c[0] for c in settled if c[0] in straddle]
    out.figures["move_symbol"] = moved
    out.figures["move_pool_left_out"] = (f"{len(left_out)} symbols {left_out}: time "
                                         f"interpolation spans the step at symbol {step}")
    after_move = [c for c in pool if c[0] >= moved]
    out.figures["pooled_after_move"] = len(after_move)
    out.figures["pooled_with_old_pilots"] = len([c for c in pool if moved <= c[0] < moved + 3])
    need = config.get("min_after_move", 0)
    if len(after_move) < need:
        out.fail(f"only {len(after_move)} settled symbols pooled after the move at symbol "
                 f"{moved}, {need} needed")
    seen = {c[0] for c in compared}
    if seen:
        missing = [j for j in range(min(seen), max(seen) + 1) if j not in seen
                   and j not in straddle]
        for j in missing[:3]:
            out.fail(f"symbol {j} outside the step's span was not output or not identified")
    if not pool:
        out.fail("no symbol in the pool around the move")
        return
    design, reference = mer.pooled(c[5] for c in pool)
    mer.record(out, "move_pool", (c[5] for c in pool))
    out.figures["move_pool_mer_db"] = round(float(design), 2)
    out.figures["move_pool_reference_mer_db"] = round(float(reference), 2)
    if design < reference - config["mer_margin_db"]:
        out.fail(f"MER with the move: {design:.2f} dB against reference {reference:.2f} dB over "
                 f"{len(pool)} symbols, more than {config['mer_margin_db']} dB below")


def check_tracking(status, ref, config, compared, decisions, out):
    report_tracking(status, ref, config, out)
    check_window_stability(status, ref, config, out)
    check_isi_from_lock(status, ref, config, out)
    check_lock_held(status, config, out)
    check_symbols(compared, decisions, config, out)
    check_move_pool(compared, status, ref, config, out)


def self_checks(record):
    """The tracking checks pass a right run and fail wrong ones."""
    from .check import Outcome

    def verdict(function, *args):
        out = Outcome()
        function(*args, out)
        return out.passed

    config = {"mode": "2K", "guard": "1/32", "bandwidth": 8, "ppm": 0, "delay_step": 0,
              "profile": "ECHO", "echo_delay": 57.6, "echo_gain": 1.0, "seed": 3,
              "isi_lock_check": 1, "lock_hold": 1, "symbol_check": 1, "settle_symbols": 1,
              "delay_step_symbol": 20, "move_pool": 1, "min_after_move": 5, "mer_margin_db": 0.5}
    clocks = Geometry("2K", "1/32").clocks_per_symbol

    def windows(*moves):
        status, position = [["run", "0"], ["window", "1", "0"]], 0
        for symbol, delta in moves:
            position += delta
            status.append(["window", str(int(symbol * clocks)), f"{position & 0xFFFF:x}"])
        status.append(["window", str(int(60 * clocks)), f"{position & 0xFFFF:x}"])
        return status
    record("window stability check passes a placement and a late reversal, fails an early one",
           verdict(check_window_stability, windows((5, 16), (6, 16), (20, 3), (30, -3)), None,
                   config)
           and not verdict(check_window_stability, windows((5, 16), (6, 16), (20, 3), (24, -3)),
                           None, config)
           and not verdict(check_window_stability, windows((5, 16), (8, -2)), None, config),
           "reversal at 10 and 4 symbols")

    def isi(*positions):
        status = [["run", "0"], ["status", "10", "00000044"]]
        for n, position in enumerate(positions):
            first = (expected_first_path(config, position) & 0xFFFF) | 0xF0000000
            status.append(["fine_timing_status", str(int((7 + n) * clocks)), f"{first:08x}"])
        return verdict(check_isi_from_lock, status, None, config)
    record("ISI check from lock passes the direct path at 3 samples, fails -3, 9 and 3 then 9",
           isi(3.0) and isi(3.0, 3.0) and not isi(-3.0) and not isi(9.0) and not isi(3.0, 9.0),
           "0 dB echo at 57.6 of 64, 2K")

    locked = [["run", "0"], ["status", "10", "000000f4"], ["lock_loss_count", "11", "0"],
              ["status", "20", "000000f4"]]
    record("lock check passes a held lock, fails a lost TPS lock, a restart and a counted loss",
           verdict(check_lock_held, locked, config)
           and not verdict(check_lock_held, locked + [["status", "30", "00000074"]], config)
           and not verdict(check_lock_held, locked + [["status", "30", "000000f1"]], config)
           and not verdict(check_lock_held, locked + [["lock_loss_count", "31", "1"]], config),
           "STATUS and LOCK_LOSS")

    def entry(j, design_db, model_db, index):
        """A compared symbol of eight unit carriers with the given MER."""
        pool = mer.SymbolPool(key=j, symbol=j, carriers=8, usable=np.ones(8, bool), power=8.0,
                              design_error=8.0 * 10 ** (-design_db / 10),
                              model_error=8.0 * 10 ** (-model_db / 10), left_out=[],
                              design_only=0)
        return (j, design_db, model_db, index, 0, pool)

    def symbols(shortfall, errors=0.1):
        compared = [entry(5, 14.0, 14.2, 0), entry(6, 14.0 - shortfall, 14.0, 1)]
        return verdict(check_symbols, compared, {5: (0.1, 0.1), 6: (errors, 0.1)}, config)
    from .tx import qam_points
    rng = np.random.default_rng(5)
    points = qam_points("16QAM")
    sent = points[rng.integers(0, 16, (1, 600))]
    table = {"carriers": sent, "data_mask": np.ones(sent.shape, bool), "ref_eq": sent + 0.05}
    right = symbol_errors(sent[0] + 0.1 * rng.normal(size=600), table, 0, {})
    wrong = symbol_errors(points[rng.integers(0, 16, 600)], table, 0, {})
    record("symbol check passes 2.9 dB below the reference and 45% errors against 10%, fails "
           "3.1 dB and 60%; hard decisions give 0 for the right symbol, 15/16 for another",
           symbols(2.9) and symbols(0.0, 0.45) and not symbols(3.1) and not symbols(0.0, 0.6)
           and right == (0.0, 0.0) and abs(wrong[0] - 15 / 16) < 0.05,
           f"{100 * wrong[0]:.0f}% for another symbol")

    flagged = np.array([0x0100_0000_0000, 0x0020_0000_0000_0000], dtype=np.uint64)
    kept = np.array([0x0100_0000_0000, 0x0100_0000_0800], dtype=np.uint64)
    record("invalid symbols need zero I/Q and CSI on every beat, and skipped count tags are "
           "listed across the count's wrap",
           all_invalid(flagged) and not all_invalid(kept) and not all_invalid(kept[:0])
           and missing_counts([269, 270, 2, 3], 272) == [271, 0, 1]
           and missing_counts([5, 6, 7], 272) == [],
           "index and flag bits alone, one beat with CSI")

    ref = {"carriers": np.ones((40, 8), complex), "data_mask": np.ones((40, 8), bool),
           "start": 0.0}
    moved = [["run", "0"], ["window", "1", "0"], ["window", str(int(25.5 * clocks)), "c"]]

    def pool(worse_at, after=12):
        compared = [entry(j, 20.0 - (9.0 if j == worse_at else 0.0), 20.0, j)
                    for j in range(14, 26 + after)]
        return verdict(check_move_pool, compared, moved, ref, config)
    record("move pool check passes equal MER, fails a bad symbol after the move or too few "
           "after it, leaves out only the step's span",
           pool(None) and pool(20) and not pool(27) and not pool(23) and not pool(None, 2),
           "step at 20, move at 25")

    # the ramps of the channel are undone exactly by the reference front end of a ramped run
    from . import drift, rx, tx
    g = Geometry("2K", "1/8")
    sent = tx.transmit(tx.TxConfig(g, symbols=14, first_symbol=3, seed=4))
    start = 0.41 * g.symbol_length
    count = int((sent.signal.size - start - g.symbol_length) * ADC_RATE_HZ / g.elementary_rate)
    ramp = channel.ChannelConfig("AWGN", snr_db=50.0, offset_carriers=2.2, sampling_ppm=-30.0,
                                 start=start, seed=9, level=0.1, offset_ramp=0.3, ppm_ramp=60.0)
    analog, _ = channel.apply(sent.signal, g, ramp, count)
    adc = channel.adc_quantize(analog, 512, 12)
    samples = (adc[:, 0] + 1j * adc[:, 1]) / 2047.0

    def worst_mer(elementary):
        got = rx.receive(samples, 8, ppm_correction=-30.0, elementary=elementary)
        index = np.floor((start + got.window_times - got.window_pos) / g.symbol_length)
        return min(rx.mer_db(got.equalized[i], sent.carriers[int(index[i])],
                             sent.data_mask[int(index[i])]) for i in np.flatnonzero(got.estimated))
    ideal, plain = worst_mer(drift.elementary(samples, g, ramp)), worst_mer(None)
    record("ramped channel: the ideal front end gives a float MER above 35 dB, a fixed "
           "correction below 30 dB", ideal > 35.0 and plain < 30.0,
           f"{ideal:.1f} and {plain:.1f} dB")
