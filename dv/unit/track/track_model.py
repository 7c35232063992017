"""Reference model of the carrier sequencer and the tracking unit, written from doc/units.rst."""

import math
from fractions import Fraction

import numpy as np

SEARCH_SPAN = 64
SYM_MOD = 272
SYMBOLS_PER_FRAME = 68
MODE_LOG2 = {0: 11, 1: 12, 2: 13}
GUARD_LOG2 = {0: 5, 1: 4, 2: 3, 3: 2}  # Ng/N = 2^-GUARD_LOG2


def fft_size(mode):
    return 1 << MODE_LOG2[mode]


def carrier_shift(mode, ce_w):
    return MODE_LOG2[mode] // 2 + 14 - ce_w


def round_half_up(x):
    return math.floor(x + 0.5)


def saturate(x, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, x))


class Layout:
    """Carrier counts, continual-pilot and TPS lists, PRBS settings."""

    def __init__(self, carriers, cp_lists, tps_lists, cp_bases, tps_bases, poly, seed):
        self.carriers = carriers
        self.cp_lists = cp_lists
        self.tps_lists = tps_lists
        self.cp_bases = cp_bases
        self.tps_bases = tps_bases
        self.poly = poly
        self.seed = seed

    def cp_map(self, depth):
        words = [0] * depth
        for mode, lst in self.cp_lists.items():
            for i, k in enumerate(lst):
                words[(self.cp_bases[mode] + i) % depth] = k
        return words

    def tps_map(self, depth):
        words = [0] * depth
        for mode, lst in self.tps_lists.items():
            for i, k in enumerate(lst):
                words[(self.tps_bases[mode] + i) % depth] = k
        return words


def prbs_bits(poly, seed, count):
    state = seed
    bits = []
    for _ in range(count):
        bits.append(state & 1)
        feedback = bin(state & poly).count("1") & 1
        state = (feedback << 15) | (state >> 1)
    return bits


class OffsetPhase:
    """Phase of the integer offset in exact turns, stepped by the count difference."""

    def __init__(self):
        self.valid = False
        self.turns = 0.0
        self.count = 0
        self.offset = 0

    def reset(self):
        self.valid = False

    def step(self, search, count, offset, guard):
        if search or not self.valid or offset != self.offset:
            self.turns = 0.0
        else:
            delta = (count - self.count) % SYM_MOD
            self.turns = (self.turns + offset * delta / (1 << GUARD_LOG2[guard])) % 1.0
        self.valid = not search
        self.count = count
        self.offset = offset
        return self.turns


def remove_exponent(value, exponent, mode, ce_w):
    shift = exponent - carrier_shift(mode, ce_w)
    if shift >= 0:
        scaled = value << shift
    else:
        scaled = round_half_up(value / (1 << -shift))
    return saturate(scaled, ce_w)


def walk(bank, exponent, mode, guard, search, offset, pilot_phase, count, layout, turns, ce_w):
    """Carriers of one drain: (index, bin, re, im, flags) with flags packed as in the RTL."""
    n = fft_size(mode)
    k_active = layout.carriers[mode]
    half = (k_active - 1) // 2
    if search:
        length = k_active + 2 * SEARCH_SPAN
        start = -half - SEARCH_SPAN
        offset = 0
    else:
        length = k_active
        start = -half + offset
    cps = set(layout.cp_lists[mode])
    tps = set(layout.tps_lists[mode])
    prbs = prbs_bits(layout.poly, layout.seed, length)
    pilot_class = (count + pilot_phase) % 4
    rotation = complex(math.cos(2 * math.pi * turns), -math.sin(2 * math.pi * turns))
    out = []
    for i in range(length):
        b = start + i
        d = bank[b % n]
        re = remove_exponent(int(d.real), exponent, mode, ce_w)
        im = remove_exponent(int(d.imag), exponent, mode, ce_w)
        flags = 0
        if not search:
            z = complex(re, im) * rotation
            re = saturate(round_half_up(z.real), ce_w)
            im = saturate(round_half_up(z.imag), ce_w)
            flags |= (i % 12 == 3 * pilot_class) << 5
            flags |= (i in cps) << 4
            flags |= (i in tps) << 3
            flags |= (i == 0) << 2
            flags |= (i == length - 1) << 1
            flags |= prbs[i]
        out.append((i, b, re, im, flags))
    first_addr = start % n
    groups = ((first_addr % 4) + length - 1) // 4 + 1
    return out, groups


