"""Checks of a top-level run against the reference: symbol identity, flags, tags, MER, TPS word."""

import os
from dataclasses import dataclass, field

import numpy as np

from . import beat, channel, check_search, check_tracking, mer as mer_pool
from .params import (ADC_RATE_HZ, CLOCK_HZ, CLOCKS_PER_ADC_SAMPLE, GUARD_CODE, MODE_CODE,
                     OUT_FRAC_BITS, SYMBOL_COUNT_MODULO, SYMBOLS_PER_FRAME, Geometry)

# The harness checks every beat for protocol, order, framing and map flags. Here each received
# symbol is matched to the transmitted symbol it carries by correlation over its data carriers.
MATCH_MIN = 0.5  # normalized correlation needed to name the transmitted symbol
MATCH_GAP = 0.2  # and its lead over the runner-up
FT_MARGIN_RESET = 8  # FT_MARGIN after reset, samples; the harness keeps it
EVENT_WAKE = 0
EVENT_WARM_FAIL = 10
# event bits of IRQ_STATUS and the COUNTER registers
EVENTS = ("WAKE", "DRAIN_TIMEOUT", "SLEEP_DISCARD", "TPS_CHANGE", "TPS_SYNDROME", "TPS_LOCK",
          "FIFO_TRUNCATE", "FFT_OVERRUN", "WINDOW_MOVE", "MOVE_CLAMP", "WARM_FAIL", "LOCK_LOSS",
          "SEARCH_FAIL", "ACQ_FAIL", "ACQ_DONE", "ADC_DROP")
# output symbols that may still carry blanked input after a blank span ends
BLANK_TAIL_SYMBOLS = 6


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
    mer_pools: dict = field(default_factory=dict)  # symbols of the MER comparisons, by clock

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
        flags = int(word >> np.uint64(beat.RECORD_FLAGS_LOW))
        user = int(word & np.uint64(beat.RECORD_USER_MASK))
        if flags & beat.SEGMENT_FLAG:
            segment += 1
            current = []
            continue
        if not current:
            start_cycle = int(cycle)
        current.append(int(data))
        if flags & beat.LAST_FLAG:
            array = np.array(current, dtype=np.uint64)
            truncated = bool(beat.data_field(current[-1], "truncated"))
            symbols.append(Received(segment, start_cycle, array, user, truncated))
            current = []
    return symbols


def decode(data: np.ndarray):
    re = beat.data_field(data, "re", signed=True)
    im = beat.data_field(data, "im", signed=True)
    z = (re + 1j * im) / 2.0 ** OUT_FRAC_BITS
    csi = beat.data_field(data, "csi")
    scattered = beat.data_field(data, "scattered").astype(bool)
    continual = beat.data_field(data, "continual").astype(bool)
    tps_flag = beat.data_field(data, "tps").astype(bool)
    tag_valid = bool(beat.data_field(data[0], "tag_valid"))
    return z, csi, scattered, continual, tps_flag, tag_valid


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


def acq_result_fields(value):
    """Mode and guard names and the quality of an ACQ_RESULT word (Registers, Status)."""
    modes = {code: name for name, code in MODE_CODE.items()}
    guards = {code: name for name, code in GUARD_CODE.items()}
    mode, guard = value & 0x3, (value >> 4) & 0x3
    return modes.get(mode, f"code {mode}"), guards[guard], value >> 16


