#!/usr/bin/env python3
"""Write the crossing-pair tracker cases: one file per case, one clock per line, with the pair that
the reference model (pair_model.py) reports in that clock."""

import argparse
import os

import numpy as np

import pair_model as model

SIZES = {0: 2048, 1: 4096, 2: 8192}
RANDOM_SEEDS = 6
RANDOM_EXCURSIONS = 400
RESET_SEEDS = 2
WRAP_SEEDS = 2


class Case:
    """Clocks of one case, with the model's answer to each."""

    def __init__(self, mode):
        self.mode = mode
        self.size = SIZES[mode]
        self.tracker = model.PairTracker()
        self.lines = []

    def clock(self, reset=False, flush=False, seed=None, entry=None):
        if seed is not None:
            seed = (seed[0] % model.COUNT_MOD, seed[1], seed[2])
        if entry is not None:
            entry = (entry[0], entry[1], entry[2] % model.COUNT_MOD)
        hit, guard, pos, strong = self.tracker.step(self.size, reset, flush, seed, entry)
        seed_pos, seed_strong, seed_guard = seed if seed is not None else (0, False, 0)
        above, entry_strong, entry_pos = entry if entry is not None else (False, False, 0)
        fields = (reset, flush, seed is not None, seed_pos, seed_strong, seed_guard,
                  entry is not None, above, entry_strong, entry_pos, hit, guard, pos, strong)
        self.lines.append(" ".join(str(int(field)) for field in fields))
        return hit

    def excursion(self, rise, levels, width=5):
        """An excursion from rise: one entry a sample at the given levels (0 below the threshold,
        1 above, 2 strong), then an entry below at rise + width."""
        hits = 0
        for offset, level in enumerate(levels):
            hits += self.clock(entry=(level > 0, level > 1, (rise + offset) % model.COUNT_MOD))
        hits += self.clock(entry=(False, False, (rise + width) % model.COUNT_MOD))
        return hits

    def write(self, path):
        with open(path, "w") as handle:
            handle.write(f"mode {self.mode} clocks {len(self.lines)}\n")
            handle.write("\n".join(self.lines) + "\n")


def spacing(size, guard):
    return size + size // model.GUARD_DIVIDERS[guard]


def age_limit(size):
    return model.reach(size)


def started(origin, mode=0):
    """A case that starts with a flush and an entry below the threshold."""
    case = Case(mode)
    case.clock(flush=True)
    case.clock(entry=(False, False, origin))
    return case


