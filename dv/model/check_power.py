"""Checks of a run with sleep: the burst schedule's outcomes against the specification, the output
after each wake against the reference, and the top checker's off-time power line."""

import json
import os
import re

import numpy as np

from . import beat, channel, check, mer
from .bursts import Timeline
from .params import ADC_RATE_HZ, CLOCKS_PER_ADC_SAMPLE, SYMBOL_COUNT_MODULO, Geometry

POWER_LINE = re.compile(r"power check: off-time clocks (\d+), violations (\d+)")
WAKE_TARGET_SYMBOLS = 8  # warm wake: valid equalized carriers within 8 symbols
COLD_ACQUISITION_SYMBOLS = 10
TPS_LOCK_SYMBOLS = 84  # TPS lock after acquisition complete
SHORTFALL_SYMBOLS = 8  # symbols after a wake whose own MER is reported
BEYOND_ROOM = 1.5  # a drift meant to leave the ISI-free room exceeds it by this factor
ENTRY_DISCARDS = 3  # a locked entry discards the three symbols after the request
REQUEST_SLACK_CLOCKS = 2000  # a request queued behind status polls
MODEL_CFO_TOLERANCE = 0.02  # carrier spacings

STATUS_ACQ_DONE = 1 << 4
STATUS_TRACK_LOCK = 1 << 6
STATUS_TPS_LOCK = 1 << 7
STATUS_ASLEEP = 1 << 8
RX_STATE_TRACK = 4
RX_STATE_SLEEP = 7
RUNNING_STATES = (1, 2, 3, 4, 5, 6)  # ACQUIRE to VERIFY: the core runs
CTRL_RUN = 1
COLD_STATES = (1, 2, 3)  # ACQUIRE, SET, SEARCH
WINDOW_STATES = (2, 3, 4)  # SET, SEARCH, TRACK: the window is placed

EVENT_WAKE, EVENT_DRAIN_TIMEOUT, EVENT_SLEEP_DISCARD = 0, 1, 2
EVENT_WARM_FAIL, EVENT_LOCK_LOSS, EVENT_ACQ_DONE = 10, 11, 14


def sleeps(config):
    return bool(config.get("sleep_after_symbols") or config.get("sleep_track_delay")
                or config.get("bursts"))


def check_sleep(outdir, config, log, out):
    """Every test that sleeps needs the power line; a burst schedule gets its own checks."""
    if config.get("bursts"):
        try:
            check_bursts(outdir, config, out)
        except Exception as error:  # a check that cannot run fails
            out.fail(f"burst checks could not run: {error!r}")
    if sleeps(config):
        check_power_line(log, config, out)


def check_power_line(log, config, out):
    found = POWER_LINE.findall(log)
    if not found:
        out.fail("no 'power check' line from the top's checker")
        return
    clocks, violations = (int(v) for v in found[-1])
    out.figures["off_time_clocks"] = clocks
    out.figures["off_time_violations"] = violations
    # a run whose only entries are cancelled never gates the clocks
    cancelled = config.get("bursts") and all(b.get("expect") == "cancel"
                                             for b in config["bursts"])
    if clocks == 0 and not cancelled:
        out.fail("power check counted no off-time clock in a run that sleeps")
    if violations:
        out.fail(f"power check: {violations} off-time violations")