def weight_root(weight):
    """Root of a u1.15 branch weight, floor(sqrt(32768 w) + 1/2), exact in integers."""
    x = weight << 15
    r = math.isqrt(x)
    # sqrt(x) >= r + 1/2 exactly when x > r^2 + r
    return r + int(x - r * r > r)


def branch_walks(banks, exponents, captures, mode, guard, search, offset, pilot_phase, count,
                 layout, turns, ce_w):
    """Carriers of one drain for every branch: index, bin and flags once, then each branch's value,
    zero for a branch that does not capture."""
    walks = [walk(bank, exponent, mode, guard, search, offset, pilot_phase, count, layout, turns,
                  ce_w) for bank, exponent in zip(banks, exponents)]
    out = []
    for i, first in enumerate(walks[0][0]):
        values = []
        for branch, (carriers, _) in enumerate(walks):
            _, _, re, im, _ = carriers[i]
            values += [re, im] if captures[branch] else [0, 0]
        out.append((first[0], first[1], *values, first[4]))
    return out, walks[0][1]


def frame_position(count, frame_valid, frame_offset):
    if not frame_valid:
        return 0, 0, 0
    position = (count + frame_offset) % SYM_MOD
    return 1, position % SYMBOLS_PER_FRAME, position // SYMBOLS_PER_FRAME


# Tracking unit: search store, offset scan, pilot phase and carrier loop

STORE_VALUE_W = 8
STORE_PRODUCT_SHIFT = 5


def quantize(value, shift, width=STORE_VALUE_W):
    return saturate(math.floor(value / (1 << shift) + 0.5), width)


def store_value(re, im, ce_w):
    return quantize(re, ce_w - STORE_VALUE_W), quantize(im, ce_w - STORE_VALUE_W)


def term_amplitude(re, im):
    """Magnitude estimate of one product: max(major, major - major / 8 + minor / 2)."""
    major, minor = max(abs(re), abs(im)), min(abs(re), abs(im))
    return max(major, major - (major >> 3) + (minor >> 1))


def offset_search(walk_a, walk_b, cp_list, span, ratio, count_b, ce_w, coherence):
    """Offset, pilot phase and success of a search pair, each walk a list of (re, im)."""
    return offset_search_branches([walk_a], [walk_b], cp_list, span, ratio, count_b, ce_w,
                                  coherence)


def offset_search_branches(walks_a, walks_b, cp_list, span, ratio, count_b, ce_w, coherence):
    """The same over the branches in service: one walk per branch and symbol. The exact products
    d = Y(A+1) Y*(A) of the branches are summed before the product's rounding, and the powers
    |Y(A+1)|^2 are summed into the twelve classes."""
    detail = offset_search_detail(walks_a, walks_b, cp_list, span, ratio, count_b, ce_w,
                                  coherence)
    return (detail["success"], detail["offset"], detail["pilot_phase"], detail["best"],
            detail["runner"])