def check_acq_result(status, ref, config, out):
    """With acq_result_check: the first ACQ_RESULT read after the first STATUS read with ACQ_DONE
    names the transmitted mode and guard. The STATUS reads before it bracket the ACQ_DONE time,
    and the IRQ_STATUS bits and ACQ_DONE rises read over the run are reported."""
    if not config.get("acq_result_check"):
        return
    symbol_clocks = float(ref["symbol_clocks"])
    run = [int(e[1]) for e in status if e[0] == "run"]
    if not run:
        out.fail("acquisition result: no run start recorded, ACQ_RESULT not checked")
        return
    start = run[-1]
    polls = [(int(e[1]), int(e[2], 16)) for e in status if e[0] == "status" and int(e[1]) > start]
    done = next((c for c, v in polls if (v >> 4) & 1), None)
    if done is None:
        out.fail("acquisition result: no STATUS read showed ACQ_DONE, ACQ_RESULT not checked")
        return
    clear = [c for c, v in polls if c < done]
    # a run cut short by the watchdog reads no counters at the end, so the reads show its events
    flags = [int(e[2], 16) for e in status if e[0] == "irq_status" and int(e[1]) > start]
    seen = np.bitwise_or.reduce(flags) if flags else 0
    out.figures["irq_status_seen"] = [name for bit, name in enumerate(EVENTS) if (seen >> bit) & 1]
    bits = [(v >> 4) & 1 for _, v in polls]
    out.figures["acq_done_rises"] = sum(1 for a, b in zip([0] + bits, bits) if b and not a)
    out.figures["acq_done_read_symbols"] = [
        round((clear[-1] - start) / symbol_clocks, 3) if clear else None,
        round((done - start) / symbol_clocks, 3)]
    reads = [(int(e[1]), int(e[2], 16)) for e in status if e[0] == "acq_result"
             and int(e[1]) > done]
    if not reads:
        out.fail("acquisition result: ACQ_RESULT not read after ACQ_DONE")
        return
    mode, guard, quality = acq_result_fields(reads[0][1])
    out.figures["acq_result"] = {"mode": mode, "guard": guard, "quality": quality}
    later = []
    for _, value in reads[1:]:
        fields = acq_result_fields(value)[:2]
        if fields != (later[-1] if later else (mode, guard)):
            later.append(fields)
    if later:
        out.figures["acq_result_later"] = later
    if (mode, guard) != (config["mode"], config["guard"]):
        out.fail(f"acquisition result: ACQ_RESULT {reads[0][1]:08x} reads {mode} at GI {guard}, "
                 f"transmitted {config['mode']} at GI {config['guard']}")


def check_after_wake(symbols, used, ref, config, status, out):
    """A sleep run: equalized symbols after the wake, with their own MER against the reference."""
    wake = [int(e[1]) for e in status if e[0] == "sleep_request"]
    track = [int(e[1]) for e in status if e[0] == "track_read"]
    if config.get("sleep_track_delay"):
        if not track or not wake:
            out.fail("no STATUS read of RX_STATE TRACK before the sleep request")
        else:
            out.figures["request_after_track_symbols"] = round(
                (wake[0] - track[0]) / float(ref["symbol_clocks"]), 3)
    last = max((s.segment for s in symbols), default=0)
    if last == 0:
        out.fail("no stream segment after the wake")
        return
    after = [c for c in used if c[4] == last]
    out.figures["compared_after_wake"] = len(after)
    first = [s.cycle for s in symbols if s.segment == last]
    if first and wake:
        symbol_clocks = float(ref["symbol_clocks"])
        out.figures["wake_to_valid_symbols"] = [
            round((first[0] - wake[0]) / symbol_clocks - config["sleep_wake_symbols"], 2)]
    # WARM_START is clear in the older requests, so the wake is cold and no warm check can fail;
    # with WARM_START set a fallback is one of the outcomes the specification allows
    counts = {int(e[2]): int(e[3]) for e in status if e[0] == "end_counter"}
    warm = config.get("sleep_warm")
    if EVENT_WARM_FAIL not in counts:
        out.fail("WARM_FAIL counter not read at the end")
    else:
        out.figures["warm_fail_per_wake"] = [counts[EVENT_WARM_FAIL]]
        if counts[EVENT_WARM_FAIL] > (1 if warm else 0):
            out.fail(f"WARM_FAIL counted {counts[EVENT_WARM_FAIL]} after one "
                     f"{'wake' if warm else 'cold wake'}")
    flagged = [int(e[1]) for e in status if e[0] == "irq_status"
               and (int(e[2], 16) >> EVENT_WARM_FAIL) & 1]
    if flagged and not warm:
        out.fail(f"IRQ_STATUS.WARM_FAIL set at {flagged[0]} after a cold wake")
    # the host's wake request after the wake time finds the receiver awake, so the one WAKE of
    # the timer stays the only one
    if config.get("sleep_wake_request"):
        if not any(e[0] == "wake_request" for e in status):
            out.fail("the wake request after the wake time was not written")
        if counts.get(EVENT_WAKE) != 1:
            out.fail(f"WAKE counted {counts.get(EVENT_WAKE)} at the end, expected 1")
    if len(after) < config["min_compared_after_wake"]:
        out.fail(f"only {len(after)} symbols compared after the wake, "
                 f"{config['min_compared_after_wake']} needed")
        return
    design, reference = mer_pool.pooled(c[5] for c in after)
    mer_pool.record(out, "mer_after_wake", (c[5] for c in after))
    out.figures["mer_after_wake_db"] = round(float(design), 2)
    out.figures["reference_mer_after_wake_db"] = round(float(reference), 2)
    if config.get("mer_check", 1) and design < reference - config["mer_margin_db"]:
        out.fail(f"MER after the wake: {design:.2f} dB against reference {reference:.2f} dB, more "
                 f"than {config['mer_margin_db']} dB below")