class Records:
    """The harness's records of a burst run, by kind."""

    def __init__(self, status):
        self.sleep, self.wake, self.wake_request = {}, {}, {}
        self.status_at, self.counters, self.irq_at, self.irq_request = {}, {}, {}, {}
        self.tuner, self.drift, self.polls, self.irq = [], [], [], []
        self.fine_timing = []
        self.ctrl, self.ctrl_status = {}, {}
        for e in status:
            kind = e[0]
            if kind == "burst_sleep":
                self.sleep[int(e[1])] = (int(e[2]), int(e[3]), int(e[4]))
            elif kind == "burst_wake":
                self.wake[int(e[1])] = int(e[2])
            elif kind == "burst_wake_request":
                self.wake_request[int(e[1])] = int(e[2])
            elif kind == "burst_status":
                self.status_at.setdefault(int(e[1]), int(e[3], 16))
            elif kind == "burst_counter":
                self.counters.setdefault(int(e[1]), {})[int(e[3])] = int(e[4])
            elif kind == "burst_irq":
                self.irq_at[int(e[1])] = (int(e[3], 16), int(e[4]))
            elif kind == "burst_irq_request":
                self.irq_request[int(e[1])] = (int(e[2]), int(e[3], 16))
            elif kind == "burst_tuner":
                self.tuner.append((int(e[1]), int(e[2])))
            elif kind == "burst_drift":
                self.drift.append((int(e[1]), int(e[2]), int(e[3])))
            elif kind == "status":
                self.polls.append((int(e[1]), int(e[2], 16)))
            elif kind == "irq_status":
                self.irq.append((int(e[1]), int(e[2], 16), int(e[3])))
            elif kind == "fine_timing_status":
                self.fine_timing.append((int(e[1]), int(e[2], 16)))
            elif kind == "burst_ctrl":
                self.ctrl.setdefault(int(e[1]), []).append((int(e[3]), int(e[4])))
            elif kind == "burst_ctrl_status":
                self.ctrl_status.setdefault(int(e[1]), []).append((int(e[3]), int(e[4], 16)))

    def delta(self, burst, event):
        """Count of an event from this burst's request to the next request (or the end)."""
        before = self.counters.get(burst, {}).get(event)
        after = self.counters.get(burst + 1, {}).get(event)
        return None if before is None or after is None else after - before


def received_symbols(outdir, ref):
    """Complete received symbols as (cycle, transmitted index or -1, user, decoded, segment)."""
    n_car = ref["carriers"].shape[1]
    found = []
    for s in check.read_beats(os.path.join(outdir, "beats.bin")):
        if s.truncated or s.data.size != n_car:
            continue
        decoded = check.decode(s.data)
        j, _ = check.identify(decoded[0], ref)
        found.append((s.cycle, j, s.user, decoded, s.segment))
    return found


def mer_over(symbols, ref):
    """Design and reference MER over the kept data carriers of the given symbols, in dB, with
    the pools of the symbols that have a reference."""
    pools = [mer.symbol_pool(decoded[0], ref["ref_eq"][j], ref["carriers"][j],
                             ref["data_mask"][j], j, cycle)
             for cycle, j, _, decoded, _ in symbols if j >= 0 and not np.isnan(ref["ref_mer"][j])]
    if not pools:
        return None, None, pools
    design, reference = mer.pooled(pools)
    return design, reference, pools


def count_offset(symbol, ref):
    _, j, user, _, _ = symbol
    return (beat.user_field(user, "count") - int(ref["positions"][j])) % SYMBOL_COUNT_MODULO