def offset_search_detail(walks_a, walks_b, cp_list, span, ratio, count_b, ce_w, coherence):
    """Search result with both tests: the ratio test on the best and runner-up squared sums, and
    the coherence test |S|^2 * 65536 > coherence^2 * A^2 on the best candidate's sum S and its
    sum A of term magnitudes (off at coherence 0)."""
    ys_a = [[store_value(re, im, ce_w) for re, im in walk] for walk in walks_a]
    ys_b = [[store_value(re, im, ce_w) for re, im in walk] for walk in walks_b]
    products = []
    power = [0] * 12
    for i in range(len(ys_a[0])):
        sum_re = sum_im = 0
        for ya, yb in zip(ys_a, ys_b):
            (ar, ai), (br, bi) = ya[i], yb[i]
            sum_re += br * ar + bi * ai
            sum_im += bi * ar - br * ai
            power[i % 12] += br * br + bi * bi
        products.append((quantize(sum_re, STORE_PRODUCT_SHIFT),
                         quantize(sum_im, STORE_PRODUCT_SHIFT)))
    best = runner = 0
    best_offset = 0
    best_amplitude = 0
    for m in range(-span, span + 1):
        sre = sum(products[c + SEARCH_SPAN + m][0] for c in cp_list)
        sim = sum(products[c + SEARCH_SPAN + m][1] for c in cp_list)
        amplitude = sum(term_amplitude(*products[c + SEARCH_SPAN + m]) for c in cp_list)
        magnitude = sre * sre + sim * sim
        if magnitude > best:
            runner, best, best_offset = best, magnitude, m
            best_amplitude = amplitude
        elif magnitude > runner:
            runner = magnitude
    ratio_pass = best * 256 > ratio * ratio * runner
    coherence_pass = coherence != 0 and best * 65536 > coherence * coherence * best_amplitude ** 2
    success = best != 0 and (ratio_pass or coherence_pass)
    pilot_class = (SEARCH_SPAN + best_offset) % 12
    best_q, best_power = 0, power[pilot_class]
    for q in range(1, 4):
        if power[(pilot_class + 3 * q) % 12] > best_power:
            best_q, best_power = q, power[(pilot_class + 3 * q) % 12]
    return {"success": success, "offset": best_offset, "pilot_phase": (best_q - count_b) % 4,
            "best": best, "runner": runner, "amplitude": best_amplitude,
            "ratio_pass": ratio_pass, "coherence_pass": coherence_pass}


BANDWIDTH_MHZ = {0: 8, 1: 7, 2: 6, 3: 5}


def nco_scale(bandwidth):
    """BW / 14 at 24 fraction bits, rounded."""
    return ((BANDWIDTH_MHZ[bandwidth] << 25) + 14) // 28


def nco_word(freq_q24, bandwidth, mode):
    """NCO word of a frequency in carrier spacings at 24 fraction bits."""
    product = freq_q24 * nco_scale(bandwidth)
    shift = 24 + MODE_LOG2[mode]
    return saturate((product + (1 << (shift - 1))) >> shift, 24)


def nco_word_exact(carrier_spacings, bandwidth, mode):
    """Ideal NCO word: turns per 16 MS/s sample times 2^24."""
    return carrier_spacings * BANDWIDTH_MHZ[bandwidth] / (14 * fft_size(mode)) * (1 << 24)


class Transmitter:
    """Carriers of one symbol with the made-up maps: data, boosted pilots, TPS."""

    def __init__(self, rng, k_active, cp_list, tps_list, poly, seed):
        self.rng = rng
        self.k_active = k_active
        self.cp = set(cp_list)
        self.tps = set(tps_list)
        self.w = prbs_bits(poly, seed, k_active)

    def symbol(self, frame_symbol):
        k = np.arange(self.k_active)
        x = (self.rng.choice([-1, 1], self.k_active) + 1j * self.rng.choice([-1, 1], self.k_active))
        x = x / math.sqrt(2)
        pilot = (4.0 / 3.0) * (1 - 2 * np.array(self.w, dtype=float))
        scattered = (k % 12) == 3 * (frame_symbol % 4)
        continual = np.array([i in self.cp for i in k])
        tps = np.array([i in self.tps for i in k])
        x[scattered | continual] = pilot[scattered | continual]
        x[tps] = self.rng.choice([-1.0, 1.0], int(tps.sum()))
        return x