def split_at_blanks(complete, ref, out):
    """Symbols output while a blank span or its echo in the pipeline passes are not judged."""
    tail = BLANK_TAIL_SYMBOLS * float(ref["symbol_clocks"])
    kept = [s for s in complete
            if not any(first <= s.cycle < last + tail for first, last in ref["blank_clocks"])]
    out.figures["symbols_in_blanks"] = len(complete) - len(kept)
    return kept


def check_events(status, config, out):
    """Event counters read at the end of the run and the IRQ_STATUS bits read before it is
    cleared, against the counts the test expects (name: [least, most])."""
    expect = config.get("expect_events")
    if not expect:
        return
    counts = {int(e[2]): int(e[3]) for e in status if e[0] == "end_counter"}
    if len(counts) < len(EVENTS):
        out.fail(f"events: {len(counts)} of {len(EVENTS)} counters read at the end")
        return
    sticky = 0
    for e in status:
        if e[0] == "irq_status":
            sticky |= int(e[2], 16)
    seen = {}
    for name, (least, most) in expect.items():
        bit = EVENTS.index(name)
        seen[name] = counts[bit]
        if not least <= counts[bit] <= most:
            out.fail(f"events: {name} counted {counts[bit]}, expected {least} to {most}")
        if least and not (sticky >> bit) & 1:
            out.fail(f"events: IRQ_STATUS.{name} never read set")
        if not most and (sticky >> bit) & 1:
            out.fail(f"events: IRQ_STATUS.{name} read set")
    out.figures["events"] = seen


