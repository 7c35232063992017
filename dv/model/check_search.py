"""Integer offset search of a cold start: time from the first read in SEARCH to the search's lock,
the integer offset read back and no search failure before it."""

import numpy as np

from . import channel
from .params import Geometry

EVENT_SEARCH_FAIL = 12
STATE_SEARCH = 3
STATE_TRACK = 4
STATUS_ACQ_DONE = 1 << 4
STATUS_SEARCH_DONE = 1 << 5


def _signed16(value):
    value &= 0xFFFF
    return value - (1 << 16) if value >> 15 else value


def _reads(status, name, start):
    return [(int(e[1]), int(e[2], 16)) for e in status if e[0] == name and int(e[1]) > start]


def expected_offset(config):
    """The channel's whole offset: acquisition takes the fraction nearest zero."""
    return int(config.get("expect_int_offset", np.rint(config["offset"])))


def channel_range(config):
    """Lowest and highest carrier power of a static channel against its mean, dB, and the carrier
    of the lowest."""
    g = Geometry(config["mode"], config["guard"], config["bandwidth"])
    chan = channel.ChannelConfig(profile=config["profile"], seed=config["seed"] + 5,
                                 echo_delay=config.get("echo_delay", 0.0),
                                 echo_gain=config.get("echo_gain", 0.7),
                                 **channel.path_settings(config, g.elementary_rate))
    power = np.abs(channel.carrier_response(g, chan)) ** 2
    db = 10 * np.log10(power / power.mean())
    return round(float(db.min()), 1), round(float(db.max()), 1), int(np.argmin(db))


def check_search(status, ref, config, out):
    """With search_symbols set: the first STATUS read in TRACK with SEARCH_DONE comes at most
    search_symbols after the first read in SEARCH that follows ACQ_DONE, the first INT_OFFSET read
    from then on is the channel's whole offset, and no IRQ_STATUS read up to the lock shows
    SEARCH_FAIL. Polls are some thousand clocks apart, so both reads may be late by one poll."""
    bound = config.get("search_symbols")
    if not bound:
        return
    if config["profile"] != "AWGN" and not config.get("doppler"):
        out.figures["channel_db"] = channel_range(config)
    symbol_clocks = float(ref["symbol_clocks"])
    run = [int(e[1]) for e in status if e[0] == "run"]
    start = run[-1] if run else 0
    polls = _reads(status, "status", start)
    if not run or not polls:
        out.fail("search: no STATUS polls recorded, search time not measured")
        return
    acquired = next((c for c, v in polls if v & STATUS_ACQ_DONE), None)
    if acquired is None:
        out.fail("search: acquisition never completed")
        return
    locked = next((c for c, v in polls if c >= acquired and v & STATUS_SEARCH_DONE
                   and (v & 0xF) == STATE_TRACK), None)
    searching = next((c for c, v in polls if c >= acquired and (v & 0xF) == STATE_SEARCH), None)
    offsets = _reads(status, "offset", start)
    metrics = sorted({v >> 16 for c, v in offsets if c >= acquired})
    out.figures["search_metrics_read"] = metrics[:8]
    ends = {int(e[2]): int(e[3]) for e in status if e[0] == "end_counter"}
    if EVENT_SEARCH_FAIL in ends:
        out.figures["search_fail_count"] = ends[EVENT_SEARCH_FAIL]
    sticky = [(c, v) for c, v in _reads(status, "irq_status", start)
              if (v >> EVENT_SEARCH_FAIL) & 1]
    if locked is None:
        last = polls[-1]
        out.fail(f"search: no lock in the {(last[0] - acquired) / symbol_clocks:.1f} symbols "
                 f"after acquisition complete, last STATUS {last[1]:08x}, SEARCH_METRIC read "
                 f"{metrics[:8]}")
        return
    out.figures["search_lock_after_acquisition"] = round((locked - acquired) / symbol_clocks, 2)
    if searching is None:
        out.fail("search: no STATUS read in SEARCH between acquisition and the lock")
        return
    took = (locked - searching) / symbol_clocks
    out.figures["search_state_to_lock"] = round(took, 2)
    if took > bound:
        out.fail(f"search: lock {took:.2f} symbols after the first read in SEARCH, bound {bound}")
    # the first IRQ_STATUS read after the lock poll covers every event up to the lock
    through = next((c for c, _ in _reads(status, "irq_status", locked)), None)
    if through is None:
        out.fail("search: no IRQ_STATUS read after the lock, SEARCH_FAIL not checked")
    elif sticky and sticky[0][0] <= through:
        out.fail(f"search: IRQ_STATUS.SEARCH_FAIL read set at clock {sticky[0][0]}, before the "
                 f"lock read at {locked}")
    read = next(((c, v) for c, v in offsets if c >= locked), None)
    want = expected_offset(config)
    if read is None:
        out.fail("search: no OFFSET read after the lock")
        return
    got = _signed16(read[1])
    out.figures["int_offset"] = got
    out.figures["search_metric_at_lock"] = read[1] >> 16
    if got != want:
        out.fail(f"search: INT_OFFSET {got} after the lock, channel {config['offset']} carriers "
                 f"gives {want}")


