"""Checks of a top-level run against the reference: symbol identity, flags, tags, MER, TPS word."""

import os
from dataclasses import dataclass, field

import numpy as np

from . import tps
from .params import OUT_FRAC_BITS, SYMBOL_COUNT_MODULO, SYMBOLS_PER_FRAME

# The harness checks every beat for protocol, order, framing and map flags. Here each received
# symbol is matched to the transmitted symbol it carries by correlation over its data carriers.
MATCH_MIN = 0.5  # normalized correlation needed to name the transmitted symbol
MATCH_GAP = 0.2  # and its lead over the runner-up


@dataclass
class Received:
    segment: int
    cycle: int
    data: np.ndarray
    user: int
    truncated: bool


@dataclass
class Outcome:
    failures: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    figures: dict = field(default_factory=dict)

    def fail(self, text):
        self.failures.append(text)

    @property
    def passed(self):
        return not self.failures


def read_beats(path):
    raw = np.fromfile(path, dtype=np.uint64).reshape(-1, 3)
    symbols, current, segment = [], [], 0
    start_cycle = 0
    for cycle, data, word in raw:
        flags = int(word >> np.uint64(32))
        user = int(word & np.uint64(0xFFFFFFFF))
        if flags & 0x100:
            segment += 1
            current = []
            continue
        if not current:
            start_cycle = int(cycle)
        current.append(int(data))
        if flags & 1:
            array = np.array(current, dtype=np.uint64)
            truncated = bool((int(current[-1]) >> 56) & 1)
            symbols.append(Received(segment, start_cycle, array, user, truncated))
            current = []
    return symbols


def decode(data: np.ndarray):
    re = (data & np.uint64(0xFFFF)).astype(np.int64)
    im = ((data >> np.uint64(16)) & np.uint64(0xFFFF)).astype(np.int64)
    re = np.where(re >= 32768, re - 65536, re)
    im = np.where(im >= 32768, im - 65536, im)
    z = (re + 1j * im) / 2.0 ** OUT_FRAC_BITS
    csi = ((data >> np.uint64(32)) & np.uint64(0xFF)).astype(np.int64)
    scattered = ((data >> np.uint64(53)) & np.uint64(1)).astype(bool)
    continual = ((data >> np.uint64(54)) & np.uint64(1)).astype(bool)
    tps_flag = ((data >> np.uint64(55)) & np.uint64(1)).astype(bool)
    tag_valid = bool((int(data[0]) >> 57) & 1)
    return z, csi, scattered, continual, tps_flag, tag_valid


def mer_db(z, a, mask):
    error = np.sum(np.abs(z[mask] - a[mask]) ** 2)
    return float(10 * np.log10(np.sum(np.abs(a[mask]) ** 2) / max(error, 1e-30)))


def identify(z, ref):
    """Index of the transmitted symbol whose data best matches z, or -1."""
    carriers, masks = ref["carriers"], ref["data_mask"]
    scores = np.empty(carriers.shape[0])
    for j in range(carriers.shape[0]):
        a, m = carriers[j][masks[j]], z[masks[j]]
        scores[j] = abs(np.vdot(a, m)) / np.sqrt(np.sum(abs(a) ** 2) * np.sum(abs(m) ** 2) + 1e-30)
    order = np.argsort(scores)[::-1]
    best = order[0]
    runner = scores[order[1]] if scores.size > 1 else 0.0
    if scores[best] < MATCH_MIN or scores[best] - runner < MATCH_GAP:
        return -1, float(scores[best])
    return int(best), float(scores[best])


def read_status(path):
    entries = []
    if os.path.exists(path):
        with open(path) as f:
            for line in f:
                parts = line.split()
                if parts:
                    entries.append(parts)
    return entries


def step_region(position, config):
    """Symbols whose time interpolation straddles a timing step of the channel."""
    first = config["delay_step_symbol"] - 3
    last = config["delay_step_symbol"] + 3
    return first <= (position - config.get("first_symbol", 0)) % SYMBOL_COUNT_MODULO <= last


