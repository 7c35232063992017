#!/usr/bin/env python3
"""Stimulus and expected results of the TPS decoder testbench, one command per line.

Each case streams DBPSK-modulated TPS words through a channel with a random gain and phase per
carrier, a random common phase per symbol, window moves and noise, and the reference decoder in
tps_model.py gives the events, word and frame position expected after every tracked symbol.
"""

import argparse

import numpy as np

import tps_model as tm

CE_MAX = 2047
MODES = {"2K": (0, 2048, 1705, 17), "8K": (2, 8192, 6817, 68)}
AMPLITUDE = 420.0
NOISE = 45.0
OTHER_CARRIERS = 12
# Symbols a provisional lock on a false sync word can last (doc/tps.rst, Fast decode)
FALSE_LOCK_LIMIT = 50
# Clocks from a symbol end to a start pulse that must fall inside the frame-end check of the
# symbol's bit: the bit comes 12 clocks after the end and the check takes about 70 more
CHECK_GAP = 40


def tps_list(mode):
    _, _, carriers, count = MODES[mode]
    rng = np.random.default_rng(68 + count)
    edges = np.linspace(2, carriers - 3, count + 1)
    picks = []
    for s in range(count):
        candidates = [k for k in range(int(edges[s]), int(edges[s + 1])) if k % 3]
        picks.append(int(rng.choice(candidates)))
    return picks