def check_acq_timeouts(status, config, out):
    """With no signal every attempt times out after ACQ_TIMEOUT periods of 5N/4 samples, N the
    build's largest mode, and acquisition restarts at once."""
    periods = config.get("acq_timeout", -1)
    if config["reference"] or periods <= 0:
        return
    run = [int(e[1]) for e in status if e[0] == "run"]
    reads = {int(e[2]): (int(e[1]), int(e[3])) for e in status if e[0] == "end_counter"}
    bit = EVENTS.index("ACQ_FAIL")
    if not run or bit not in reads:
        out.fail("events: no run start or ACQ_FAIL read, timeouts not counted")
        return
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    samples = periods * 5 * 2 ** config["max_fft_log2"] // 4
    elapsed = reads[bit][0] - run[-1]
    due = int(elapsed * g.elementary_rate / CLOCK_HZ // samples)
    seen = reads[bit][1]
    out.figures["acq_timeouts"] = {"counted": seen, "due": due}
    # the front end's latency delays the first attempt by far less than one period
    if seen not in (due - 1, due):
        out.fail(f"events: {seen} acquisition timeouts, {due} or {due - 1} due in {elapsed} "
                 "clocks")


def check_run(outdir: str, config: dict) -> Outcome:
    out = Outcome()
    ref = dict(np.load(os.path.join(outdir, "reference.npz")))
    beats_path = os.path.join(outdir, "beats.bin")
    if not os.path.exists(beats_path):
        out.fail("no beats file from the harness")
        return out
    symbols = read_beats(beats_path)
    n_car = ref["carriers"].shape[1]
    check_tracking.report_invalid_and_dropped(symbols, out)
    complete = [s for s in symbols if not s.truncated and s.data.size == n_car
                and not check_tracking.all_invalid(s.data)]
    if "blank_clocks" in ref:
        complete = split_at_blanks(complete, ref, out)
    truncated = [s for s in symbols if s.truncated]
    out.figures["symbols"] = len(symbols)
    out.figures["truncated"] = len(truncated)
    if config["expect_truncation"] and not truncated:
        out.fail("sustained backpressure gave no truncated symbol")

    positions = ref["positions"]
    count_offset = {}
    seen_in_segment = {}
    compared, decisions = [], {}
    # name each symbol by its data; the count then names symbols whose data is too poor, which
    # is expected only where the channel's timing step spoils the estimates
    decoded = [decode(s.data) for s in complete]
    named = [identify(d[0], ref) for d in decoded]
    for s, (j, _) in zip(complete, named):
        if j >= 0:
            count = beat.user_field(s.user, "count")
            count_offset.setdefault(s.segment, (count - int(positions[j])) % SYMBOL_COUNT_MODULO)
    for s, d, (j, score) in zip(complete, decoded, named):
        z, csi, scattered, continual, tps_flag, tag_valid = d
        count = beat.user_field(s.user, "count")
        if j < 0:
            if s.segment in count_offset:
                position = (count - count_offset[s.segment]) % SYMBOL_COUNT_MODULO
                matches = np.flatnonzero(positions == position)
                if matches.size:
                    j = int(matches[0])
            # with symbol_check the symbol its count names is judged by its hard decisions
            tolerated = j >= 0 and (config.get("symbol_check") or (
                config["delay_step"] and step_region(int(positions[j]), config)))
            if not tolerated:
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
            sym_in_frame = beat.user_field(s.user, "sym_in_frame")
            frame = beat.user_field(s.user, "frame")
            sent_frame, sent_symbol = divmod(position, SYMBOLS_PER_FRAME)
            if sym_in_frame != sent_symbol or frame != sent_frame:
                out.fail(f"symbol {j}: tag frame {frame} symbol {sym_in_frame}, transmitted "
                         f"frame {position // SYMBOLS_PER_FRAME} symbol "
                         f"{position % SYMBOLS_PER_FRAME}")
        offset = (count - position) % SYMBOL_COUNT_MODULO
        if count_offset.setdefault(s.segment, offset) != offset:
            out.fail(f"symbol {j}: count {count} breaks the count-to-symbol relation of its run")
        index = seen_in_segment.setdefault(s.segment, 0)
        seen_in_segment[s.segment] = index + 1
        pool = mer_pool.symbol_pool(z, ref["ref_eq"][j], ref["carriers"][j], ref["data_mask"][j],
                                    j, s.cycle)
        mer = pool.design_db
        ref_mer = float("nan") if np.isnan(ref["ref_mer"][j]) else pool.model_db
        compared.append((j, mer, ref_mer, index, s.segment, pool))
        decisions[j] = check_tracking.symbol_errors(z, ref, j, config, pool.usable)
        if index < config["settle_symbols"] or np.isnan(ref_mer):
            continue
        if config["delay_step"] and step_region(position, config):
            out.figures.setdefault("step_region", []).append((j, round(mer, 2), round(ref_mer, 2)))
            continue
        # CSI is |H|^2 on a scale set by CSI_SCALE and the carrier format, so one scale factor
        # per symbol is fitted and the shape is compared where the 8-bit field has resolution
        csi_ref = ref["ref_csi"][j]
        usable = (csi >= 4) & (csi <= 250)
        out.figures.setdefault("csi_usable", []).append(round(float(usable.mean()), 2))
        # a flat channel gives a CSI with no shape beyond the field's rounding, so such a run
        # turns the shape comparison off and keeps the range check
        if usable.mean() >= 0.5 and config.get("csi_shape_check", 1):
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
        design, reference = mer_pool.pooled(c[5] for c in used)
        mer_pool.record(out, "mer", (c[5] for c in used))
        out.figures["mer_db"] = round(float(design), 2)
        out.figures["reference_mer_db"] = round(float(reference), 2)
        # the 0.5 dB target is set at 25 dB SNR, so runs at other SNR only report the figure
        if config.get("mer_check", 1) and design < reference - config["mer_margin_db"]:
            out.fail(f"MER: {design:.2f} dB against reference {reference:.2f} dB over "
                     f"{len(used)} symbols, more than {config['mer_margin_db']} dB below")
    if config.get("sleep_after_symbols") or config.get("sleep_track_delay"):
        status = read_status(os.path.join(outdir, "status.txt"))
        check_after_wake(symbols, used, ref, config, status, out)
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
    check_acq_result(status, ref, config, out)
    moves = [int(e[2]) for e in status if e[0] == "window_move_count"]
    if moves:
        out.figures["window_moves"] = max(moves)
    if config["delay_step"]:
        check_step_followed(status, ref, config, out)
    check_tps_words(status, ref, config, out)
    check_adc_drop(status, config, out)
    early = [int(e[1]) for e in status if e[0] == "adc_early"]
    if config.get("adc_early_at") and early:
        after = sum(1 for s in complete if s.cycle > early[0])
        out.figures["symbols_after_early_valid"] = after
        if after < 3:
            out.fail(f"only {after} complete symbols after the early ADC valid, 3 needed")
    check_rate(status, config, out)
    check_acquisition_position(status, ref, config, out)
    if config["profile"] == "ECHO" and config.get("isi_check"):
        check_isi_free(status, config, out)
    irq = [int(e[2]) for e in status if e[0] == "irq_checks"]
    out.figures["irq_checks"] = irq[-1] if irq else 0
    check_tracking.check_tracking(status, ref, config, compared, decisions, out)
    check_search.check_search(status, ref, config, out)
    check_events(status, config, out)
    check_acq_timeouts(status, config, out)
    check_cut(status, config, out)
    return out


def check_cut(status, config, out):
    """A cut of the stream by a CTRL write: the harness judges the beats, irq and the counter
    clock by clock; here the records must show that the cut ran to its end."""
    if not config.get("cut"):
        return
    cut = [e for e in status if e[0] == "cut"]
    closing = [int(e[1]) for e in status if e[0] == "cut_closing"]
    counter = [e for e in status if e[0] == "cut_counter"]
    set_reads = [int(e[1]) for e in status if e[0] == "cut_irq_status" and int(e[2], 16) >> 6 & 1]
    if not cut:
        out.fail("cut: the CTRL write was never made")
        return
    at = int(cut[0][1])
    out.figures["cut"] = {"clock": at, "carrier": int(cut[0][3]),
                          "closing_after": closing[0] - at if closing else None,
                          "irq_status_set_after": set_reads[0] - at if set_reads else None,
                          "counter": int(counter[0][2]) if counter else None}
    if len(closing) != 1:
        out.fail(f"cut: {len(closing)} closing beats, expected 1")
    if not counter:
        out.fail("cut: FIFO_TRUNCATE counter not read after the cut")
    elif int(counter[0][2]) != 1:
        out.fail(f"cut: FIFO_TRUNCATE counted {counter[0][2]}, expected 1 for one closing beat")


def tps_word_reads(status):
    """TPS_WORD0..2 triples as (cycle, 68-bit value), in read order."""
    reads, parts = [], {}
    for e in status:
        if e[0] in ("tps_word0", "tps_word1", "tps_word2"):
            parts[e[0]] = int(e[2], 16)
            if e[0] == "tps_word0":
                parts = {"tps_word0": int(e[2], 16), "cycle": int(e[1])}
            elif e[0] == "tps_word2" and len(parts) == 4:
                value = (parts["tps_word0"] | (parts["tps_word1"] << 32)
                         | ((parts["tps_word2"] & 0xF) << 64))
                reads.append((parts["cycle"], value))
                parts = {}
    return reads


def check_tps_words(status, ref, config, out):
    """Every word read is bit-exact: bit i of the 68-bit word is s_i (doc/tps.rst), s0 reads 0.

    The word read must be the transmitted word of the frame its own frame number names, so the
    cell identifier byte is the high byte in frames 0 and 2 and the low byte in frames 1 and 3."""
    reads = tps_word_reads(status)
    locked = any(e[0] == "status" and (int(e[2], 16) >> 7) & 1 for e in status)
    if locked and not reads:
        out.fail("TPS locked but no TPS word was read")
    if not reads:
        return
    sent = {f: sum(int(b) << i for i, b in enumerate(ref["tps_words"][f])) for f in range(4)}
    # after a guard change a read holds the resumed word of the old guard or a word of the new
    changed = {}
    if "tps_words_after" in ref:
        changed = {f: sum(int(b) << i for i, b in enumerate(ref["tps_words_after"][f]))
                   for f in range(4)}
        change_clock = int(ref["tps_change_clock"])
    frames, cell_bytes, bad, new_words = [], {}, 0, 0
    for cycle, value in reads:
        bits = [(value >> i) & 1 for i in range(68)]
        frame = (bits[23] << 1) | bits[24]
        cell = sum(bits[40 + i] << (7 - i) for i in range(8))
        cell_bytes.setdefault(frame, cell)
        if changed and cycle > change_clock and value == changed[frame]:
            new_words += 1
            if not frames or frames[-1] != frame:
                frames.append(frame)
        elif value != sent[frame]:
            bad += 1
            if bad <= 3:
                differ = [i for i in range(68) if ((value ^ sent[frame]) >> i) & 1]
                out.fail(f"TPS word {value:017x} at clock {cycle} differs from the transmitted "
                         f"word of frame {frame} ({sent[frame]:017x}) in s{differ[:8]}")
        elif not frames or frames[-1] != frame:
            frames.append(frame)
    out.figures["tps_words_read"] = len(reads)
    if changed:
        out.figures["tps_words_after_change"] = new_words
        if not new_words:
            out.fail("no TPS word of the changed transmission read after the change")
    out.figures["tps_frames_seen"] = frames
    out.figures["tps_cell_bytes"] = {f: f"{c:02x}" for f, c in sorted(cell_bytes.items())}
    need = config.get("tps_frames_min", 0)
    if len(set(frames)) < need:
        out.fail(f"TPS words of {len(set(frames))} frames read, {need} needed")


def check_adc_drop(status, config, out):
    """One early ADC valid: ADC_DROP reads 0 before it and exactly 1 after it."""
    counts = [(int(e[1]), int(e[2])) for e in status if e[0] == "adc_drop_count"]
    early = [int(e[1]) for e in status if e[0] == "adc_early"]
    if not config.get("adc_early_at"):
        if counts and max(c for _, c in counts):
            out.fail(f"ADC_DROP counted {max(c for _, c in counts)} with no early ADC valid")
        return
    if not early:
        out.fail("the early ADC valid was never injected")
        return
    before = [c for t, c in counts if t < early[0]]
    after = [c for t, c in counts if t > early[0] + 16]
    out.figures["adc_drop_count"] = after[-1] if after else None
    if not before or not after:
        out.fail("ADC_DROP not read both before and after the early valid")
    elif max(before) != 0 or min(after) != 1 or max(after) != 1:
        out.fail(f"ADC_DROP read {sorted(set(before))} before and {sorted(set(after))} after "
                 "one early ADC valid, expected 0 and 1")


def check_rate(status, config, out):
    """The sampling loop's RATE_CORR settles at the channel's clock offset."""
    if not config.get("rate_check"):
        return
    reads = [int(e[2], 16) for e in status if e[0] == "rate_corr"]
    reads = [r - (1 << 32) if r >> 31 else r for r in reads]
    tail = reads[-config.get("rate_tail", 8):]
    if not tail:
        out.fail("RATE_CORR never read")
        return
    per_ppm = 1e-6 * (14.0 / config["bandwidth"]) * 2 ** 30
    measured = [r / per_ppm for r in tail]
    out.figures["rate_corr_ppm"] = [round(min(measured), 1), round(max(measured), 1)]
    tolerance = config.get("rate_tolerance_ppm", 5.0)
    if max(abs(m - config["ppm"]) for m in measured) > tolerance:
        out.fail(f"RATE_CORR reads {out.figures['rate_corr_ppm']} ppm at the end, channel "
                 f"{config['ppm']} ppm, tolerance {tolerance}")


def tx_position_at(cycle, ref, config):
    """Frame position l of the transmitted symbol at the tuner input at a clock."""
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    adc = cycle / CLOCKS_PER_ADC_SAMPLE
    t = float(ref["start"]) + adc / (1.0 + config["ppm"] * 1e-6) * g.elementary_rate / ADC_RATE_HZ
    index = int(t // g.symbol_length)
    positions = ref["positions"]
    return int(positions[min(index, positions.size - 1)]) % SYMBOLS_PER_FRAME


def check_acquisition_position(status, ref, config, out):
    """The corner the stimulus aims at: acquisition completes in the symbol carrying s_l."""
    want = config.get("acq_at_symbol")
    if want is None:
        return
    run = [int(e[1]) for e in status if e[0] == "run"]
    polls = [(int(e[1]), int(e[2], 16)) for e in status if e[0] == "status"]
    acquired = [c for c, v in polls if run and c > run[-1] and (v >> 4) & 1]
    if not acquired:
        out.fail("acquisition never completed, the TPS start corner was not reached")
        return
    l = tx_position_at(acquired[0], ref, config)
    out.figures["acquired_in_symbol"] = l
    if l not in want:
        out.fail(f"acquisition completed in transmitted symbol s{l}, the test needs {want}")


def expected_first_path(config, position):
    """FIRST_PATH the CIR rule of doc/fine_timing.rst gives for the test's channel with the
    first path position samples after the window start (no noise)."""
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    chan = channel.ChannelConfig(profile="ECHO", echo_delay=config["echo_delay"],
                                 echo_gain=config["echo_gain"], seed=config["seed"] + 5)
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


def check_isi_free(status, config, out):
    """Echo near the guard: every FIRST_PATH read maps, through the model's CIR for this channel,
    to the window position it implies. Once a read puts both paths in [0, Ng] of the window, no
    later read may put them outside, and that must happen within isi_settle_symbols of the run."""
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    reads = [(int(e[1]), int(e[2], 16)) for e in status if e[0] == "fine_timing_status"]
    run = [int(e[1]) for e in status if e[0] == "run"]
    start = run[-1] if run else 0
    reads = [(c, v) for c, v in reads if c > start]
    # the register reads 0 until the first scan
    scanned = next((n for n, (_, v) in enumerate(reads) if v), len(reads))
    first = [(c, (v & 0xFFFF) - (1 << 16) if v & 0x8000 else v & 0xFFFF)
             for c, v in reads[scanned:]]
    if not first:
        out.fail("no FINE_TIMING_STATUS read with a scan result")
        return
    positions = np.arange(-24.0, g.guard_length + 8.0, 0.125)
    table = np.array([expected_first_path(config, p) for p in positions])
    free_high = g.guard_length - config["echo_delay"]
    spans, inside_since, leaves = {}, None, []
    for cycle, f in first:
        if f not in spans:
            match = positions[np.abs(table - f) <= 1]
            spans[f] = (float(match.min()), float(match.max())) if match.size else None
        span = spans[f]
        inside = span is not None and 0 <= 0.5 * (span[0] + span[1]) <= free_high
        if inside and inside_since is None:
            inside_since = cycle
        elif not inside and inside_since is not None:
            leaves.append((cycle, f, span))
    out.figures["first_path_samples"] = spans
    limit = start + config.get("isi_settle_symbols", 14) * g.clocks_per_symbol
    if inside_since is None or inside_since > limit:
        out.fail(f"the window was not in the ISI-free region within "
                 f"{config.get('isi_settle_symbols', 14)} symbols of the run")
    else:
        out.figures["isi_free_from_symbol"] = round((inside_since - start) / g.clocks_per_symbol, 1)
    for cycle, f, span in leaves[:3]:
        out.fail(f"at clock {cycle} FIRST_PATH {f} puts the first path at {span} samples into the "
                 f"window, outside the ISI-free 0 to {free_high}")


def check_step_followed(status, ref, config, out):
    """A timing step of the channel: WIN_POS ends within two samples of its value before the step
    plus the step, so the window followed it by moves taken after it."""
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    tx_time = config["delay_step_symbol"] * g.symbol_length - float(ref["start"])
    step_clock = (tx_time * (1.0 + config["ppm"] * 1e-6) * ADC_RATE_HZ / g.elementary_rate
                  * CLOCKS_PER_ADC_SAMPLE)
    run = [int(e[1]) for e in status if e[0] == "run"]
    positions = [(int(e[1]), int(e[2], 16) & 0xFFFF) for e in status if e[0] == "window"
                 and (not run or int(e[1]) > run[-1])]
    before = [p for c, p in positions if c < step_clock]
    after = [p for c, p in positions if c > step_clock]
    if not before or not after:
        out.fail("WINDOW not read both before and after the timing step")
        return
    followed = ((after[-1] - before[-1] + 0x8000) & 0xFFFF) - 0x8000
    out.figures["win_pos_change_after_step"] = followed
    # fine timing leaves the first path anywhere in its band, H thirds of a sample either side of
    # the target, so the window may end up to 2H/3 samples off the step
    band = 2 * (3 * FT_MARGIN_RESET // 2 + 3) / 3.0
    if abs(followed - config["delay_step"]) > band:
        out.fail(f"WIN_POS moved {followed} samples after a timing step of "
                 f"{config['delay_step']}, more than {band:.0f} off")