def check_bursts(outdir, config, out):
    with open(os.path.join(outdir, "bursts.json")) as f:
        plan = json.load(f)
    ref = dict(np.load(os.path.join(outdir, "reference.npz")))
    records = Records(check.read_status(os.path.join(outdir, "status.txt")))
    symbols = received_symbols(outdir, ref)
    period = plan["symbol_clocks"]
    start = float(ref["start"])
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    timeline = Timeline.of(plan, g)

    # the model's own segment references must see the drifted channel
    cfo = config["offset"]
    for burst in plan["bursts"]:
        cfo += burst["cfo"]
        seen = burst.get("reference")
        if seen and abs(seen["integer_offset"] + seen["frac_offset"] - cfo) > MODEL_CFO_TOLERANCE:
            out.fail(f"model: reference after a drift found offset "
                     f"{seen['integer_offset'] + seen['frac_offset']:.3f}, channel {cfo:.3f}")
        if seen and burst.get("new_guard") and seen["guard"] != burst["new_guard"]:
            out.fail(f"model: reference after the guard change found guard {seen['guard']}, "
                     f"channel {burst['new_guard']}")

    for k, clock, tuner in records.drift:
        if tuner:
            out.fail(f"drift {k} at clock {clock} while tuner_enable is high")
    if len(records.drift) != sum(b["drift_at"] is not None for b in plan["bursts"]):
        out.fail("the harness did not reach every drift point")

    wake_figures, mer_figures, warm_fail_figures = [], [], []
    for n, burst in enumerate(plan["bursts"]):
        name = f"burst {n} ({burst['expect']})"
        if n not in records.sleep:
            out.fail(f"{name}: no sleep request")
            return
        q, wake_time, lead = records.sleep[n]
        if n not in records.wake:
            out.fail(f"{name}: no wake")
            return
        wake = records.wake[n]
        next_q = records.sleep[n + 1][0] if n + 1 in records.sleep else None
        if q - burst["sleep_at"] > REQUEST_SLACK_CLOCKS:
            out.fail(f"{name}: request at {q}, planned {burst['sleep_at']}")
        status = records.status_at.get(n)
        if status is None:
            out.fail(f"{name}: STATUS not read at the request")
            status = 0
        if burst["expect"] == "cold":
            if status & STATUS_ACQ_DONE:
                out.fail(f"{name}: acquisition already complete at the request "
                         f"(STATUS {status:08x}), the case needs a request before it")
        elif not status & STATUS_TRACK_LOCK:
            out.fail(f"{name}: not locked at the sleep request (STATUS {status:08x})")
        if burst["tps_locked"] and not status & STATUS_TPS_LOCK:
            out.fail(f"{name}: TPS not locked at the sleep request (STATUS {status:08x})")

        if burst.get("beyond_room"):
            check_beyond_room(name, burst, records, q, config, g, out)

        timed = not burst["wake_request"]
        horizon = next_q if next_q else wake + 40 * period
        edges = [(c, v) for c, v in records.tuner if q <= c < horizon]
        asleep_polls = [(c, v) for c, v in records.polls if q <= c <= wake and v & STATUS_ASLEEP]
        if burst["expect"] in ("cancel", "late"):
            if edges:
                out.fail(f"{name}: tuner_enable changed at {edges[:2]}, it stays on")
            if burst["expect"] == "cancel" and asleep_polls:
                out.fail(f"{name}: STATUS.ASLEEP read at {asleep_polls[0][0]} after a cancel")
        else:
            falls = [c for c, v in edges if v == 0]
            rises = [c for c, v in edges if v == 1]
            expected_rise = q + wake_time - lead
            if not falls or falls[0] >= wake:
                out.fail(f"{name}: tuner_enable did not fall between the request and the wake")
            if timed and rises[:1] != [expected_rise]:
                out.fail(f"{name}: tuner_enable rose at {rises[:1]}, expected {expected_rise} "
                         f"(request {q} + wake time {wake_time} - lead {lead})")
            if not asleep_polls:
                out.fail(f"{name}: STATUS.ASLEEP never read while asleep")
            elif any((v & 0xF) != RX_STATE_SLEEP for _, v in asleep_polls):
                out.fail(f"{name}: RX_STATE not SLEEP while asleep")

        # CTRL writes before the wake must land in the off-time, with STATUS.ASLEEP read just
        # before and just after each; a stopped wake starts at the first CTRL = RUN after it
        writes = records.ctrl.get(n, [])
        if len(writes) != len(burst["ctrl"]):
            out.fail(f"{name}: {len(writes)} of {len(burst['ctrl'])} CTRL writes made")
        for clock, value in writes:
            if clock >= wake:
                continue
            around = [v for c, v in records.ctrl_status.get(n, []) if abs(c - clock) < 64]
            if len(around) < 2 or not all(v & STATUS_ASLEEP for v in around):
                out.fail(f"{name}: CTRL = {value} at {clock} not inside the off-time (STATUS "
                         f"around it {[f'{v:08x}' for v in around]})")
        run = wake
        if burst["expect"] == "stopped":
            runs = [c for c, v in writes if c > wake and v == CTRL_RUN]
            if not runs:
                out.fail(f"{name}: no CTRL = RUN after the wake")
                return
            run = runs[0]
            early = [s.cycle for s in check.read_beats(os.path.join(outdir, "beats.bin"))
                     if wake < s.cycle <= run]
            if early:
                out.fail(f"{name}: a beat at {early[0]}, after the wake and before CTRL = RUN at "
                         f"{run}")
            running = [c for c, v in records.polls
                       if wake < c < run and (v & 0xF) in RUNNING_STATES]
            if running:
                out.fail(f"{name}: RX_STATE of a running receiver read at {running[0]}, before "
                         f"CTRL = RUN at {run}")

        # counters over this burst
        expect_counts = {EVENT_WAKE: 1, EVENT_DRAIN_TIMEOUT: 0,
                         EVENT_WARM_FAIL: 1 if burst["expect"] == "warm_fail" else 0}
        if burst["expect"] in ("warm", "warm_fail", "late", "stopped"):
            expect_counts[EVENT_SLEEP_DISCARD] = ENTRY_DISCARDS
        if burst["expect"] == "cancel":
            expect_counts[EVENT_SLEEP_DISCARD] = 0
        if burst["expect"] == "cold":
            # interface.rst: one discard when the window was running (placed after the attempt
            # that was under way at the request), none when it was not; a poll that reads a
            # state with the window placed between the request and sleep settles it
            entry_polls = [v & 0xF for c, v in records.polls
                           if q <= c <= wake and not v & STATUS_ASLEEP]
            placed = any(state in WINDOW_STATES for state in entry_polls)
            discards = records.delta(n, EVENT_SLEEP_DISCARD)
            if discards is not None and (discards > 1 or (placed and discards != 1)):
                out.fail(f"{name}: SLEEP_DISCARD counted {discards}, expected "
                         f"{'1' if placed else 'at most 1'} for an entry before lock "
                         f"(window placed during the entry: {placed})")
        if burst["expect"] in ("warm", "late", "cancel"):
            expect_counts[EVENT_LOCK_LOSS] = 0
        names = {EVENT_WAKE: "WAKE", EVENT_DRAIN_TIMEOUT: "DRAIN_TIMEOUT",
                 EVENT_SLEEP_DISCARD: "SLEEP_DISCARD", EVENT_WARM_FAIL: "WARM_FAIL",
                 EVENT_LOCK_LOSS: "LOCK_LOSS"}
        warm_fail_figures.append(records.delta(n, EVENT_WARM_FAIL))
        if n not in records.irq_request:
            out.fail(f"{name}: IRQ_STATUS not read and cleared at the request")
        for event, want in expect_counts.items():
            got = records.delta(n, event)
            if got is None:
                out.fail(f"{name}: counter {names[event]} not read around the burst")
            elif got != want:
                out.fail(f"{name}: {names[event]} counted {got}, expected {want}")
        acquisitions = records.delta(n, EVENT_ACQ_DONE)
        if burst["expect"] in ("warm_fail", "cold", "stopped") and not acquisitions:
            out.fail(f"{name}: no acquisition after the wake (ACQ_DONE counted {acquisitions})")
        if burst["expect"] in ("warm", "late", "cancel") and acquisitions:
            out.fail(f"{name}: ACQ_DONE counted {acquisitions}, a warm wake that passes raises "
                     f"none")

        # a warm wake passes through WARM_CHECK and VERIFY only, a cold start through the rest
        polls_after = [(c, v) for c, v in records.polls if wake < c < horizon]
        cold_states = [c for c, v in polls_after if (v & 0xF) in COLD_STATES]
        if burst["expect"] in ("warm", "late", "cancel") and cold_states:
            out.fail(f"{name}: RX_STATE read a cold acquisition state at {cold_states[0]}")
        if burst["expect"] in ("warm_fail", "cold", "stopped") and not cold_states:
            out.fail(f"{name}: no cold acquisition state read after the wake")
        if burst["expect"] in ("warm_fail", "cold", "stopped") and cold_states:
            # a cold start counts from the wake (a stopped one from CTRL = RUN), a fallback from
            # the first poll that shows it
            origin = {"cold": wake, "stopped": run}.get(burst["expect"], cold_states[0])
            tracking = [c for c, v in polls_after if c > origin and (v & 0xF) == RX_STATE_TRACK
                        and v & STATUS_TRACK_LOCK]
            if not tracking:
                out.fail(f"{name}: no lock after the wake")
            else:
                figure = round((tracking[0] - origin) / period, 1)
                out.figures.setdefault("acquisition_after_wake", []).append(figure)
                if figure > COLD_ACQUISITION_SYMBOLS:
                    out.fail(f"{name}: acquisition complete {figure} symbols after the "
                             f"{'fallback' if burst['expect'] == 'warm_fail' else 'start'}, "
                             f"{COLD_ACQUISITION_SYMBOLS} allowed")
                if burst.get("relock_tps"):
                    # TPS lock may take 84 symbols, past the horizon of the other checks
                    check_relock_tps(name, records, origin, tracking[0],
                                     next_q if next_q else float("inf"), status, period, out)
        if burst["expect"] == "warm_fail":
            raised = [(c, v, pin) for c, v, pin in records.irq if wake < c < horizon
                      and (v >> EVENT_WARM_FAIL) & 1]
            if not raised:
                out.fail(f"{name}: IRQ_STATUS.WARM_FAIL not set after the wake")
            elif not any(pin for _, _, pin in raised):
                out.fail(f"{name}: irq low with IRQ_STATUS.WARM_FAIL set and enabled")
        else:
            flagged = [c for c, v, _ in records.irq if wake < c < horizon
                       and (v >> EVENT_WARM_FAIL) & 1]
            if flagged:
                out.fail(f"{name}: IRQ_STATUS.WARM_FAIL set at {flagged[0]}")

        # output after the wake: symbols transmitted from the one in flight at the wake on
        wake_tx = start + (wake / CLOCKS_PER_ADC_SAMPLE) * g.elementary_rate / (
            ADC_RATE_HZ * (1.0 + config["ppm"] * 1e-6))
        first_after = int(timeline.index(wake_tx))
        # the symbol in progress at the request and the two after it are discarded, every
        # earlier one leaves whole
        if burst["expect"] in ("warm", "warm_fail", "late", "stopped"):
            discarded = range(burst["sleep_symbol"], burst["sleep_symbol"] + ENTRY_DISCARDS)
            sent = [s[1] for s in symbols if s[1] in discarded]
            if sent:
                out.fail(f"{name}: discarded symbols {sent} were sent")
            previous = plan["bursts"][n - 1]["sleep_symbol"] if n else -1
            earlier = sorted({s[1] for s in symbols if s[0] < horizon
                              and previous < s[1] < burst["sleep_symbol"]})
            missing = sorted(set(range(earlier[0], burst["sleep_symbol"])) - set(earlier)) \
                if earlier else ["all"]
            if missing:
                out.fail(f"{name}: symbols {missing[:6]} before the request never left")

        if burst["expect"] == "cancel":
            window = [s for s in symbols if q - period <= s[0] < q + 8 * period]
            indices = sorted(s[1] for s in window if s[1] >= 0)
            gaps = [b for a, b in zip(indices, indices[1:]) if b != a + 1]
            if not indices or gaps or len(indices) != len(window):
                out.fail(f"{name}: symbols around the cancelled entry {indices}, expected "
                         f"consecutive symbols with none lost")
            after = [s for s in symbols if q <= s[0] < horizon]
        else:
            after = [s for s in symbols if wake < s[0] < horizon and s[1] >= first_after]
            late_in_stream = [s for s in symbols if wake < s[0] < horizon and 0 <= s[1]
                              < first_after]
            if burst["expect"] != "late" and late_in_stream:
                out.fail(f"{name}: symbol {late_in_stream[0][1]} from before the wake left "
                         f"after it")
        bad = [s for s in symbols if wake < s[0] < horizon and s[1] < 0]
        if bad:
            out.fail(f"{name}: {len(bad)} symbols after the wake match no transmitted symbol")
        if not after:
            out.fail(f"{name}: no valid symbol after the wake")
            continue
        if burst["expect"] in ("warm", "late"):
            # W+1 is the symbol in progress at the wake in interface.rst and the next one in
            # tracking.rst, so W+2 is one of the two after it; a wake within a twentieth of a
            # symbol of a boundary may take the next
            fraction = wake_tx / g.symbol_length - first_after
            allowed = {first_after + 1, first_after + 2}
            allowed |= {first_after + 1} if fraction < 0.05 else set()
            allowed |= {first_after + 3} if fraction > 0.95 else set()
            # a late wake is counted from the request, and the entry may end a symbol later
            allowed |= {first_after + 3} if burst["expect"] == "late" else set()
            if after[0][1] not in allowed:
                out.fail(f"{name}: first symbol after the wake is {after[0][1]}, W+2 is "
                         f"{sorted(allowed)}")
        if burst["expect"] != "cancel":
            latency = round((after[0][0] - run) / period, 2)
            wake_figures.append(latency)
            if burst["expect"] in ("warm", "late") and latency > WAKE_TARGET_SYMBOLS:
                out.fail(f"{name}: first valid beat {latency} symbols after the wake, "
                         f"target {WAKE_TARGET_SYMBOLS}")
        # the count continues across the sleep, so it keeps its relation to the transmitted index
        before = [count_offset(s, ref) for s in symbols if s[0] < q and s[1] >= 0]
        if burst["expect"] in ("warm", "late", "cancel"):
            offsets = {count_offset(s, ref) for s in after}
            if not before:
                out.fail(f"{name}: no identified symbol before the request")
            elif offsets != {before[-1]}:
                out.fail(f"{name}: symbol count less transmitted position {sorted(offsets)} "
                         f"after the wake, {before[-1]} before")
        if burst["tps_locked"] and burst["expect"] in ("warm", "late"):
            untagged = [s[1] for s in after if not s[3][5]]
            if untagged:
                out.fail(f"{name}: symbols {untagged[:4]} after the wake without a frame "
                         f"position, TPS was locked before the sleep")
        settle = (config["settle_symbols"] if burst["expect"] in ("warm_fail", "cold", "stopped")
                  else 0)
        # how the MER after the wake settles: design less reference, symbol by symbol
        shortfall = []
        for symbol in after[:SHORTFALL_SYMBOLS]:
            design, reference, used = mer_over([symbol], ref)
            shortfall.append(round(float(design - reference), 2) if used else None)
        out.figures.setdefault("mer_shortfall_per_symbol_db", []).append(shortfall)
        design, reference, used = mer_over(after[settle:], ref)
        if len(used) < config["min_compared_after_wake"]:
            out.fail(f"{name}: {len(used)} symbols after the wake compared, "
                     f"{config['min_compared_after_wake']} needed")
            continue
        mer.record(out, f"burst_{n}_after_wake", used)
        mer_figures.append((round(float(design), 2), round(float(reference), 2)))
        if design < reference - config["mer_margin_db"]:
            out.fail(f"{name}: MER after the wake {design:.2f} dB against reference "
                     f"{reference:.2f} dB, more than {config['mer_margin_db']} dB below")
    out.figures["wake_to_valid_symbols"] = wake_figures
    out.figures["mer_after_wake_db"] = mer_figures
    out.figures["warm_fail_per_wake"] = warm_fail_figures