class Case:
    """One stream: symbol A (t = 0) and A+1 are search walks, A+2 is the first tracked symbol."""

    def __init__(self, name, mode="2K", start=0, symbols=120, seed=1, info=None, seeded=True,
                 poly=tm.DVBT_POLY, loss=4, bound=False, run_after_lock=None, false_lock=False):
        self.name = name
        # the stream holds a false sync word that the search must meet before a true one
        self.false_lock = false_lock
        self.mode = mode
        self.start = start
        self.symbols = symbols
        self.rng = np.random.default_rng(seed)
        self.info = info or (lambda instance: {"cell_id": 0x3C5A})
        self.seeded = seeded
        self.poly = poly
        self.loss = loss
        self.bound = bound
        self.run_after_lock = run_after_lock
        self.flips = set()  # (frame instance, bit position)
        self.timed = True  # the first lock enters the lock-time figures
        self.bad_sync = set()  # frame instances sent with a wrong sync word
        self.resets = {}  # tracked symbol t -> "mid" (inside the symbol) or "start"
        self.restarts = set()  # t: start pulse and seed before symbol t
        # t -> symbols of acquisition: a lock loss before symbol t restarts the decoder, the search
        # walks of the new acquisition follow, and the start with its seed comes after them
        self.lock_losses = {}
        self.drops = set()  # tracked symbols the sequencer never sends (FFT overrun)
        # warm wakes: tracked symbol t -> symbols asleep before it. The core is reset through
        # sleep and t starts with the retained word, lock and frame offset
        self.sleeps = {}
        self.slips = {}  # t -> symbols the keeper's count is off from t on
        self.restart_inside = False  # the start pulse comes inside symbol t-1, after a TPS carrier
        # t: the start pulse and seed come CHECK_GAP clocks after the end of symbol t-1, while the
        # frame-end codeword of its bit is checked
        self.check_restarts = set()
        # tracked symbol of the first lock, which must be a frame-end lock, or None
        self.frame_end_at = None
        # a failed frame-end check comes before the first lock
        self.frame_end_fails = False
        # tracked symbol of a frame-end lock that follows a provisional lock ended by a sync loss,
        # and a later syndrome event that keeps it, or None
        self.relock_at = None
        self.boost = set()  # (t, i): TPS carrier i of symbol t at full scale, same phase
        self.lines = []
        # Two-branch build: each branch's level, and per symbol and branch what it carries
        # ("signal", "noise" only, "garbage" or a "flip"ped signal whose every differential bit is
        # inverted), its valid bit and whether it is in service
        self.branches = 1
        self.levels = [1.0]
        self.kind = lambda t, a: "signal"
        self.valid = lambda t, a: True
        self.service = lambda t, a: True

    def word(self, instance):
        bits = tm.make_word(instance % 4, self.info(instance), self.poly)
        if instance in self.bad_sync:
            bits[1:17] = [0] * 16
        for f, position in self.flips:
            if f == instance:
                bits[position] ^= 1
        return bits

    def build(self):
        mode_code, n_fft, carriers, _ = MODES[self.mode]
        tps = tps_list(self.mode)
        w = tm.prbs_bits(carriers)
        sign = np.array([1 - 2 * w[k] for k in tps], dtype=float)
        centre = (carriers - 1) // 2
        offset = int(self.rng.integers(-30, 31))
        bins = np.array([k - centre + offset for k in tps])
        gain = self.rng.uniform(0.6, 1.3, len(tps)) * np.exp(2j * np.pi * self.rng.random(len(tps)))
        count0 = int(self.rng.integers(0, tm.SUPERFRAME))
        # every other branch has its own channel
        gains = [gain] + [self.rng.uniform(0.6, 1.3, len(tps))
                          * np.exp(2j * np.pi * self.rng.random(len(tps)))
                          for _ in range(1, self.branches)]
        branches = range(self.branches)
        total = self.symbols + 2
        words = {}
        asleep = {t - n for t, length in self.sleeps.items() for n in range(1, length + 1)}
        acquiring = {t + n for t, length in self.lock_losses.items() for n in range(length)}

        # transmitted TPS values and window positions
        window = np.zeros(total, dtype=int)
        restarts = self.restarts | self.check_restarts
        frozen = {0, 1, 2} | {t for r in restarts for t in (r - 2, r - 1, r)} | {
            t for r, length in self.lock_losses.items() for t in range(r, r + length + 1)}
        for t in range(1, total):
            move = 0
            if t not in frozen and self.rng.random() < 0.15:
                move = int(self.rng.choice([-3, -2, -1, 1, 2, 3]))
            window[t] = window[t - 1] + move
        received = []
        truth = []
        for t in range(total):
            absolute = self.start + t
            instance, l = divmod(absolute, tm.FRAME_SYMBOLS)
            if instance not in words:
                words[instance] = self.word(instance)
            bits = words[instance]
            state = (-1) ** (sum(bits[1:l + 1]) % 2)
            value = sign * state
            phase = self.rng.uniform(-0.5, 0.5)
            count = len(tps)
            per_branch = []
            for a in branches:
                kind = self.kind(t, a)
                y = AMPLITUDE * self.levels[a] * gains[a] * value * np.exp(1j * phase) \
                    * np.exp(2j * np.pi * bins * window[t] / n_fft)
                if kind == "flip":
                    y = y * (-1) ** t
                elif kind == "noise":
                    # noise alone at the level the AGC gives the signal
                    y = AMPLITUDE * self.levels[a] / np.sqrt(2) * (
                        self.rng.standard_normal(count) + 1j * self.rng.standard_normal(count))
                elif kind == "garbage":
                    y = self.rng.uniform(-CE_MAX, CE_MAX, count) \
                        + 1j * self.rng.uniform(-CE_MAX, CE_MAX, count)
                y += NOISE * (self.rng.standard_normal(count) + 1j * self.rng.standard_normal(count))
                for u, i in self.boost:
                    if u == t:
                        y[i] = y[i] / abs(y[i]) * CE_MAX * np.sqrt(2)
                q = np.clip(np.round(y.real), -CE_MAX, CE_MAX) + 1j * np.clip(
                    np.round(y.imag), -CE_MAX, CE_MAX)
                per_branch.append(q)
            received.append(per_branch if self.branches > 1 else per_branch[0])
            truth.append(bits[l] if l else None)

        def value(t, a):
            return received[t][a] if self.branches > 1 else received[t]

        def counted(t, a, seeded_previous):
            """A branch counts when in service and captured now and in the symbol before; the
            seed holds the branches in service when it was sent."""
            if self.branches == 1:
                return True
            previous = self.service(t - 1, a) if seeded_previous else self.valid(t - 1, a)
            return self.service(t, a) and self.valid(t, a) and previous

        def decide(t, seeded_previous=False):
            metric = 0.0
            terms = 0
            for a in branches:
                if not counted(t, a, seeded_previous):
                    continue
                current = sign * value(t, a)
                previous = sign * value(t - 1, a) * np.exp(
                    2j * np.pi * bins * (window[t] - window[t - 1]) / n_fft)
                metric += np.sum((current * np.conj(previous)).real)
                terms += 1
            if terms == 0:
                return None
            bit = int(metric < 0)
            if truth[t] is not None and bit != truth[t]:
                raise RuntimeError(f"{self.name}: noise flipped the bit of symbol {t}")
            return bit

        def search_bit(t):
            """The tracking unit's seed bit, from the search products of the branches in
            service."""
            if self.branches == 1:
                return decide(t)
            saved = self.valid
            self.valid = lambda u, a: self.service(t, a)
            bit = decide(t)
            self.valid = saved
            return bit

        def pairs(t, i):
            return " ".join(f"{int(value(t, a)[i].real)} {int(value(t, a)[i].imag)}"
                            for a in branches)

        # stimulus and expected results
        out = self.lines
        out.append(f"C {self.name}")
        out.append(f"P {mode_code} {self.poly} {self.loss} 1")
        out.append("R")
        decoder = tm.Decoder(self.poly, self.loss)
        slip = [sum(v for u, v in self.slips.items() if u <= t) for t in range(total)]
        counts = [(count0 + t + slip[t]) % tm.SUPERFRAME for t in range(total)]

        def symbol(t, search, reset_mid=False, start_inside=False, gap=0):
            if self.branches > 1:
                out.append("B " + " ".join(f"{int(self.valid(t, a))} {int(self.service(t, a))}"
                                           for a in branches))
            out.append(f"Y {counts[t]} {window[t] % 65536} {int(search)}")
            others = sorted(self.rng.choice(carriers, OTHER_CARRIERS, replace=False))
            rows = [(k, True, i) for i, k in enumerate(tps)] + [(int(k), False, 0) for k in others
                                                                  if k not in tps]
            rows.sort()
            for n, (k, is_tps, i) in enumerate(rows):
                if reset_mid and n == len(rows) // 2:
                    out.append("R")
                if is_tps:
                    text = pairs(t, i)
                    flag = int(is_tps)
                else:
                    re, im = self.rng.integers(-900, 900, 2)
                    text = f"{int(re)} {int(im)}"
                    for _ in range(1, self.branches):
                        re, im = self.rng.integers(-900, 900, 2)
                        text += f" {int(re)} {int(im)}"
                    # a search walk flags nothing, but TPS flags there must be ignored too
                    flag = int(search and self.rng.random() < 0.3)
                out.append(f"K {text} {k - centre + offset} {flag} {w[k]}")
                if start_inside and is_tps:
                    out.append("S")
                    start_inside = False
            out.append("Z")
            if gap:
                out.append(f"G {gap}")

        def expect(t, events):
            lock = int(decoder.locked)
            sym, frame = decoder.position() if lock else (0, 0)
            word = tm.word_value(decoder.word)
            offset_value = decoder.offset if lock else 0
            # the first lock after a start is timed: 1 checks the limit, 2 reports an unseeded start
            bound = 0
            if events["lock"] == 1 and not self.locked_since_start:
                self.locked_since_start = True
                if self.timed:
                    bound = (1 if self.bound else 0) if self.seeded else 2
            out.append(f"X {t} {events['lock']} {events['syndrome']} {events['change']} "
                       f"{events['loss']} {lock} {word:017x} {offset_value} {sym} {frame} {bound}")

        def start(t):
            if not (self.restart_inside and t in self.restarts):
                out.append("S")
            self.locked_since_start = False
            if self.seeded:
                for i in range(len(tps)):
                    last = int(i == len(tps) - 1)
                    bit = search_bit(t - 1) if last else 0
                    out.append(f"D {pairs(t - 1, i)} {bins[i]} 1 {w[tps[i]]} {last} {bit}")
                events = decoder.step(counts[t - 1], search_bit(t - 1))
                assert not any(events.values())

        symbol(0, True)
        symbol(1, True)
        decoder.restart()
        start(2)
        first = 2
        self.lock_symbol = None
        self.false_symbols = 0
        self.false_run = 0
        stop = total
        provisional_lost = kept_syndrome = False
        for t in range(2, total):
            if t >= stop:
                break
            if t in asleep:
                continue
            if t in self.lock_losses:
                # the receiver goes back to acquisition: the decoder restarts without a seed
                out.append("S")
                decoder.index = max(decoder.index, t - 1)
                decoder.restart()
                self.locked_since_start = True
            if t in acquiring:
                symbol(t, True)
                expect(t, {"lock": 0, "syndrome": 0, "change": 0, "loss": 0})
                if t + 1 not in acquiring:
                    # acquisition complete: the new start and its seed before the next symbol
                    decoder.index = t - 1
                    decoder.restart()
                    start(t + 1)
                    first = t + 1
                continue
            if t in self.sleeps:
                # the power controller hands back what the decoder showed at sleep entry
                lock = int(decoder.locked)
                out.append("R")
                out.append(f"U {tm.word_value(decoder.word):017x} {lock} "
                           f"{decoder.offset if lock else 0}")
                decoder.resume(decoder.word, decoder.locked, decoder.offset if lock else 0,
                               counts[t])
                self.locked_since_start = True
                first = t
            if self.resets.get(t) == "mid":
                decoder = tm.Decoder(self.poly, self.loss)
                decoder.index = t - 1
                symbol(t, False, reset_mid=True)
                expect(t, {"lock": 0, "syndrome": 0, "change": 0, "loss": 0})
                first = None
                continue
            if t in self.restarts:
                if self.resets.get(t) == "start":
                    out.append("R")
                    decoder = tm.Decoder(self.poly, self.loss)
                    decoder.index = t - 2
                decoder.index = max(decoder.index, t - 2)
                decoder.restart()
                start(t)
                first = t
            if t in self.drops:
                # the count moves on, so the next symbol has no consecutive previous one
                out.append("W")
                events = decoder.step(counts[t], None, present=False)
                assert not any(events.values()), f"{self.name}: event on a dropped symbol"
                continue
            check_restart = t + 1 in self.check_restarts
            symbol(t, False, start_inside=self.restart_inside and t + 1 in self.restarts,
                   gap=CHECK_GAP if check_restart else 0)
            if first is None:
                expect(t, {"lock": 0, "syndrome": 0, "change": 0, "loss": 0})
                continue
            fresh = t in self.sleeps or (t == first and not self.seeded)
            bit = decide(t, t == first) if (not fresh and t - 1 not in self.drops) else None
            provisional_before = decoder.locked and decoder.provisional
            events = decoder.step(counts[t], bit, interrupted=check_restart)
            if check_restart:
                decoder.restart()
                start(t + 1)
                first = t + 1
            if events["lock"] and self.lock_symbol is None and self.frame_end_at is not None:
                if decoder.frame_end_locks != 1 or t != self.frame_end_at:
                    raise RuntimeError(f"{self.name}: first lock at {t}, not a frame-end lock at "
                                       f"{self.frame_end_at}")
            if events["lock"] and self.lock_symbol is None and self.frame_end_fails:
                if not decoder.frame_end_failed:
                    raise RuntimeError(f"{self.name}: no failed frame-end check before the lock")
            if self.relock_at is not None:
                if events["loss"] and provisional_before:
                    provisional_lost = True
                if t == self.relock_at and not (events["lock"] and provisional_lost
                                                and decoder.frame_end_locks == 1
                                                and not decoder.provisional):
                    raise RuntimeError(f"{self.name}: no frame-end lock at {t} after a lost "
                                       f"provisional lock")
                if t > self.relock_at and events["syndrome"] and decoder.locked:
                    kept_syndrome = True
            expect(t, events)
            self.check_word(decoder, words)
            if events["lock"] and decoder.word in words.values():
                if self.lock_symbol is None:
                    self.lock_symbol = t
                if self.run_after_lock is not None:
                    stop = min(stop, t + self.run_after_lock)
        if self.bound and self.lock_symbol is None:
            raise RuntimeError(f"{self.name}: the model never locked")
        if self.relock_at is not None and not kept_syndrome:
            raise RuntimeError(f"{self.name}: no syndrome event kept the frame-end lock")
        if self.check_restarts and decoder.frame_end_dropped != len(self.check_restarts):
            raise RuntimeError(f"{self.name}: a restart met no frame-end check that would lock")
        if self.false_lock and (decoder.refused + decoder.dropped == 0 or self.lock_symbol is None):
            raise RuntimeError(f"{self.name}: no false sync word followed by a true lock")
        # the testbench judges every locked word against the transmitted ones
        sent = sorted({tm.word_value(bits) for bits in words.values()})
        out.insert(out.index(f"C {self.name}") + 1,
                   "V " + " ".join([str(len(sent))] + [f"{v:017x}" for v in sent]))
        out.append("E")
        return out

    def check_word(self, decoder, words):
        """A locked word of the model is a transmitted one, or a false word on a provisional lock
        that the first codeword drops (a check of the model itself)."""
        if not decoder.locked or decoder.word in words.values():
            self.false_run = 0
            return
        if not decoder.provisional:
            raise RuntimeError(f"{self.name}: model word matches no transmitted word")
        self.false_symbols += 1
        self.false_run += 1
        if self.false_run > FALSE_LOCK_LIMIT:
            raise RuntimeError(f"{self.name}: false lock longer than {FALSE_LOCK_LIMIT} symbols")



