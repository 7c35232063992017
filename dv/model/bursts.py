"""Stimulus of a sleep schedule: bursts, the channel drift in each off-time, and references."""

import json
import os

import numpy as np

from . import channel, rx, stimulus, tx
from .params import ADC_RATE_HZ, CLOCKS_PER_ADC_SAMPLE, OUT_FRAC_BITS, Geometry

# The entry ends at most about four symbols after the request (three boundaries, then the FFT,
# fine timing and output drain), so the channel changes halfway between that and the wake.
ENTRY_SYMBOLS = 4.0
# symbols from the wake to the first output of a cold start or a fallback (a warm wake needs 8),
# and a margin after the tail
WAKE_OUTPUT_SYMBOLS = 18
TAIL_MARGIN_SYMBOLS = 6
# a running receiver leaves no output gap this long, the warm path always does
QUIET_SYMBOLS = 2
EXPECTS = ("warm", "warm_fail", "cancel", "late", "cold", "stopped")
# W+1, the warm check's symbol, is the first whose guard starts this many elementary samples
# after the wake: the keeper's boundary lies about 8 samples before the guard, the core's first
# resampled sample comes about 4.4 samples after the wake, and the check needs 12 more
# (tracking.rst, Prediction and window). A wake within a few samples of that point may take the
# next symbol.
WARM_CHECK_LEAD = 24


def _clock_of_tx(t_tx, start, g, ppm):
    """Clock at which the ADC takes the sample of transmit time t_tx (elementary samples)."""
    adc = (t_tx - start) * ADC_RATE_HZ * (1.0 + ppm * 1e-6) / g.elementary_rate
    return int(round(adc * CLOCKS_PER_ADC_SAMPLE))


def _tx_of_clock(clock, start, g, ppm):
    adc = clock / CLOCKS_PER_ADC_SAMPLE
    return start + adc * g.elementary_rate / (ADC_RATE_HZ * (1.0 + ppm * 1e-6))


def sleep_symbols(c):
    """Transmitted symbol of each request: given, or "gap" symbols after the previous wake."""
    symbols, wake = [], 0.0
    for b in c["bursts"]:
        symbol = b["sleep"] if "sleep" in b else int(np.ceil(wake + b["gap"]))
        symbols.append(symbol)
        # a CTRL write after the wake holds the receiver until then
        writes = [at for at, _ in b.get("ctrl", [])]
        wake = symbol + 0.5 + max([b.get("wake_request") or b["off"]] + writes)
    return symbols, wake


def plan(c, g, start):
    """Sleep request, wake, wake request and drift clocks of every burst, from the test's list.

    Each burst names the transmitted symbol in whose middle the sleep is requested ("sleep", or
    "gap" symbols after the previous wake), the wake time in symbol periods ("off"), the tuner
    lead in clocks ("lead"), an optional wake request in symbol periods after the request
    ("wake_request"), the drift of the channel during the off-time ("cfo" carrier spacings,
    "delay" samples), a guard interval the transmitter changes to during the off-time
    ("new_guard") and the outcome the specification gives ("expect"). "relock_tps" asks for the
    TPS lock after the cold start that follows a fallback, and "beyond_room" checks that the drift
    leaves the window's ISI-free room. "ctrl" lists CTRL writes as [symbol periods after the
    request, value]."""
    period = g.clocks_per_symbol
    bursts = []
    for n, (b, symbol) in enumerate(zip(c["bursts"], sleep_symbols(c)[0])):
        expect = b.get("expect", "warm")
        if expect not in EXPECTS:
            raise ValueError(f"burst {n}: unknown outcome {expect}")
        q = _clock_of_tx((symbol + 0.5) * g.symbol_length, start, g, c["ppm"])
        wake_time = int(round(b["off"] * period))
        request = int(round(b.get("wake_request", 0.0) * period))
        wake = q + (request + 1 if request else wake_time)
        drift = None
        if b.get("cfo", 0.0) or b.get("delay", 0.0) or b.get("new_guard"):
            if request or b["off"] < ENTRY_SYMBOLS + 2:
                raise ValueError(f"burst {n}: a drift needs a timed off-time of at least "
                                 f"{ENTRY_SYMBOLS + 2} symbols")
            drift = q + int(round(0.5 * (ENTRY_SYMBOLS + b["off"]) * period))
        ctrl = [(int(round(at * period)), int(value)) for at, value in b.get("ctrl", [])]
        if any(later[0] <= earlier[0] for earlier, later in zip(ctrl, ctrl[1:])):
            raise ValueError(f"burst {n}: CTRL writes out of order")
        if expect == "stopped" and not any(at > wake - q and value == 1 for at, value in ctrl):
            raise ValueError(f"burst {n}: a stopped wake needs CTRL = RUN after the wake")
        bursts.append({
            "expect": expect, "ctrl": ctrl, "sleep_symbol": symbol, "sleep_at": q,
            "wake_time": wake_time,
            "lead": int(b.get("lead", 4321)), "wake_request": request, "wake": wake,
            "drift_at": drift, "cfo": float(b.get("cfo", 0.0)), "delay": float(b.get("delay", 0.0)),
            "tps_locked": int(b.get("tps_locked", 0)), "new_guard": b.get("new_guard"),
            "relock_tps": int(b.get("relock_tps", 0)),
            "beyond_room": int(b.get("beyond_room", 0)),
            # the stream restarts unless the entry is cancelled
            "segment": 0 if expect == "cancel" else 1,
        })
    return bursts


