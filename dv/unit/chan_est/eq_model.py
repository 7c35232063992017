"""Equalizer reference and test-case generator, written from the equalizer specification.

usage: eq_model.py gen CASE OUTDIR     writes OUTDIR/CASE.stim
       eq_model.py check CASE OUTDIR [LOG]   reads OUTDIR/LOG.log, exits 1 on any failed check
       eq_model.py known CASE            prints the known-issue line of CASE
       eq_model.py same LOG LOG          exits 1 unless both logs hold the same output stream

The combine case needs the two-branch build (MSH_ANTENNAS=2).

The random case takes its seed from EQ_RANDOM_SEED when that is set (default 11).
"""

import sys

import os

import numpy as np

CE_W = int(os.environ.get("MSH_CE_W", "12"))
ANTENNAS = 2
WEIGHT_ONE = 1 << 15
OUT_IQ_W = 16
CSI_W = 8
CSI_SHIFT = 2 * CE_W - 8
OUT_FRAC = 11
CSI_SCALE = 0x0014
CE_MAX = (1 << (CE_W - 1)) - 1
OUT_MAX = (1 << (OUT_IQ_W - 1)) - 1
# Output error bound in LSBs: rounding plus the reciprocal's relative error of 2^-13
RECIP_REL_BOUND = 2.0 ** -13


def carriers(rng, count, pilot_every=12):
    rows = []
    for k in range(count):
        kind = rng.integers(0, 10)
        if kind == 0:
            h = complex(rng.integers(-3, 4), rng.integers(-3, 4))
        elif kind == 1:
            h = complex(rng.integers(-CE_MAX, CE_MAX), rng.integers(-CE_MAX, CE_MAX))
        else:
            scale = 2.0 ** rng.uniform(2, 10)
            h = complex(round(rng.standard_normal() * scale), round(rng.standard_normal() * scale))
        h = complex(np.clip(h.real, -CE_MAX - 1, CE_MAX), np.clip(h.imag, -CE_MAX - 1, CE_MAX))
        pilot = k % pilot_every == 0
        x = (4.0 / 3.0) * rng.choice([-1, 1]) if pilot else \
            complex(rng.choice([-1, 1]), rng.choice([-1, 1])) / np.sqrt(2)
        y = h * x + complex(rng.standard_normal(), rng.standard_normal()) * 0.5
        if kind == 2:
            y = complex(rng.integers(-CE_MAX, CE_MAX), rng.integers(-CE_MAX, CE_MAX))
        y = complex(int(np.clip(round(y.real), -CE_MAX - 1, CE_MAX)),
                    int(np.clip(round(y.imag), -CE_MAX - 1, CE_MAX)))
        flags = (int(pilot) << 5) | (int(k % 31 == 7) << 4) | (int(k % 47 == 5) << 3) \
            | (int(k == 0) << 2) | (int(k == count - 1) << 1)
        valid = 0 if rng.integers(0, 50) == 0 else 1
        rows.append((k, int(y.real), int(y.imag), int(h.real), int(h.imag), flags, valid))
    return rows


def null_carriers(rng, count):
    """Carriers in a deep fade: |H| of at most 8.5 LSB and noise of 40 LSB per part, the noise of
    a 25 dB channel at the 14-bit format's unit magnitude, so the quotients are large and part
    of them saturate."""
    noise = 40.0
    rows = []
    for k in range(count):
        h = complex(rng.integers(-6, 7), rng.integers(-6, 7))
        x = complex(rng.choice([-1, 1]), rng.choice([-1, 1])) / np.sqrt(2)
        y = h * x + complex(rng.standard_normal(), rng.standard_normal()) * noise
        y = complex(int(np.clip(round(y.real), -CE_MAX - 1, CE_MAX)),
                    int(np.clip(round(y.imag), -CE_MAX - 1, CE_MAX)))
        flags = (int(k == 0) << 2) | (int(k == count - 1) << 1)
        rows.append((k, int(y.real), int(y.imag), int(h.real), int(h.imag), flags, 1))
    return rows