def cases(seed):
    rng = np.random.default_rng(seed)
    result = []

    # every start position in the frame, seeded as the architecture starts, and the same streams
    # again without the seed to show what it gains
    for l in range(tm.FRAME_SYMBOLS):
        frame = int(rng.integers(0, 4))
        cell = int(rng.integers(0, 65536))
        mode = "2K" if l % 2 == 0 else "8K"
        for seeded in (True, False):
            name = f"sweep_{l:02d}" if seeded else f"sweep_unseeded_{l:02d}"
            c = Case(name, mode, frame * 68 + l, symbols=175, seed=seed * 1000 + l,
                     info=lambda i, cell=cell: {"cell_id": cell, "constellation": 2},
                     bound=seeded, seeded=seeded, run_after_lock=72)
            result.append(c)

    # start one symbol after the sync word, seeded and from the first tracked symbol
    result.append(Case("after_sync_seeded", "2K", 68 + 17, symbols=120, seed=seed + 11, bound=True,
                       run_after_lock=72))
    result.append(Case("after_sync_unseeded", "8K", 68 + 17, symbols=120, seed=seed + 12,
                       seeded=False, run_after_lock=72))
    result.append(Case("worst_unseeded", "2K", 67, symbols=160, seed=seed + 13, seeded=False,
                       run_after_lock=72))

    # first bit at s2, seeded (A at s1) and unseeded (A at s67 of the frame before): no whole
    # sync word in the frame, which locks on its own codeword at the bit of s67
    c = Case("frame_end_seeded", "2K", 68 + 1, symbols=150, seed=seed + 14, bound=True,
             run_after_lock=72)
    c.frame_end_at = 66
    result.append(c)
    c = Case("frame_end_unseeded", "8K", 2 * 68 + 67, symbols=150, seed=seed + 15, seeded=False,
             run_after_lock=72)
    c.frame_end_at = 68
    result.append(c)

    # the same starts with one of s17 to s67 of that frame received wrong: the frame-end check
    # fails without a syndrome event, and the next sync word, whose frame before fails too, is
    # refused, so the lock waits for a later frame. A received error is outside the start-position
    # bound, so these locks are not held to it.
    flip_rng = np.random.default_rng(seed + 16)
    info_bits = [i for i in range(17, 54) if i not in (23, 24)]
    flips = [("s24", "2K", True, 24), ("info", "8K", False, int(flip_rng.choice(info_bits))),
             ("parity", "2K", True, int(flip_rng.integers(54, 68)))]
    for label, mode, seeded, position in flips:
        start = 2 * 68 + 1 if seeded else 2 * 68 - 1
        c = Case(f"frame_end_flip_{label}", mode, start, symbols=4 * 68, seed=seed + 17 + position,
                 seeded=seeded)
        c.flips = {(2, position)}
        c.timed = False
        c.frame_end_fails = True
        result.append(c)

    # a restart while the frame-end codeword of a first bit at s2 is checked: no lock
    c = Case("frame_end_restart", "2K", 68 + 1, symbols=3 * 68, seed=seed + 18)
    c.check_restarts = {67}
    result.append(c)

    # frame-end lock, then tracking: sync words checked at s16, the constellation changed from
    # frame instance 2 and the high cell byte from 4, an information bit of instance 3 received
    # wrong, with loss count 1
    def tracked(i):
        return {"cell_id": 0x6B21 if i < 4 else 0xB421, "constellation": 1 if i < 2 else 2}
    c = Case("frame_end_tracking", "2K", 1, symbols=7 * 68, seed=seed + 19, info=tracked, loss=1)
    c.frame_end_at = 66
    c.flips = {(3, 45)}
    result.append(c)

    # loss count 1 and an unseeded first bit at s1 of frame 0: the sync word locks provisionally,
    # s60 of frame 0 is dropped so its codeword is never checked, and a wrong s10 in frame 1 loses
    # the lock. The bit of s1 in frame 2 is missing (s0 dropped), so that frame locks on its own
    # codeword at s67, and a wrong s30 in frame 3 must give a syndrome event that keeps the lock.
    # The received errors put the case outside the start-position bound.
    c = Case("provisional_then_frame_end", "2K", 4 * 68 - 2, symbols=5 * 68, seed=seed + 106,
             seeded=False, loss=1)
    c.drops = {4 * 68 + 60 - c.start, 6 * 68 - c.start}
    c.flips = {(5, 10), (7, 30)}
    c.relock_at = 6 * 68 + 67 - c.start
    result.append(c)

    # cell identifier 0x12A5: word of frame 2 at lock, then frames 3, 4 and 1; no change events
    cell = lambda i: {"cell_id": 0x12A5}
    result.append(Case("cell_id_frame2", "2K", 68 + 2, symbols=5 * 68, seed=seed + 21, info=cell,
                       bound=True))
    # first bit at s44 of frame 1: its cell byte is half stored and must not be used
    result.append(Case("cell_id_partial", "8K", 43, symbols=4 * 68, seed=seed + 22, info=cell,
                       bound=True))

    # syndrome: one information bit and one parity bit received wrong in two frames
    c = Case("syndrome", "2K", 30, symbols=6 * 68, seed=seed + 31)
    c.flips = {(2, 30), (4, 60)}
    result.append(c)

    # field change: constellation from frame instance 3, high cell byte from instance 5
    def changing(i):
        return {"cell_id": 0x4321 if i < 5 else 0x9921, "constellation": 1 if i < 3 else 2}
    c = Case("field_change", "8K", 10, symbols=7 * 68, seed=seed + 41, info=changing)
    c.restarts = {4 * 68 + 20}
    result.append(c)

    # sync loss after three missed sync words, then a new lock
    c = Case("sync_loss", "2K", 50, symbols=9 * 68, seed=seed + 51, loss=3)
    c.bad_sync = {3, 4, 5, 6}
    result.append(c)

    # reset inside a symbol, a carrier in the first clock after it, later a start right after reset
    c = Case("reset", "2K", 5, symbols=5 * 68, seed=seed + 61)
    c.resets = {100: "mid", 130: "start"}
    c.restarts = {130}
    result.append(c)

    # dropped symbols, one before the lock and one after it
    c = Case("dropped", "8K", 120, symbols=4 * 68, seed=seed + 81)
    c.drops = {30, 140}
    result.append(c)

    # constellation (s25, s26) and guard (s36, s37) change from frame instance 4, the first of a
    # superframe. Started at s30 of instance 3, the word takes s17 to s30 from the new parameters
    # and the rest from the old, a word never sent, until the first codeword replaces it
    def boundary(i):
        return {"cell_id": 0x2C4D, "constellation": 1 if i < 4 else 2, "guard": 0 if i < 4 else 3}
    result.append(Case("mixed_boundary", "2K", 3 * 68 + 29, symbols=3 * 68, seed=seed + 84,
                       info=boundary))

    # a symbol dropped, and separately a restart, while the word after the sync is assembled
    c = Case("dropped_assembling", "2K", 68, symbols=3 * 68, seed=seed + 82)
    c.drops = {40}
    result.append(c)
    c = Case("restart_assembling", "8K", 68, symbols=3 * 68, seed=seed + 83)
    c.restarts = {40}
    result.append(c)

    # warm wake while locked after 37 symbols asleep, at s8, so that the first sync word after
    # the wake is incomplete and must decide nothing (a loss count of 1 would drop the lock on a
    # miss); the constellation changes during sleep
    def sleepy(i):
        return {"cell_id": 0x5A3C, "constellation": 1 if i < 3 else 2}
    c = Case("wake_locked", "2K", 25, symbols=340, seed=seed + 91, info=sleepy, loss=1)
    c.sleeps = {187: 37}
    result.append(c)

    # the keeper's count one symbol off after the wake: misses, sync loss after two, new lock
    c = Case("wake_slip", "8K", 64, symbols=400, seed=seed + 92, loss=2)
    c.sleeps = {170: 50}
    c.slips = {170: 1}
    result.append(c)

    # a restart, then sleep before the new lock: the wake keeps the word unlocked and searches
    c = Case("wake_unlocked", "2K", 10, symbols=300, seed=seed + 93)
    c.restarts = {150}
    c.sleeps = {190: 30}
    result.append(c)

    # wake while locked, then a cold start three symbols later (a failed warm check)
    c = Case("wake_cold", "8K", 60, symbols=300, seed=seed + 94)
    c.sleeps = {175: 45}
    c.restarts = {178}
    result.append(c)

    # another generator polynomial, programmed and used by the transmitter
    result.append(Case("other_poly", "2K", 200, symbols=3 * 68, seed=seed + 71, poly=0x2B1D))

    # 8K, 64-QAM, rate 2/3, GI 1/4, cell identifier 0x1603: s52 to s67 of frame 2 equal the
    # even sync word. Started at s19 of frame 2 the search meets it first and locks
    # provisionally, the first codeword drops the lock, and the next sync word gives the true one
    def false_info(i):
        return {"cell_id": 0x1603, "constellation": 2, "hierarchy": 0, "rate_hp": 1,
                "rate_lp": 0, "guard": 3, "mode": 1, "length": 0b011111, "dvbh": 0}
    result.append(Case("false_sync", "8K", 2 * 68 + 19, symbols=7 * 68, seed=seed + 102,
                       info=false_info, false_lock=True))
    # the same setting locked first, then a sync loss in frame 2 with loss count 1: the search
    # meets the false sync word with the frame before held whole and refuses it at once
    c = Case("false_sync_held", "2K", 60, symbols=7 * 68, seed=seed + 104, info=false_info, loss=1,
             false_lock=True)
    c.bad_sync = {2}
    result.append(c)

    # a start pulse inside a tracked symbol, one clock after its first TPS carrier, which is at
    # full scale in that symbol and the one before; s34 = 1 and s35 = 0
    c = Case("restart_inside", "2K", 5, symbols=2 * 68, seed=seed + 103)
    c.restarts = {30}
    c.restart_inside = True
    c.boost = {(28, 0), (29, 0)}
    result.append(c)

    # lock lost by the tracking unit: the decoder restarts, 9 symbols of acquisition pass with
    # search walks only, and the new start locks again
    c = Case("lock_loss", "8K", 40, symbols=4 * 68, seed=seed + 105)
    c.lock_losses = {120: 9}
    result.append(c)

    result += false_sweep(seed)
    return result