def directed(origin):
    """Short cases, each aimed at one rule, with the positions starting from origin."""
    cases = {}
    size = SIZES[0]
    strong, weak = [2], [1]

    case = Case(0)
    case.clock(flush=True)
    case.clock(entry=(False, False, origin))
    case.excursion(origin + 10, strong)
    case.excursion(origin + 10 + spacing(size, 2), strong)
    cases["pair_strong"] = case

    case = Case(0)
    case.clock(flush=True)
    case.clock(entry=(False, False, origin))
    for index in range(3):
        case.excursion(origin + 10 + index * spacing(size, 0), weak)
    cases["pair_third_weak"] = case

    # a weak excursion followed closely by one that turns strong: the strong one takes the edge
    # over, so the next prefix pairs at its spacing (GI 1/32 here, not GI 1/16)
    case = Case(0)
    case.clock(flush=True)
    case.clock(entry=(False, False, origin))
    case.excursion(origin + 10, weak)
    case.excursion(origin + 10 + 5 + size // 32 - 1, [1, 2])
    case.excursion(origin + 10 + spacing(size, 1), strong)
    cases["pair_joined"] = case

    # a weak stray 55 samples ahead of a strong prefix: the prefix takes the stray's edge over
    # and pairs from its own crossing with the strong edge a GI 1/32 symbol back, and the next
    # prefix pairs at GI 1/32 rather than at the stray's spacing, which lies in the GI 1/16 window
    case = started(origin)
    case.excursion(origin + 10, strong)
    case.excursion(origin + 10 + spacing(size, 0) - 55, weak)
    case.excursion(origin + 10 + spacing(size, 0), strong)
    case.excursion(origin + 10 + 2 * spacing(size, 0), strong)
    cases["pair_takeover"] = case

    # the same with the joining prefix weak: the stray keeps the edge, so the next prefix lies at
    # the stray's GI 1/16 spacing and does not pair with the weak edge
    case = started(origin)
    case.excursion(origin + 10, strong)
    case.excursion(origin + 10 + spacing(size, 0) - 55, weak)
    case.excursion(origin + 10 + spacing(size, 0), weak)
    case.excursion(origin + 10 + 2 * spacing(size, 0), strong)
    cases["pair_join_weak"] = case

    # a strong excursion joining a strong edge leaves it where it is
    case = started(origin)
    case.excursion(origin + 10, strong)
    case.excursion(origin + 10 + 5 + size // 32 - 1, strong)
    case.excursion(origin + 10 + spacing(size, 2), strong)
    cases["pair_join_strong_edge"] = case

    # an excursion in progress at the start, then one a symbol later: no crossing of the first
    case = Case(0)
    case.clock(flush=True)
    case.excursion(origin, [2, 2])
    case.excursion(origin + spacing(size, 0), strong)
    cases["pair_start_inside"] = case

    # window edges of GI 1/8
    for name, offset in (("low_in", -size // 64), ("low_out", -size // 64 - 1),
                         ("high_in", size // 64 - 1), ("high_out", size // 64)):
        case = Case(0)
        case.clock(flush=True)
        case.clock(entry=(False, False, origin))
        case.excursion(origin + 10, strong)
        case.excursion(origin + 10 + spacing(size, 2) + offset, strong)
        cases[f"pair_window_{name}"] = case

    # a flush or a seed in the clock of a crossing that would pair: the crossing is dropped
    for name in ("flush", "seed"):
        case = Case(0)
        case.clock(flush=True)
        case.clock(entry=(False, False, origin))
        case.excursion(origin + 10, strong)
        case.clock(entry=(False, False, origin + 100))
        rise = (origin + 10 + spacing(size, 3)) % model.COUNT_MOD
        if name == "flush":
            case.clock(flush=True, entry=(True, True, rise))
        else:
            case.clock(seed=((origin + 50) % model.COUNT_MOD, True, 3), entry=(True, True, rise))
        case.clock(entry=(False, False, (rise + 5) % model.COUNT_MOD))
        cases[f"pair_{name}_same_clock"] = case

    # a seed, then a prefix a symbol later: pairs with the seed, which counts as a pair already,
    # so a weak crossing at the seed's guard pairs too
    case = Case(0)
    case.clock(flush=True)
    case.clock(seed=(origin, False, 2))
    case.clock(entry=(False, False, origin + 20))
    case.excursion(origin + spacing(size, 2), weak)
    cases["pair_seed_weak"] = case

    # an excursion rising right after a seed joins the seeded edge
    case = Case(0)
    case.clock(flush=True)
    case.clock(seed=(origin, False, 2))
    case.clock(entry=(False, False, origin + 20))
    case.excursion(origin + 20 + size // 32 - 1, strong)
    case.excursion(origin + spacing(size, 0), strong)
    case.excursion(origin + spacing(size, 2), strong)
    cases["pair_seed_join"] = case

    # an older strong edge exactly at the reach is too old to pair and is displaced ahead of a
    # newer weak edge, which then pairs as the third crossing at its spacing
    case = Case(0)
    case.clock(flush=True)
    case.clock(entry=(False, False, origin))
    case.excursion(origin + 1, weak)
    case.excursion(origin + 100, strong)
    case.excursion(origin + spacing(size, 0), weak)
    case.excursion(origin + 100 + size + size // 4 + size // 64, strong)
    case.excursion(origin + 2 * spacing(size, 0), weak)
    cases["pair_too_old"] = case

    # the same with the older strong edge one sample short of the age limit, which keeps it, and
    # one sample past it, which displaces it ahead of the weak edge
    for name, offset in (("below", -1), ("above", 1)):
        case = started(origin)
        case.excursion(origin + 1, weak)
        case.excursion(origin + 100, strong)
        case.excursion(origin + spacing(size, 0), weak)
        case.excursion(origin + 100 + age_limit(size) + offset, strong)
        case.excursion(origin + 2 * spacing(size, 0), weak)
        cases[f"pair_age_limit_{name}"] = case

    # weak prefixes at GI 1/4 with a stray crossing that pairs with the second one at GI 1/32:
    # the second prefix was paired at both spacings, so a third prefix at either one completes
    for name, guard in (("1_4", 3), ("1_32", 0)):
        case = started(origin)
        case.excursion(origin + 100, weak)
        case.excursion(origin + 560, weak)
        case.excursion(origin + 100 + spacing(size, 3), weak)
        case.excursion(origin + 100 + spacing(size, 3) + spacing(size, guard), weak)
        case.excursion(origin + 100 + spacing(size, 3) + spacing(size, guard) + spacing(size, 3),
                       weak)
        cases[f"pair_two_guards_{name}"] = case

    # displacement order among two young edges A (older) and B, by a crossing C that pairs with
    # neither, seen through a probe D that pairs only with the edge that should be kept
    case = started(origin)
    case.excursion(origin + 100, strong)
    case.excursion(origin + 400, weak)
    case.excursion(origin + 1000, strong)
    case.excursion(origin + 100 + spacing(size, 3), strong)
    cases["pair_evict_newer_weak"] = case

    case = started(origin)
    case.excursion(origin + 100, weak)
    case.excursion(origin + 400, strong)
    case.excursion(origin + 1000, strong)
    case.excursion(origin + 400 + spacing(size, 2), strong)
    cases["pair_evict_older_weak"] = case

    for name, probe in (("kept", 400 + spacing(size, 2)), ("gone", 100 + spacing(size, 3))):
        case = started(origin)
        case.excursion(origin + 100, strong)
        case.excursion(origin + 400, strong)
        case.excursion(origin + 1000, strong)
        case.excursion(origin + probe, strong)
        cases[f"pair_evict_both_strong_{name}"] = case

    case = started(origin)
    case.excursion(origin + 100, weak)
    case.excursion(origin + 100 + spacing(size, 0), weak)
    case.excursion(origin + 300 + spacing(size, 0), weak)
    case.excursion(origin + 100 + 2 * spacing(size, 0), weak)
    cases["pair_evict_both_weak"] = case

    # a stale strong edge goes ahead of a weak one, so the weak edge's chain survives
    case = started(origin)
    case.excursion(origin + 1, weak)
    case.excursion(origin + 100, strong)
    case.excursion(origin + 1 + spacing(size, 1), weak)
    case.excursion(origin + 100 + age_limit(size) + 40, strong)
    case.excursion(origin + 1 + 2 * spacing(size, 1), weak)
    cases["pair_evict_stale_first"] = case

    # a strong edge, the stream past it by the reach and on round the count, and a strong
    # crossing 2^24 + 2560 samples later, whose wrapped spacing is that of GI 1/4: no pair
    for name, joined in (("strong", False), ("join", True)):
        case = started(origin)
        case.excursion(origin + 10, strong)
        for passed in (3000, 1 << 22, 1 << 23, 3 << 22, model.COUNT_MOD + 2000):
            case.clock(entry=(False, False, (origin + 10 + passed) % model.COUNT_MOD))
        case.excursion(origin + 10 + model.COUNT_MOD + spacing(size, 3), weak if joined else strong)
        if joined:
            # the strong crossing that joins the new weak edge takes it over, and the aged edge,
            # a wrapped GI 1/4 symbol back, must not pair with it
            case.excursion(origin + 10 + model.COUNT_MOD + spacing(size, 3) + 5 + size // 32 - 1,
                           strong)
        cases[f"pair_count_wrap_{name}"] = case

    # a strong crossing 2^24 + 10 samples after the end of the last excursion starts an edge of
    # its own rather than joining, and a strong prefix one GI 1/4 symbol later pairs with it
    case = started(origin)
    case.excursion(origin + 10, strong)
    for passed in (3000, 1 << 22, 1 << 23, 3 << 22, model.COUNT_MOD - 100):
        case.clock(entry=(False, False, (origin + 15 + passed) % model.COUNT_MOD))
    case.excursion(origin + 15 + model.COUNT_MOD + 10, strong)
    case.excursion(origin + 15 + model.COUNT_MOD + 10 + spacing(size, 3), strong)
    cases["pair_count_wrap_no_join"] = case

    # a weak crossing on the last sample of the GI 1/4 window whose excursion ends past the
    # reach: the older strong edge is marked as aged only then, and a strong crossing that joins
    # the new weak edge takes it over and does not pair with the aged edge
    for name, gap in (("first", 1), ("later", size // 32 - 1)):
        case = started(origin)
        case.excursion(origin + 10, strong)
        rise = origin + 10 + age_limit(size) - 1
        case.excursion(rise, [1] * 5, width=5)
        if gap > 1:
            case.clock(entry=(False, False, rise + 5 + gap - 1))
        case.excursion(rise + 5 + gap, strong)
        cases[f"pair_aged_join_{name}"] = case

    # the same weak crossing after a chain of two weak prefixes at GI 1/4: the chain pairs it at
    # its excursion's end, although the stream is past the reach of the older edge by then
    case = started(origin)
    case.excursion(origin + 10, weak)
    case.excursion(origin + 10 + spacing(size, 3), weak)
    case.excursion(origin + 10 + spacing(size, 3) + age_limit(size) - 1, [1] * 7,
                   width=8)
    cases["pair_aged_pending"] = case

    # a seed, then a strong prefix at another guard's spacing, which pairs as two strong
    # crossings, and a weak one, which does not, until the next prefix chains at its own guard
    case = Case(0)
    case.clock(flush=True)
    case.clock(seed=(origin, True, 0))
    case.clock(entry=(False, False, origin + 20))
    case.excursion(origin + spacing(size, 3), strong)
    cases["pair_seed_strong"] = case

    case = Case(0)
    case.clock(flush=True)
    case.clock(seed=(origin, False, 0))
    case.clock(entry=(False, False, origin + 20))
    case.excursion(origin + spacing(size, 3), weak)
    case.excursion(origin + 2 * spacing(size, 3), weak)
    cases["pair_seed_other_guard"] = case

    # a reset in mid-traffic drops the kept edges and the clock's entry, and the entry in the
    # first clock after it belongs to an excursion already in progress
    case = started(origin)
    case.excursion(origin + 10, strong)
    case.clock(entry=(False, False, origin + 100))
    rise = origin + 10 + spacing(size, 1)
    case.clock(reset=True, entry=(True, True, rise))
    case.clock(entry=(False, False, rise + 5))
    case.excursion(origin + 10 + 2 * spacing(size, 1), strong)
    case.excursion(origin + 10 + 3 * spacing(size, 1), strong)
    cases["pair_reset_mid"] = case

    case = started(origin)
    case.excursion(origin + 10, strong)
    case.clock(reset=True, entry=(False, False, origin + 40))
    case.clock(entry=(True, True, origin + 10 + spacing(size, 2)))
    case.clock(entry=(False, False, origin + 15 + spacing(size, 2)))
    case.excursion(origin + 10 + 2 * spacing(size, 2), strong)
    case.excursion(origin + 10 + 3 * spacing(size, 2), strong)
    cases["pair_reset_first_clock"] = case
    return cases


def random_case(seed, resets=False, wraps=False):
    """Prefix-like excursions one symbol apart with jitter, strays between them, joins, flushes
    and seeds (and resets, and silences of one whole turn of the sample count), at random
    strengths, in a random mode from a random start."""
    rng = np.random.default_rng(seed)
    mode = int(rng.integers(0, 3))
    case = Case(mode)
    size = case.size
    guard = int(rng.integers(0, 4))
    pos = int(rng.integers(0, model.COUNT_MOD))
    if seed % 2:
        pos = model.COUNT_MOD - 3 * size
    case.clock(flush=True)
    case.clock(entry=(False, False, pos))
    for _ in range(RANDOM_EXCURSIONS):
        # below the threshold for 2^24 samples, so the next step lands on the wrapped count
        if wraps and rng.random() < 0.04:
            for passed in (1 << 22, 1 << 23, 3 << 22, model.COUNT_MOD - 1):
                case.clock(entry=(False, False, (pos + passed) % model.COUNT_MOD))
        kind = rng.random()
        if kind < 0.45:
            step = spacing(size, guard) + int(rng.integers(-size // 48, size // 48 + 1))
        elif kind < 0.6:
            step = spacing(size, int(rng.integers(0, 4))) + int(rng.integers(-3, 4))
        elif kind < 0.75:
            step = int(rng.integers(6, 6 + size // 16))
        else:
            step = int(rng.integers(6, 2 * size))
        pos = (pos + step) % model.COUNT_MOD
        event = rng.random()
        if event < 0.02:
            case.clock(flush=True, entry=(True, bool(rng.integers(0, 2)), pos))
        elif event < 0.04:
            case.clock(seed=((pos - int(rng.integers(0, size))) % model.COUNT_MOD,
                             bool(rng.integers(0, 2)), int(rng.integers(0, 4))))
        if resets and rng.random() < 0.02:
            case.clock(reset=True, entry=(bool(rng.integers(0, 2)), False, pos - 1))
        if rng.random() < 0.1:
            case.clock()
        length = int(rng.integers(1, 4))
        levels = [int(level) for level in rng.integers(1, 3, length)]
        case.excursion(pos, levels, width=length + int(rng.integers(0, 3)))
        pos = (pos + length + 3) % model.COUNT_MOD
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    cases = directed(1000)
    wrapped = directed(model.COUNT_MOD - 2100)
    cases.update({f"{name}_wrap": case for name, case in wrapped.items()})
    for seed in range(RANDOM_SEEDS):
        cases[f"pair_random_{seed}"] = random_case(900 + seed)
    for seed in range(RESET_SEEDS):
        cases[f"pair_random_reset_{seed}"] = random_case(950 + seed, resets=True)
    for seed in range(WRAP_SEEDS):
        cases[f"pair_random_wrap_{seed}"] = random_case(970 + seed, wraps=True)
    for name, case in cases.items():
        case.write(os.path.join(options.out, name + ".txt"))
    with open(os.path.join(options.out, "cases.list"), "w") as handle:
        handle.write("".join(f"{name}\n" for name in cases))


if __name__ == "__main__":
    main()