def needed_symbols(c, g):
    """Transmitted symbols that cover the schedule and the tail after the last wake. After a
    guard change a shorter guard sends more symbols in the same time, and a longer one needs more
    time for the same symbols."""
    wake = sleep_symbols(c)[1]
    count = wake + WAKE_OUTPUT_SYMBOLS + c["want_symbols"] + TAIL_MARGIN_SYMBOLS
    for b in c["bursts"]:
        if b.get("new_guard"):
            length = Geometry(c["mode"], b["new_guard"], c["bandwidth"]).symbol_length
            count *= max(g.symbol_length / length, length / g.symbol_length)
    return int(np.ceil(count))


class Timeline:
    """Transmitted symbol index of a transmit time (elementary samples). After a guard change
    the symbols from index "symbol" on follow each other at the new length."""

    def __init__(self, length, change=None):
        self.length = length
        self.change = change

    def index(self, t):
        t = np.asarray(t, dtype=float)
        plain = np.floor(t / self.length).astype(int)
        if not self.change:
            return plain
        first, length = self.change["symbol"], self.change["length"]
        after = first + np.floor((t - first * self.length) / length).astype(int)
        return np.where(t >= first * self.length, after, plain)

    @staticmethod
    def of(plan_json, g):
        return Timeline(g.symbol_length, plan_json.get("guard_change"))


def warm_restart(burst, start, g, c, delay):
    """Transmitted symbol W+2 of a warm wake, with which the channel estimator starts empty. The
    core is held in reset through sleep, so no receiver has pilots from before it."""
    wake_tx = _tx_of_clock(burst["wake"], start, g, c["ppm"])
    check_symbol = int(np.ceil((wake_tx + WARM_CHECK_LEAD - delay) / g.symbol_length))
    return check_symbol + 1


def _segment_reference(adc_words, c, g, first_adc, tx_shift, start, ref, keep_from, timeline,
                       restarts=()):
    """Reference receiver on one drift segment; its symbols from keep_from (transmit time) on
    replace the base reference's. restarts: transmitted symbols with which its channel estimator
    starts empty."""
    full = 2 ** (c["adc_w"] - 1) - 1
    first_tx = start + first_adc * g.elementary_rate / (ADC_RATE_HZ * (1.0 + c["ppm"] * 1e-6))
    times = [timeline_start(timeline, j) + tx_shift - first_tx for j in restarts]
    got = rx.receive((adc_words[:, 0] + 1j * adc_words[:, 1]) / full, c["bandwidth"],
                     ppm_correction=c["ppm"], window_margin=c["window_margin"],
                     restart_times=times)
    window_tx = first_tx + (got.window_times - got.window_pos) - tx_shift
    tx_index = timeline.index(window_tx)
    limit = (2 ** 15 - 1) / 2 ** OUT_FRAC_BITS
    replaced = []
    for i in np.flatnonzero(got.estimated):
        j = tx_index[i]
        if j < 0 or j >= ref["carriers"].shape[0] or j * g.symbol_length < keep_from:
            continue
        z = got.equalized[i]
        z = np.clip(z.real, -limit, limit) + 1j * np.clip(z.imag, -limit, limit)
        ref["ref_eq"][j] = z
        ref["ref_csi"][j] = got.csi[i]
        ref["ref_mer"][j] = rx.mer_db(z, ref["carriers"][j], ref["data_mask"][j])
        replaced.append(int(j))
    return {"integer_offset": got.integer_offset, "frac_offset": float(got.acquisition.frac_offset),
            "guard": got.geometry.guard, "symbols": replaced,
            "estimator_restarts": [int(j) for j in restarts]}


def timeline_start(timeline, index):
    """Transmit time of the start of transmitted symbol index (elementary samples)."""
    if not timeline.change or index < timeline.change["symbol"]:
        return index * timeline.length
    first = timeline.change["symbol"]
    return first * timeline.length + (index - first) * timeline.change["length"]