def two_branch(case, levels=(1.0, 0.5), kind=None, valid=None, service=None):
    case.branches = 2
    case.levels = list(levels)
    if kind:
        case.kind = kind
    if valid:
        case.valid = valid
    if service:
        case.service = service
    return case


def two_branch_cases(seed):
    """Cases of the two-branch build: the differential products of the branches in service are
    summed, so the bits, words and lock symbols are those of one branch."""
    result = []

    # different channels and levels, seeded, at four start positions of the sweep
    for l in (0, 16, 33, 67):
        mode = "2K" if l % 2 == 0 else "8K"
        result.append(two_branch(Case(f"two_levels_{l:02d}", mode, 68 + l, symbols=175,
                                      seed=seed * 3000 + l, bound=True, run_after_lock=72)))

    # branch 1 carries noise only at the signal's level and stays in service
    result.append(two_branch(Case("two_noise", "2K", 30, symbols=2 * 68, seed=seed + 201,
                                  bound=True), levels=(1.0, 1.0),
                             kind=lambda t, a: "noise" if a == 1 else "signal"))

    # branch 1 not captured (garbage on the stream) in 20 to 35, captured but not in service in
    # 36 to 45 with every bit inverted up to 44, and in service again from 46
    def join_kind(t, a):
        if a == 1 and 20 <= t <= 35:
            return "garbage"
        return "flip" if a == 1 and 36 <= t <= 44 else "signal"
    result.append(two_branch(Case("two_join", "8K", 5, symbols=2 * 68, seed=seed + 202),
                             levels=(0.7, 1.0), kind=join_kind,
                             valid=lambda t, a: a == 0 or not 20 <= t <= 35,
                             service=lambda t, a: a == 0 or not 20 <= t <= 45))

    # branch 1 in service but not captured in single symbols, with garbage on the stream: it
    # counts neither there nor in the symbol after
    gaps = {30, 45, 60, 75, 90, 105}
    result.append(two_branch(Case("two_gap", "2K", 12, symbols=2 * 68, seed=seed + 205),
                             levels=(0.5, 1.0),
                             kind=lambda t, a: "garbage" if a == 1 and t in gaps else "signal",
                             valid=lambda t, a: a == 0 or t not in gaps))

    # branch 0 leaves at 60 and carries garbage from then on
    result.append(two_branch(Case("two_leave", "2K", 40, symbols=2 * 68, seed=seed + 203),
                             kind=lambda t, a: "garbage" if a == 0 and t >= 60 else "signal",
                             valid=lambda t, a: a == 1 or t < 60,
                             service=lambda t, a: a == 1 or t < 60))

    # branch 1 alone, branch 0 never captured
    result.append(two_branch(Case("two_branch1_alone", "8K", 50, symbols=2 * 68,
                                  seed=seed + 204, bound=True),
                             kind=lambda t, a: "garbage" if a == 0 else "signal",
                             valid=lambda t, a: a == 1, service=lambda t, a: a == 1))
    return result