def measure_lock(status, ref, config, out):
    """Acquisition and TPS lock times from the polled STATUS register, in symbols."""
    symbol_clocks = float(ref["symbol_clocks"])
    run = [int(e[1]) for e in status if e[0] == "run"]
    polls = [(int(e[1]), int(e[2], 16)) for e in status if e[0] == "status"]
    if not run or not polls:
        if config.get("acquisition_symbols") or config.get("tps_lock_symbols"):
            out.fail("no STATUS polls recorded, lock times not measured")
        return
    start = run[-1]
    acquired = [c for c, v in polls if c > start and (v >> 4) & 1]
    locked = [c for c, v in polls if c > start and (v >> 7) & 1]
    if acquired:
        out.figures["acquisition_symbols"] = round((acquired[0] - start) / symbol_clocks, 1)
    if acquired and locked:
        out.figures["tps_lock_after_acquisition"] = round((locked[0] - acquired[0]) / symbol_clocks,
                                                          1)
    limit = config.get("acquisition_symbols")
    if limit and (not acquired or (acquired[0] - start) / symbol_clocks > limit):
        out.fail(f"acquisition not complete within {limit} symbols of the run start")
    limit = config.get("tps_lock_symbols")
    if limit and (not acquired or not locked or (locked[0] - acquired[0]) / symbol_clocks > limit):
        out.fail(f"TPS not locked within {limit} symbols of acquisition complete")