def check_relock_tps(name, records, origin, acquired, horizon, status, period, out):
    """After a fallback the TPS decoder starts again: TPS_LOCK reads clear after the fallback
    when it was set at the request, and sets within 84 symbols of the new acquisition."""
    polls = [(c, v) for c, v in records.polls if origin <= c < horizon]
    if status & STATUS_TPS_LOCK and not any(not v & STATUS_TPS_LOCK for c, v in polls):
        out.fail(f"{name}: TPS_LOCK never read clear after the fallback")
    locked = [c for c, v in polls if c > acquired and v & STATUS_TPS_LOCK]
    if not locked:
        out.fail(f"{name}: no TPS lock after the cold start that followed the fallback")
        return
    figure = round((locked[0] - acquired) / period, 1)
    out.figures.setdefault("tps_lock_after_fallback", []).append(figure)
    if figure > TPS_LOCK_SYMBOLS:
        out.fail(f"{name}: TPS lock {figure} symbols after acquisition, {TPS_LOCK_SYMBOLS} "
                 f"allowed")


def check_beyond_room(name, burst, records, q, config, g, out):
    """The premise of a drift case: the drift leaves the ISI-free room by a clear factor. The room
    is taken from the first path that FINE_TIMING_STATUS reads last before the request and from
    the spread of the channel's paths within fine timing's 18 dB (doc/fine_timing.rst)."""
    reads = [v for c, v in records.fine_timing if c < q and v]
    if not reads:
        out.fail(f"{name}: no FINE_TIMING_STATUS read before the request, room unknown")
        return
    bins = reads[-1] & 0xFFFF
    first = (bins - (1 << 16) if bins & 0x8000 else bins) * 2.0 / 3.0
    chan = channel.ChannelConfig(profile=config["profile"], seed=config["seed"] + 5)
    delays, gains = channel.path_gains(chan, np.array([0.0]), g.elementary_rate)
    power = np.abs(gains[:, 0]) ** 2
    significant = delays[power >= power.max() / 64] * g.elementary_rate
    spread = float(significant.max() - significant.min())
    room = first if burst["delay"] < 0 else g.guard_length - spread - first
    out.figures.setdefault("isi_free_room_samples", []).append(round(room, 1))
    if abs(burst["delay"]) < BEYOND_ROOM * room:
        out.fail(f"{name}: drift of {burst['delay']} samples is not clearly beyond the room of "
                 f"{room:.1f} samples (first path {first:.1f}, spread {spread:.1f})")