def superframe_bits(info, poly=tm.DVBT_POLY):
    """Differential bits of one superframe as the decoder sees them, s0 of frame 0 first. The bit
    of s0 compares the frame's reference with the last symbol of the frame before."""
    words = [tm.make_word(f, info, poly) for f in range(4)]
    bits = []
    for f in range(4):
        bits += [sum(words[f - 1][1:]) % 2] + words[f][1:]
    return bits


def false_syncs(info):
    """Superframe positions of the last bit of every sync word that is not at s1 to s16."""
    bits = superframe_bits(info)
    n = len(bits)
    return [p for p in range(n) if p % tm.FRAME_SYMBOLS != 16
            and [bits[(p - 15 + i) % n] for i in range(16)] in (tm.SYNC_EVEN, tm.SYNC_ODD)]


def random_info(rng):
    return {"cell_id": int(rng.integers(0, 65536)), "constellation": int(rng.integers(0, 3)),
            "hierarchy": int(rng.integers(0, 4)), "rate_hp": int(rng.integers(0, 5)),
            "rate_lp": int(rng.integers(0, 5)), "guard": int(rng.integers(0, 4)),
            "mode": int(rng.integers(0, 3)), "length": int(rng.choice([0b010111, 0b011111])),
            "dvbh": int(rng.integers(0, 4))}