def receive_search_walk(rng, x, offset, phase, channel, snr_db, ce_w):
    """Search walk the sequencer would emit for a symbol x received with an integer offset."""
    k_active = len(x)
    length = k_active + 2 * SEARCH_SPAN
    rms = 1 << (ce_w - 4)
    noise = 10 ** (-snr_db / 20) / math.sqrt(2)
    out = []
    for i in range(length):
        k = i - SEARCH_SPAN - offset
        value = 0j
        if 0 <= k < k_active:
            value = x[k] * channel[i] * complex(math.cos(phase), math.sin(phase))
        value += noise * complex(rng.normal(), rng.normal())
        value *= rms
        out.append((saturate(round_half_up(value.real), ce_w),
                    saturate(round_half_up(value.imag), ce_w)))
    return out


def two_path_channel(rng, length, n):
    delay = int(rng.integers(1, 40))
    gain = 0.4 * complex(rng.normal(), rng.normal()) / math.sqrt(2)
    phase = rng.uniform(0, 2 * math.pi)
    i = np.arange(length)
    return np.exp(1j * phase) * (1 + gain * np.exp(-2j * math.pi * i * delay / n)) / math.sqrt(
        1 + abs(gain) ** 2)


def rate_word_exact(offset, bandwidth):
    """Resampler correction for a relative sampling offset: nominal ratio 14 / BW at 30 bits."""
    return offset * 14.0 / BANDWIDTH_MHZ[bandwidth] * (1 << 30)


# Two-branch build: noise and pilot sums, averages, qualification, weights and branch states

WEIGHT_ONE = 1 << 15
OFF, SETTLING, CAPTURING, IN_SERVICE = 0, 1, 2, 3


def branch_weight(noise_min, noise):
    """u1.15 weight N_min / N_a rounded half up; equal noise is exactly one, also at zero."""
    if noise == noise_min:
        return WEIGHT_ONE
    return math.floor(Fraction(WEIGHT_ONE * noise_min, noise) + Fraction(1, 2))


def branch_root(weight):
    """u1.15 root floor(sqrt(32,768 w) + 1/2)."""
    radicand = WEIGHT_ONE * weight
    root = math.isqrt(radicand)
    # sqrt(X) >= r + 1/2 exactly when 4 X >= (2 r + 1)^2
    return root + 1 if 4 * radicand >= (2 * root + 1) ** 2 else root


def branch_qualified(noise, pilot, snr_floor):
    return 512 * pilot > snr_floor * noise


def noise_pilot_sums(current, previous, bins, phase_step, slope, fft_log2):
    """Noise and pilot sums of one branch and symbol, in floating point. current and previous are
    the store values (re, im) of the pilots in list order, phase_step and slope the loop's e and s
    in turns at PHASE_W fraction bits, products taken after the window move (none here)."""
    both = 0
    pilot = 0
    turned = 0.0
    for (yr, yi), (pr, pi), b in zip(current, previous, bins):
        both += yr * yr + yi * yi + pr * pr + pi * pi
        pilot += yr * yr + yi * yi
        d_re = yr * pr + yi * pi
        d_im = yi * pr - yr * pi
        psi = (phase_step + math.floor(2 * slope * b / (1 << fft_log2))) / (1 << 16)
        turned += d_re * math.cos(2 * math.pi * psi) + d_im * math.sin(2 * math.pi * psi)
    return max(0.0, both - 2 * turned), pilot