def combine(terms):
    """D and M of the combiner over the valid terms (Y, H, G) of a carrier, as integers."""
    power = sum(g.real * h.real + g.imag * h.imag for y, h, g in terms)
    product = sum(y * g.conjugate() for y, h, g in terms)
    return int(power), int(product.real), int(product.imag)


def expected(row):
    """Z * 2^11, CSI, |Z| 2^11 and the sums D and M of a carrier. A carrier of the combine case
    carries its valid terms as an eighth field."""
    if len(row) > 7:
        terms = row[7]
    else:
        k, yre, yim, hre, him, flags, valid = row
        terms = [(complex(yre, yim), complex(hre, him), complex(hre, him))] if valid else []
    power, m_re, m_im = combine(terms)
    if not terms or power == 0:
        return 0.0, 0.0, 0, 0.0, (power, m_re, m_im)
    z = complex(m_re, m_im) / power * 2 ** OUT_FRAC
    csi = min((1 << CSI_W) - 1, (power * CSI_SCALE) >> CSI_SHIFT)
    return z.real, z.imag, csi, abs(z), (power, m_re, m_im)


def weigh(h, weight):
    """Weighted estimate of the Carrier path chapter where no target turn is active:
    round(w H / 2^15) per part, half up."""
    return complex(*((int(part) * weight + (1 << 14)) >> 15 for part in (h.real, h.imag)))


def combined_carriers(rng, count, mask, weights):
    """Carriers of two branches with different channels. Each row has the testbench's fields of
    every branch and, last, the valid terms: branches that send with a weight above zero and a
    valid estimate."""
    rows = []
    for k in range(count):
        x = complex(rng.choice([-1, 1]), rng.choice([-1, 1])) / np.sqrt(2)
        kind = rng.integers(0, 12)
        branches, terms = [], []
        for branch in range(ANTENNAS):
            scale = 2.0 ** rng.uniform(2, 10) * (1.0 if branch == 0 else 0.5)
            h = complex(round(rng.standard_normal() * scale), round(rng.standard_normal() * scale))
            if kind == 0:
                # a deep fade on both branches: D = 0 or a few LSB
                h = complex(rng.integers(-1, 2), rng.integers(-1, 2))
            elif kind == 1:
                # both branches at the format's limit, where D and M need their extra bit
                h = complex(-CE_MAX - 1, -CE_MAX - 1)
            h = complex(np.clip(h.real, -CE_MAX - 1, CE_MAX), np.clip(h.imag, -CE_MAX - 1, CE_MAX))
            y = h * x + complex(rng.standard_normal(), rng.standard_normal()) * 2.0
            if kind == 1:
                y = complex(-CE_MAX - 1, -CE_MAX - 1)
            y = complex(int(np.clip(round(y.real), -CE_MAX - 1, CE_MAX)),
                        int(np.clip(round(y.imag), -CE_MAX - 1, CE_MAX)))
            # a branch that must not count carries G = H, so that a wrong term shows
            g = weigh(h, weights[branch]) if weights[branch] > 0 else h
            valid = 0 if (kind == 2 or rng.integers(0, 15) == 0) else 1
            branches.append((int(y.real), int(y.imag), int(h.real), int(h.imag), int(g.real),
                             int(g.imag), valid))
            if (mask >> branch) & 1 and weights[branch] > 0 and valid:
                terms.append((y, h, g))
        flags = (int(k % 12 == 0) << 5) | (int(k % 31 == 7) << 4) | (int(k % 47 == 5) << 3) \
            | (int(k == 0) << 2) | (int(k == count - 1) << 1)
        rows.append((k, None, None, None, None, flags, None, terms, branches))
    return rows


def saturate(value):
    return max(-OUT_MAX - 1, min(OUT_MAX, int(np.floor(value + 0.5))))


# Failing cases, each with its reason
KNOWN_ISSUES = {}