def false_starts(p):
    """Symbols A whose first bit (A+1) leads the search to the false sync word ending at p before
    any true one: no true s1 to s16 lies whole between A+1 and p."""
    p += tm.SUPERFRAME
    true_last = max(t for t in range(16, p + 1, tm.FRAME_SYMBOLS))
    return list(range(true_last - 15, p - 15))


def false_sweep(seed, settings=8, starts=3):
    """TPS settings drawn until they hold a false sync word, each started where the search meets
    it first; the model checks that the false lock ends and a true one follows."""
    rng = np.random.default_rng(seed + 400)
    result = []
    while len(result) < settings * starts:
        info = random_info(rng)
        found = false_syncs(info)
        if not found:
            continue
        p = int(rng.choice(found))
        candidates = false_starts(p)
        if not candidates:
            continue
        n = len(result) // starts
        for a in rng.choice(candidates, min(starts, len(candidates)), replace=False):
            mode = "2K" if len(result) % 2 == 0 else "8K"
            result.append(Case(f"false_sweep_{n:02d}_{int(a) % tm.SUPERFRAME:03d}", mode,
                               int(a) % tm.SUPERFRAME + tm.SUPERFRAME, symbols=240,
                               seed=seed * 2000 + len(result), info=lambda i, info=info: info,
                               run_after_lock=40, false_lock=True))
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", default="")
    parser.add_argument("--branches", type=int, default=1)
    args = parser.parse_args()
    lines = []
    for case in (cases(args.seed) if args.branches == 1 else two_branch_cases(args.seed)):
        if args.only and not case.name.startswith(args.only):
            continue
        lines += case.build()
    lines.append("Q")
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