class BranchControl:
    """Branch states, settle counts, block averages and weights of the Interface chapter's rules,
    boundary by boundary, for two branches."""

    def __init__(self, settle, noise_avg, snr_floor):
        self.settle = settle
        self.noise_avg = noise_avg
        self.snr_floor = snr_floor
        self.state = [OFF, OFF]
        self.pending = [False, False]
        self.count = [0, 0]
        self.weight = [0, 0]
        self.root = [0, 0]
        self.captured = [0, 0]
        self.two_sided = [False, False]
        self.history = [[False] * 3, [False] * 3]
        self.clear_averages([0, 1])

    def clear_averages(self, branches):
        if not hasattr(self, "average"):
            self.average = [None, None]
            self.block = [[0, 0, 0], [0, 0, 0]]
            self.fresh = [False, False]
        for a in branches:
            self.average[a] = None
            self.block[a] = [0, 0, 0]
            self.fresh[a] = False

    def qualified(self, a):
        return self.average[a] is not None and branch_qualified(
            self.average[a][0], self.average[a][1], self.snr_floor)

    def attempt(self, enable):
        for a in range(2):
            self.state[a] = CAPTURING if enable[a] else OFF
            self.pending[a] = False
            self.weight[a] = self.root[a] = 0
            self.captured[a] = 0
            self.two_sided[a] = False
            self.history[a] = [False] * 3
        self.clear_averages([0, 1])

    def acquired(self, participants):
        for a in range(2):
            if participants[a] and self.state[a] == CAPTURING:
                self.state[a] = IN_SERVICE
                self.weight[a] = self.root[a] = WEIGHT_ONE

    def measure(self, a, noise, pilot):
        block = self.block[a]
        block[0] += 1
        block[1] += noise
        block[2] += pilot
        if block[0] == 1 << self.noise_avg:
            self.average[a] = (block[1], block[2])
            self.fresh[a] = True
            self.block[a] = [0, 0, 0]

    def boundary(self, enable):
        before = list(self.state)
        service_now = [s == IN_SERVICE for s in before]
        new = list(before)
        pending = list(self.pending)
        leaves = [False, False]
        enters = [False, False]
        # a branch's term is valid in a symbol whose tag weight is above zero and whose estimate
        # is two-sided; the data delay holds the last three symbols
        window = [self.history[a][1:] + [service_now[a] and self.two_sided[a]
                                         and self.weight[a] != 0] for a in range(2)]
        for a in range(2):
            if before[a] == OFF:
                if enable[a]:
                    new[a] = SETTLING
                    enters[a] = True
            elif before[a] == SETTLING:
                if not enable[a]:
                    leaves[a] = True
                elif self.count[a] == 0:
                    new[a] = CAPTURING
            elif before[a] == CAPTURING:
                if not enable[a]:
                    leaves[a] = True
                elif self.qualified(a):
                    new[a] = IN_SERVICE
            else:
                pending[a] = not enable[a]
                if self.fresh[a] and not self.qualified(a):
                    new[a] = CAPTURING
        for a in range(2):
            other = 1 - a
            if (service_now[a] and not enable[a] and service_now[other] and enable[other]
                    and all(window[other])):
                leaves[a] = True
        for a in range(2):
            if leaves[a]:
                new[a] = OFF
                pending[a] = False
        if not any(s == IN_SERVICE for s in new):
            for a in range(2):
                if service_now[a]:
                    new[a] = IN_SERVICE
        service = [s == IN_SERVICE for s in new]
        reference = [service[a] and self.qualified(a) for a in range(2)]
        for a in range(2):
            if enters[a]:
                self.count[a] = self.settle
            elif self.count[a] > 0:
                self.count[a] -= 1
        # the first two-sided estimate is for the third symbol after the first captured one
        for a in range(2):
            if new[a] in (CAPTURING, IN_SERVICE):
                self.two_sided[a] = self.captured[a] == 3
                self.captured[a] = min(3, self.captured[a] + 1)
            else:
                self.two_sided[a] = False
                self.captured[a] = 0
            self.history[a] = window[a]
            if not service[a]:
                self.weight[a] = self.root[a] = 0
        if any(reference):
            noise_min = min(self.average[a][0] for a in range(2) if reference[a])
            for a in range(2):
                if reference[a]:
                    self.weight[a] = branch_weight(noise_min, self.average[a][0])
                    self.root[a] = branch_root(self.weight[a])
                else:
                    self.weight[a] = self.root[a] = 0
        for a in range(2):
            if enters[a]:
                self.clear_averages([a])
            self.fresh[a] = False
        self.state = new
        self.pending = pending
        return leaves, enters