# Scenarios: (name, list of steps)
def scenario(name):
    seeds = {"flow": 1, "backpressure": 2, "soft_reset": 3, "hard_reset": 4, "flush": 5,
             "null": 6, "cut": 7, "flush_tail": 8, "soft_release": 9, "busy_hold": 10,
             "random": int(os.environ.get("EQ_RANDOM_SEED", "11")), "combine": 12}
    rng = np.random.default_rng(seeds[name])
    steps, symbols = [], {}
    count = [0]

    def symbol(length, gap=20, cut=None, fade=False, flush_after_last=False, ready_at=None,
               events=None, branches=None):
        c = count[0]
        count[0] += 1
        if branches:
            mask, weights = branches
            steps.append("W %d %s" % (mask, " ".join(str(w) for w in weights)))
            rows = combined_carriers(rng, length, mask, weights)
            if any((mask >> b) & 1 and weights[b] > 0 for b in range(ANTENNAS)):
                symbols[c] = rows
        else:
            rows = null_carriers(rng, length) if fade else carriers(rng, length)
            symbols[c] = rows
        events = events or {}
        steps.append("S %d %d %d %d" % (c, c % 68, (c // 68) % 4, int(c % 3 != 0)))
        for i, row in enumerate(rows):
            if cut is not None and i == cut:
                return
            if ready_at is not None and i == ready_at[0]:
                steps.append("T %d" % ready_at[1])
            steps.extend(events.get(i, []))
            if branches:
                steps.append("N %d %d %s" % (row[0], row[5], " ".join(
                    " ".join(str(v) for v in b) for b in row[8])))
            else:
                steps.append("C %d %d %d %d %d %d %d" % row)
        steps.extend(events.get(length, []))
        if flush_after_last:
            steps.append("P")
        steps.append("E")
        steps.append("G %d" % gap)

    if name == "flow":
        steps.append("T 0")
        for _ in range(6):
            symbol(int(rng.integers(40, 300)))
        steps.append("T 4")
        for _ in range(6):
            symbol(int(rng.integers(40, 300)))
    elif name == "backpressure":
        for mode in (2, 3, 1, 2):
            steps.append("T %d" % mode)
            for _ in range(4):
                symbol(int(rng.integers(100, 400)), gap=int(rng.integers(1, 60)))
    elif name == "soft_reset":
        steps.append("T 3")
        symbol(200, cut=40)
        steps.append("K 40")
        symbol(150)
        steps.append("T 1")
        symbol(120)
        steps.append("T 3")
        symbol(30)
        steps.append("G 300")
        steps.append("K 30")
        steps.append("T 1")
        symbol(100)
    elif name == "flush":
        # Flush with the first beat of an open symbol presented: that beat and a closing beat
        # leave, the symbol behind is dropped, the stream resumes
        steps.append("T 3")
        symbol(30)
        symbol(25)
        steps.append("F 40")
        steps.append("T 1")
        symbol(60)
        steps.append("G 400")
        # Flush with a one-carrier symbol presented, which carries tlast: no closing beat
        steps.append("T 3")
        symbol(1)
        symbol(20)
        steps.append("F 40")
        steps.append("T 4")
        symbol(50)
    elif name == "null":
        steps.append("T 0")
        for _ in range(8):
            symbol(256, fade=True)
    elif name == "cut":
        # A symbol that ends before its last carrier, and one whose successor starts first: each
        # is closed with a truncated tlast beat, and the stream goes on whole
        steps.append("T 0")
        symbol(120, cut=50)
        steps.append("E")
        steps.append("G 20")
        symbol(80, cut=30)
        symbol(90)
    elif name == "flush_tail":
        # Flush in the clock after the last carrier went in, as after a drain timeout of 0 with
        # the delayed symbol's tail still in the datapath: only the presented beat and a closing
        # beat of symbol 0 may leave, and symbol 1 comes whole
        steps.append("T 0")
        symbol(60, flush_after_last=True, gap=200)
        symbol(40)
    elif name == "soft_release":
        # Soft reset that ends before the presented beat is taken; symbol 1 comes while tready is
        # still low and the downstream starts taking beats in its middle
        steps.append("T 3")
        symbol(40)
        steps.append("R 10")
        symbol(60, ready_at=(30, 1))
        symbol(30)
    elif name == "busy_hold":
        # Soft reset held on an empty output: eq_pwr_busy is the FIFO-not-empty flag
        steps.append("T 0")
        symbol(20, gap=100)
        steps.append("Z 200")
        symbol(20)
    elif name == "random":
        # Flushes, soft resets, hardware resets and tready changes at random carriers of random
        # symbols; two symbols after the last event must come whole
        def event():
            kind = rng.choice(["P", "Y", "H", "T"], p=[0.3, 0.3, 0.1, 0.3])
            if kind == "Y":
                return "Y %d" % rng.integers(1, 40)
            if kind == "H":
                return "H %d" % rng.integers(1, 6)
            if kind == "T":
                return "T %d" % rng.choice([0, 1, 2, 3, 4])
            return "P"
        steps.append("T 1")
        for _ in range(60):
            length = int(rng.integers(1, 160))
            events = {}
            for _ in range(int(rng.integers(0, 3))):
                events.setdefault(int(rng.integers(0, length + 1)), []).append(event())
            symbol(length, gap=int(rng.integers(1, 40)), events=events)
        steps.append("G 400")
        steps.append("T 1")
        symbol(100)
        symbol(80)
    elif name == "combine":
        # Two branches of different channels and weights, one of weight zero, either branch
        # alone, and symbols that no branch with a weight above zero sends, which are dropped
        steps.append("T 0")
        plan = [(3, (WEIGHT_ONE, 0x4000)), (3, (0x2000, WEIGHT_ONE)), (3, (WEIGHT_ONE, 0)),
                (2, (WEIGHT_ONE, WEIGHT_ONE)), (3, (0, 0)), (1, (0, WEIGHT_ONE)),
                (3, (int(rng.integers(1, WEIGHT_ONE)), WEIGHT_ONE)), (1, (WEIGHT_ONE, 0x1234)),
                (3, (WEIGHT_ONE, WEIGHT_ONE))]
        for mask, weights in plan:
            symbol(int(rng.integers(150, 300)), gap=40, branches=(mask, list(weights)))
        steps.append("W 1 %d %d" % (WEIGHT_ONE, WEIGHT_ONE))
    elif name == "hard_reset":
        steps.append("T 1")
        symbol(200, cut=120)
        steps.append("H 7")
        symbol(180)
        steps.append("T 2")
        symbol(150, cut=60)
        steps.append("H 3")
        symbol(90)
        steps.append("T 0")
        symbol(60)
    steps.append("Q")
    return steps, symbols


def check(name, outdir, log_name):
    _, symbols = scenario(name)
    failures = []
    received = []
    current = None
    truncates = 0
    resets = 0
    soft_resets = 0
    pulses = 0
    flushes = []
    busy_samples = []
    sums = []
    with open("%s/%s.log" % (outdir, log_name)) as log:
        for line in log:
            parts = line.split()
            if parts[0] == "X":
                truncates += 1
                continue
            if parts[0] in ("H",):
                resets += 1
                if current is not None:
                    current["reset_cut"] = True
                current = None
                continue
            if parts[0] == "K":
                soft_resets += 1
                continue
            if parts[0] == "P":
                pulses += 1
                continue
            if parts[0] == "L":
                continue
            if parts[0] == "M":
                sums.append(tuple(int(v) for v in parts[1:]))
                continue
            if parts[0] == "B":
                busy_samples.append(int(parts[1]))
                continue
            if parts[0] == "F":
                flushes.append({"before": len(received), "open": current is not None})
                continue
            if parts[0] == "D":
                flushes[-1]["beats"] = int(parts[1])
                flushes[-1]["after"] = len(received)
                continue
            values = [int(v) for v in parts[1:]]
            re, im, csi, index, tps, cont, scat, trunc, tag_valid, cnt, frame, sif, last = values
            if current is None:
                current = {"count": cnt, "beats": []}
                received.append(current)
            if cnt != current["count"]:
                failures.append("beat of symbol %d inside symbol %d" % (cnt, current["count"]))
            current["beats"].append(values)
            if last:
                current["closed"] = True
                current = None
    truncated_symbols = 0
    worst = 0.0
    saturated, in_range = 0, 0
    seen = set()
    for sym in received:
        c = sym["count"]
        if c not in symbols:
            failures.append("unknown symbol %d" % c)
            continue
        if c in seen:
            failures.append("symbol %d sent twice" % c)
        seen.add(c)
        rows = symbols[c]
        beats = sym["beats"]
        closed = sym.get("closed", False)
        cut = sym.get("reset_cut", False)
        if not closed and not cut:
            failures.append("symbol %d has no tlast" % c)
        tail_truncated = beats and beats[-1][7] == 1
        if tail_truncated:
            truncated_symbols += 1
            body = beats[:-1]
            closing = beats[-1]
            if closing[0] != 0 or closing[1] != 0 or closing[2] != 0:
                failures.append("closing beat of %d carries data" % c)
        else:
            body = beats
            if len(body) != len(rows) and not cut:
                failures.append("symbol %d has %d of %d carriers" % (c, len(body), len(rows)))
        for beat, row in zip(body, rows):
            re, im, csi, index, tps, cont, scat, trunc, tag_valid, cnt, frame, sif, last = beat
            k, flags = row[0], row[5]
            if trunc:
                failures.append("truncated flag inside symbol %d" % c)
            if index != k:
                failures.append("symbol %d index %d, expected %d" % (c, index, k))
                break
            if (scat, cont, tps) != ((flags >> 5) & 1, (flags >> 4) & 1, (flags >> 3) & 1):
                failures.append("symbol %d carrier %d flags" % (c, k))
            if last != ((flags >> 1) & 1):
                failures.append("symbol %d carrier %d tlast" % (c, k))
            if (frame, sif, tag_valid) != ((c // 68) % 4, c % 68, int(c % 3 != 0)):
                failures.append("symbol %d tags" % c)
            zr, zi, ecsi, mag, _ = expected(row)
            bound = 1.0 + (mag + 1) * RECIP_REL_BOUND
            for got, exact in ((re, zr), (im, zi)):
                if abs(exact) > OUT_MAX + 1:
                    saturated += 1
                    if got != saturate(exact):
                        failures.append("symbol %d carrier %d saturation %d for %.1f" % (
                            c, k, got, exact))
                else:
                    in_range += 1
                    worst = max(worst, abs(got - exact) - 0.5)
                    if abs(got - exact) > bound:
                        failures.append("symbol %d carrier %d I/Q %d for %.2f" % (c, k, got, exact))
            if csi != ecsi:
                failures.append("symbol %d carrier %d CSI %d, expected %d" % (c, k, csi, ecsi))
    if name in ("flow", "null"):
        if truncated_symbols or truncates:
            failures.append("truncation without backpressure")
        if len(received) != len(symbols):
            failures.append("%d symbols of %d" % (len(received), len(symbols)))
    # the fade case must reach both the saturation and the large unsaturated quotients
    if name == "null" and min(saturated, in_range) < (saturated + in_range) // 10:
        failures.append("fade case: %d saturated and %d in range" % (saturated, in_range))
    if name == "backpressure" and truncated_symbols == 0:
        failures.append("sustained backpressure never truncated")
    if name == "hard_reset" and (resets != 2 or not received or received[-1].get("reset_cut")
                                 or len(received[-1]["beats"]) != len(symbols[received[-1]["count"]])):
        failures.append("stream did not resume whole after the hardware resets")
    if name == "soft_reset" and truncated_symbols == 0:
        failures.append("soft reset closed no symbol")
    missing = len(symbols) - len(received)
    # Without a flush or reset every truncation is counted: closed symbols and those dropped whole
    if name in ("flow", "backpressure", "null") and truncates != truncated_symbols + missing:
        failures.append("truncate pulses %d for %d truncated and %d dropped symbols"
                        % (truncates, truncated_symbols, missing))
    # A soft reset that finds the output closed by the time it ends refuses no write, so only its
    # closing beats count
    if name == "soft_reset" and truncates != truncated_symbols:
        failures.append("truncate pulses %d for %d closing beats" % (truncates,
                                                                     truncated_symbols))
    # Every closing beat seen was counted, and no symbol is counted more than twice (a closing
    # beat for a full FIFO dropped by a flush that then closes the same symbol)
    if name == "random":
        cut_symbols = sum(1 for sym in received if sym.get("reset_cut"))
        not_whole = truncated_symbols + missing + cut_symbols
        if truncates < truncated_symbols or truncates > 2 * not_whole:
            failures.append("truncate pulses %d for %d closing beats and %d symbols not whole"
                            % (truncates, truncated_symbols, not_whole))
        last_two = [(sym["count"], len(sym["beats"]), sym["beats"][-1][7]) for sym in received[-2:]]
        tail = sorted(symbols)[-2:]
        if last_two != [(tail[0], 100, 0), (tail[1], 80, 0)]:
            failures.append("symbols after the last event %s, expected %s whole"
                            % (last_two, tail))
        if not (resets and soft_resets and pulses):
            failures.append("random case without every event kind: %d hardware resets, %d soft "
                            "resets, %d flushes" % (resets, soft_resets, pulses))
    if name == "cut":
        lengths = [(sym["count"], len(sym["beats"]), sym["beats"][-1][7]) for sym in received]
        if lengths != [(0, 51, 1), (1, 31, 1), (2, 90, 0)]:
            failures.append("symbols, beats and closing flags %s, expected "
                            "[(0, 51, 1), (1, 31, 1), (2, 90, 0)]" % lengths)
        if truncates != 2:
            failures.append("truncate pulses %d for 2 closed symbols" % truncates)
    if name == "flush_tail":
        # Symbol 0 keeps its presented beat and gets a closing beat, the tail still in the
        # datapath is dropped, and symbol 1 comes whole; the closing beat counts once
        shape = [(sym["count"], sym["beats"][-1][7]) for sym in received]
        if shape != [(0, 1), (1, 0)]:
            failures.append("symbols and closing flags %s, expected [(0, 1), (1, 0)]" % shape)
        if truncates != 1:
            failures.append("truncate pulses %d, expected 1" % truncates)
    if name == "soft_release":
        # Symbol 0 keeps its presented beat and is closed, symbol 1 meets the output while it
        # still closes the stream and is dropped whole, symbol 2 comes whole; two truncations
        shape = [(sym["count"], len(sym["beats"]), sym["beats"][-1][7]) for sym in received]
        if shape != [(0, 2, 1), (2, 30, 0)]:
            failures.append("symbols, beats and closing flags %s, expected [(0, 2, 1), (2, 30, 0)]"
                            % shape)
        if truncates != 2:
            failures.append("truncate pulses %d, expected 2" % truncates)
    if name == "combine":
        # Every symbol that a branch with a weight above zero sends leaves whole, the others are
        # dropped, and D and M of every carrier are those of its valid terms, bit for bit
        if [sym["count"] for sym in received] != sorted(symbols) or truncated_symbols or truncates:
            failures.append("symbols received %s, expected %s whole" % (
                [sym["count"] for sym in received], sorted(symbols)))
        wanted = [expected(row)[4] for c in sorted(symbols) for row in symbols[c]]
        if len(sums) != len(wanted):
            failures.append("%d carriers into the reciprocal, expected %d" % (len(sums),
                                                                             len(wanted)))
        wrong = [(index, got, exp) for index, (got, exp) in enumerate(zip(sums, wanted))
                 if got != exp]
        for index, got, exp in wrong[:5]:
            failures.append("carrier %d: D, M %s, expected %s" % (index, got, exp))
        terms = [len(row[7]) for c in symbols for row in symbols[c]]
        empty = sum(1 for c in symbols for row in symbols[c] if row[7] and expected(row)[4][0] == 0)
        print("combine: %d carriers with two terms, %d with one, %d with none, %d with D = 0 from "
              "valid terms, largest D %d" % (terms.count(2), terms.count(1), terms.count(0), empty,
                                             max(w[0] for w in wanted)))
        if min(terms.count(2), terms.count(1), terms.count(0)) == 0:
            failures.append("combine case without carriers of two, one and no valid terms")
        if max(w[0] for w in wanted) < (1 << (2 * CE_W)):
            failures.append("combine case never needs the extra bit of D")
    if name == "busy_hold":
        # eq_pwr_busy is low on an empty output held by the soft reset, and the stream runs after it
        if busy_samples != [0]:
            failures.append("eq_pwr_busy %s with the FIFO empty under soft reset, expected [0]"
                            % busy_samples)
        if [sym["count"] for sym in received] != [0, 1] or truncated_symbols or truncates:
            failures.append("stream around the held soft reset not whole")
    if name == "flush":
        # Symbols 0 and 3 are cut to their presented beat, 1 and 4 dropped, 2 and 5 whole
        counts = [sym["count"] for sym in received]
        if counts != [0, 2, 3, 5]:
            failures.append("symbols received %s, expected [0, 2, 3, 5]" % counts)
        else:
            lengths = [len(sym["beats"]) for sym in received]
            if lengths != [2, 60, 1, 50]:
                failures.append("beats per symbol %s, expected [2, 60, 1, 50]" % lengths)
            if received[0]["beats"][-1][7] != 1 or received[2]["beats"][-1][7] != 0:
                failures.append("closing beat after the flush wrong")
        if [f.get("beats") for f in flushes] != [2, 1]:
            failures.append("beats accepted before busy fell %s, expected [2, 1]"
                            % [f.get("beats") for f in flushes])
        # Only the first flush adds a closing beat, and the symbols behind are not counted
        if truncates != 1:
            failures.append("truncate pulses %d, expected 1" % truncates)
    print("%s: %d symbols received, %d truncated, %d truncate pulses, I/Q error beyond rounding "
          "%.3f LSB, %d of %d parts saturated" % (name, len(received), truncated_symbols,
                                                  truncates, worst, saturated,
                                                  saturated + in_range))
    if failures:
        for failure in failures[:20]:
            print("FAIL:", failure)
        sys.exit(1)
    print("PASS", name)


def stream(path):
    """Output beats, truncations, busy samples and flush counts of a log, without the sums."""
    with open(path) as log:
        return [line for line in log if not line.startswith("M ")]


def main():
    action, name = sys.argv[1:3]
    if action == "same":
        first, second = stream(name), stream(sys.argv[3])
        if first != second or not first:
            print("FAIL: %s and %s differ (%d and %d lines)" % (name, sys.argv[3], len(first),
                                                              len(second)))
            sys.exit(1)
        print("PASS same stream, %d lines: %s %s" % (len(first), name, sys.argv[3]))
        return
    if action == "known":
        print("KNOWN ISSUE %s: %s" % (name, KNOWN_ISSUES[name]))
        return
    outdir = sys.argv[3]
    log_name = sys.argv[4] if len(sys.argv) > 4 else name
    if action == "gen":
        steps, _ = scenario(name)
        with open("%s/%s.stim" % (outdir, name), "w") as out:
            out.write("\n".join(steps) + "\n")
    else:
        check(name, outdir, log_name)


if __name__ == "__main__":
    main()