def check_run(outdir: str, config: dict) -> Outcome:
    out = Outcome()
    ref = dict(np.load(os.path.join(outdir, "reference.npz")))
    beats_path = os.path.join(outdir, "beats.bin")
    if not os.path.exists(beats_path):
        out.fail("no beats file from the harness")
        return out
    symbols = read_beats(beats_path)
    n_car = ref["carriers"].shape[1]
    complete = [s for s in symbols if not s.truncated and s.data.size == n_car]
    truncated = [s for s in symbols if s.truncated]
    out.figures["symbols"] = len(symbols)
    out.figures["truncated"] = len(truncated)
    if config["expect_truncation"] and not truncated:
        out.fail("sustained backpressure gave no truncated symbol")

    positions = ref["positions"]
    count_offset = {}
    seen_in_segment = {}
    design_err, design_pow, ref_err, ref_pow = 0.0, 0.0, 0.0, 0.0
    compared = []
    # name each symbol by its data; the count then names symbols whose data is too poor, which
    # is expected only where the channel's timing step spoils the estimates
    decoded = [decode(s.data) for s in complete]
    named = [identify(d[0], ref) for d in decoded]
    for s, (j, _) in zip(complete, named):
        if j >= 0:
            offset = ((s.user >> 9) - int(positions[j])) % SYMBOL_COUNT_MODULO
            count_offset.setdefault(s.segment, offset)
    for s, d, (j, score) in zip(complete, decoded, named):
        z, csi, scattered, continual, tps_flag, tag_valid = d
        if j < 0:
            if s.segment in count_offset:
                position = ((s.user >> 9) - count_offset[s.segment]) % SYMBOL_COUNT_MODULO
                matches = np.flatnonzero(positions == position)
                if matches.size:
                    j = int(matches[0])
            if j < 0 or not (config["delay_step"] and step_region(int(positions[j]), config)):
                out.fail(f"symbol at clock {s.cycle} matches no transmitted symbol "
                         f"(best {score:.2f})")
                continue
        position = int(positions[j])
        if not np.array_equal(scattered, ref["scattered"][j]):
            out.fail(f"symbol {j}: scattered flags differ from the transmitted pilots")
        if not np.array_equal(continual, ref["continual"]):
            out.fail(f"symbol {j}: continual flags differ")
        if not np.array_equal(tps_flag, ref["tps_carrier"]):
            out.fail(f"symbol {j}: TPS flags differ")
        if tag_valid:
            sym_in_frame, frame = s.user & 0x7F, (s.user >> 7) & 3
            sent_frame, sent_symbol = divmod(position, SYMBOLS_PER_FRAME)
            if sym_in_frame != sent_symbol or frame != sent_frame:
                out.fail(f"symbol {j}: tag frame {frame} symbol {sym_in_frame}, transmitted "
                         f"frame {position // SYMBOLS_PER_FRAME} symbol "
                         f"{position % SYMBOLS_PER_FRAME}")
        count = (s.user >> 9) & 0x1FF
        offset = (count - position) % SYMBOL_COUNT_MODULO
        if count_offset.setdefault(s.segment, offset) != offset:
            out.fail(f"symbol {j}: count {count} breaks the count-to-symbol relation of its run")
        index = seen_in_segment.setdefault(s.segment, 0)
        seen_in_segment[s.segment] = index + 1
        mer = mer_db(z, ref["carriers"][j], ref["data_mask"][j])
        ref_mer = float(ref["ref_mer"][j])
        compared.append((j, mer, ref_mer, index))
        if index < config["settle_symbols"] or np.isnan(ref_mer):
            continue
        if config["delay_step"] and step_region(position, config):
            out.figures.setdefault("step_region", []).append((j, round(mer, 2), round(ref_mer, 2)))
            continue
        mask = ref["data_mask"][j]
        a = ref["carriers"][j][mask]
        design_err += np.sum(np.abs(z[mask] - a) ** 2)
        ref_err += np.sum(np.abs(ref["ref_eq"][j][mask] - a) ** 2)
        design_pow += np.sum(np.abs(a) ** 2)
        ref_pow += np.sum(np.abs(a) ** 2)
        # CSI is |H|^2 on a scale set by CSI_SCALE and the carrier format, so one scale factor
        # per symbol is fitted and the shape is compared where the 8-bit field has resolution
        csi_ref = ref["ref_csi"][j]
        usable = (csi >= 4) & (csi <= 250)
        out.figures.setdefault("csi_usable", []).append(round(float(usable.mean()), 2))
        if usable.mean() >= 0.5:
            corr = np.corrcoef(csi[usable], csi_ref[usable])[0, 1]
            out.figures.setdefault("csi_correlation", []).append(round(float(corr), 3))

    used = [c for c in compared if c[3] >= config["settle_symbols"] and not np.isnan(c[2])
            and not (config["delay_step"] and step_region(int(positions[c[0]]), config))]
    out.figures["per_symbol"] = [(c[0], round(c[1], 2), None if np.isnan(c[2]) else round(c[2], 2))
                                 for c in compared]
    if not used and config["min_compared"] == 0:
        out.notes.append("no settled complete symbol to compare, none required")
    elif len(used) < config["min_compared"]:
        out.fail(f"only {len(used)} symbols compared with the reference, "
                 f"{config['min_compared']} needed")
    else:
        design = 10 * np.log10(design_pow / max(design_err, 1e-30))
        reference = 10 * np.log10(ref_pow / max(ref_err, 1e-30))
        out.figures["mer_db"] = round(float(design), 2)
        out.figures["reference_mer_db"] = round(float(reference), 2)
        if design < reference - config["mer_margin_db"]:
            out.fail(f"MER {design:.2f} dB against reference {reference:.2f} dB over "
                     f"{len(used)} symbols, more than {config['mer_margin_db']} dB below")
    usable = out.figures.pop("csi_usable", [])
    if usable:
        out.figures["csi_in_range"] = round(float(np.mean(usable)), 2)
        if np.mean(usable) < 0.5:
            out.fail(f"CSI between 4 and 250 on only {100 * np.mean(usable):.0f}% of carriers")
    correlations = out.figures.pop("csi_correlation", [])
    if correlations:
        out.figures["csi_correlation_min"] = min(correlations)
        if min(correlations) < 0.95:
            out.fail(f"CSI correlates with the reference |H|^2 at only {min(correlations)}")

    status = read_status(os.path.join(outdir, "status.txt"))
    measure_lock(status, ref, config, out)
    moves = [int(e[2]) for e in status if e[0] == "window_move_count"]
    if moves:
        out.figures["window_moves"] = max(moves)
    if config["delay_step"] and not (moves and max(moves) > 0):
        out.fail("timing step of the channel gave no window move")
    words = {e[0]: int(e[2], 16) for e in status if e[0].startswith("tps_word")}
    if len(words) == 3:
        value = words["tps_word0"] | (words["tps_word1"] << 32) | ((words["tps_word2"] & 0xF) << 64)
        # s0 carries nothing, so it is left out; the register text does not fix the bit order,
        # so s67 in bit 0 and s0 in bit 0 are both accepted and the one seen is reported
        sent = [w.copy() for w in ref["tps_words"]]
        msb_first = [tps.word_value(w) & ((1 << 67) - 1) for w in sent]
        lsb_first = [tps.word_value(w[::-1]) >> 1 for w in sent]
        if value & ((1 << 67) - 1) in msb_first:
            out.figures["tps_word_order"] = "s0 in bit 67"
        elif value >> 1 in lsb_first:
            out.figures["tps_word_order"] = "s0 in bit 0"
        else:
            out.fail(f"TPS word {value:017x} is none of the transmitted words")
        out.figures["tps_word"] = f"{value:017x}"
    return out