def generate(test, outdir):
    """stimulus.generate for the undrifted channel, then the drifted ADC input, the references of
    the segments after each drift, the schedule's harness settings and bursts.json."""
    c = stimulus.full_config(test)
    g = Geometry(c["mode"], c["guard"], c["bandwidth"])
    test = dict(test, symbols=max(c["symbols"], needed_symbols(c, g)))
    c = stimulus.generate(test, outdir)
    ref = dict(np.load(os.path.join(outdir, "reference.npz")))
    start = float(ref["start"])
    bursts = plan(c, g, start)

    analog_path = os.path.join(outdir, "adc.f32")
    analog = np.fromfile(analog_path, dtype=np.float32).reshape(-1, 2)
    analog = analog[:, 0].astype(complex) + 1j * analog[:, 1]
    tx_signal = None
    cfo, delay = 0.0, 0.0
    drifts = [b for b in bursts if b["drift_at"] is not None]
    segments = []
    timeline = Timeline(g.symbol_length)
    # after a guard change the transmitter's own time runs behind the old timeline by the guard
    # samples it no longer sends
    tx_lag, tx_geometry = 0.0, g
    for n, b in enumerate(drifts):
        cfo += b["cfo"]
        delay += b["delay"]
        first = b["drift_at"] // CLOCKS_PER_ADC_SAMPLE
        last = (drifts[n + 1]["drift_at"] // CLOCKS_PER_ADC_SAMPLE if n + 1 < len(drifts)
                else analog.size)
        segment_start = start + first * g.elementary_rate / (ADC_RATE_HZ * (1.0 + c["ppm"] * 1e-6))
        if b["new_guard"]:
            if timeline.change:
                raise ValueError("one guard change per test")
            tx_geometry = Geometry(c["mode"], b["new_guard"], c["bandwidth"])
            change = int(np.floor(segment_start / g.symbol_length)) + 1
            timeline = Timeline(g.symbol_length, {"symbol": change,
                                                  "length": tx_geometry.symbol_length})
            tx_lag = change * (g.symbol_length - tx_geometry.symbol_length)
            tx_signal = None
        if tx_signal is None:
            sent = tx.transmit(tx.TxConfig(tx_geometry, constellation=c["constellation"],
                                           first_symbol=c["first_symbol"], symbols=c["symbols"],
                                           seed=c["seed"]))
            tx_signal = sent.signal
            if b["new_guard"]:
                # the TPS words name the new guard from the change on
                ref["tps_words_after"] = np.array([sent.tps_words[f] for f in range(4)])
                ref["tps_change_clock"] = np.array(b["drift_at"])
        # the same paths as the base channel, offset and delayed by the drift so far
        chan = channel.ChannelConfig(profile=c["profile"], snr_db=c["snr_db"],
                                     offset_carriers=c["offset"] + cfo, sampling_ppm=c["ppm"],
                                     doppler_hz=c["doppler"], level=c["level"],
                                     start=segment_start - tx_lag, seed=c["seed"] + 5,
                                     delay_step=delay,
                                     delay_step_at=-1.0, echo_delay=c["echo_delay"],
                                     echo_gain=c["echo_gain"])
        drifted, _ = channel.apply(tx_signal, g, chan, last - first)
        analog[first:last] = drifted
        segments.append((first, last, delay, _tx_of_clock(b["drift_at"], start, g, c["ppm"])))
    # the estimator of every warm wake restarts, in the reference of the segment holding the wake
    restarts = {n: [] for n in range(-1, len(segments))}
    for b in bursts:
        if b["expect"] not in ("warm", "late"):
            continue
        held = [n for n, (first, _, _, _) in enumerate(segments)
                if first * CLOCKS_PER_ADC_SAMPLE < b["wake"]]
        n = held[-1] if held else -1
        b["estimator_restart"] = warm_restart(b, start, g, c, segments[n][2] if held else 0.0)
        restarts[n].append(b["estimator_restart"])
    if segments or restarts[-1]:
        if segments:
            np.stack([analog.real, analog.imag], axis=1).astype(np.float32).tofile(analog_path)
        words = channel.adc_quantize(analog, c["manual_gain"], c["adc_w"])
        if restarts[-1]:
            # the wakes before any drift: the base reference again, with its restarts
            last = segments[0][0] if segments else analog.size
            _segment_reference(words[:last], c, g, 0, 0.0, start, ref,
                               min(restarts[-1]) * g.symbol_length, timeline, restarts[-1])
        for n, (first, last, shift, drift_tx) in enumerate(segments):
            summary = _segment_reference(words[first:last], c, g, first, shift, start, ref,
                                         drift_tx, timeline, restarts[n])
            drifts[n]["reference"] = summary
        np.savez_compressed(os.path.join(outdir, "reference.npz"), **ref)

    lines = {
        "burst_sleep_at": [b["sleep_at"] for b in bursts],
        "burst_wake_time": [b["wake_time"] for b in bursts],
        "burst_tuner_lead": [b["lead"] for b in bursts],
        "burst_wake_request": [b["wake_request"] for b in bursts],
        "burst_segment": [b["segment"] for b in bursts],
        "burst_drift_at": [b["drift_at"] for b in drifts],
        "burst_ctrl_burst": [n for n, b in enumerate(bursts) for _ in b["ctrl"]],
        "burst_ctrl_at": [at for b in bursts for at, _ in b["ctrl"]],
        "burst_ctrl_value": [value for b in bursts for _, value in b["ctrl"]],
        "burst_quiet_clocks": [int(QUIET_SYMBOLS * g.clocks_per_symbol)],
    }
    with open(os.path.join(outdir, "harness.cfg"), "a") as f:
        for key, values in lines.items():
            f.write(f"{key} {' '.join(str(v) for v in values)}\n")
    with open(os.path.join(outdir, "bursts.json"), "w") as f:
        json.dump({"symbol_clocks": g.clocks_per_symbol, "bursts": bursts,
                   "guard_change": timeline.change}, f, indent=1)
    return c