def self_checks(record):
    """The search check passes a right run and fails a late lock, a failure before it, a wrong
    offset and no lock at all; the rural channel of the search runs has its stated range."""
    from .check import Outcome
    clocks = Geometry("2K", "1/32").clocks_per_symbol
    ref = {"symbol_clocks": clocks}
    config = {"mode": "2K", "guard": "1/32", "bandwidth": 8, "profile": "AWGN", "offset": 2.094,
              "seed": 1, "search_symbols": 2}

    def run(lock_at=6.25, offset=2, fail_at=None, state=4):
        status = [["run", "0"]]
        for n in range(40):
            t = n * 0.25
            value = (1 if t < 4.5 else 2 if t < 5.5 else 3 if t < lock_at else state)
            value |= (STATUS_ACQ_DONE if t >= 4.5 else 0)
            value |= (STATUS_SEARCH_DONE if t >= lock_at and state == STATE_TRACK else 0)
            cycle = int(t * clocks) + 1
            status.append(["status", str(cycle), f"{value:08x}"])
            word = (offset & 0xFFFF) | (40 << 16) if t >= lock_at else 0
            status.append(["offset", str(cycle + 3), f"{word:08x}"])
            sticky = 1 << EVENT_SEARCH_FAIL if fail_at is not None and t >= fail_at else 0
            status.append(["irq_status", str(cycle + 5), f"{sticky:08x}"])
        out = Outcome()
        check_search(status, ref, config, out)
        return out.passed
    record("search check passes a lock 0.75 symbol after the search starts, fails 2.5, a "
           "SEARCH_FAIL before it, INT_OFFSET 3 and no lock",
           run() and run(lock_at=7.25) and not run(lock_at=8.0) and not run(fail_at=6.0)
           and not run(offset=3) and not run(state=3) and run(fail_at=8.0),
           "acquisition at 4.5, search from 5.5, lock at 6.25")

    rural = dict(config, profile="PATHS", paths_us=[
        [0.0, -0.374, -0.163], [0.1, 0.752, 0.034], [0.2, -0.419, 0.169], [0.3, 0.041, -0.213],
        [0.4, 0.030, 0.083], [0.5, 0.092, -0.011]])
    low, high, carrier = channel_range(rural)
    # the channel itself: a tone at the deepest and at the strongest carrier through apply
    g = Geometry("2K", "1/32")
    chan = channel.ChannelConfig(profile="PATHS", snr_db=200.0, level=1.0,
                                 **channel.path_settings(rural, g.elementary_rate))
    response = channel.carrier_response(g, chan)
    mean = np.mean(np.abs(response) ** 2)
    samples = 4 * g.fft_size
    tone_db = []
    for k in (carrier, g.carriers - 1):
        f = (k - g.centre) / g.fft_size
        tone = np.exp(2j * np.pi * f * np.arange(samples))
        _, clean = channel.apply(tone, g, chan, samples)
        middle = np.abs(clean[samples // 4:samples // 2]) ** 2
        tone_db.append(10 * np.log10(middle.mean() / mean))
    record("rural paths of the search runs: -33 dB at carrier 561 and +7.5 dB at the top, as a "
           "tone through the channel shows",
           carrier == 561 and abs(low + 33.1) < 0.1 and abs(high - 7.5) < 0.1
           and abs(tone_db[0] - low) < 0.3 and abs(tone_db[1] - high) < 0.1,
           f"{low} dB at carrier {carrier}, {high} dB at most, tones {tone_db[0]:.1f} and "
           f"{tone_db[1]:.1f} dB")
