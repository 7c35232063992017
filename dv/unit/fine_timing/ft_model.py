"""Transaction-level model of the fine timing unit, written from doc/fine_timing.rst."""

import numpy as np

CARRIERS = {11: 1705, 12: 3409, 13: 6817}
MARGIN_MAX = 4095
FRACTION_MAX = 255
PROFILE_MAX = (1 << 12) - 1  # FT_PATH_W bits
GRID_CLASSES = 4
PLACE_THRESHOLD = 0x4000  # -6 dB, for a placement on a grid of three classes
DRIFT = 6  # two samples, in thirds
TIGHT_BAND = 4
ROOMY = 2 * DRIFT + 2 * TIGHT_BAND


def geometry(size_log2, guard):
    """CIR bins, negative bins and guard length of a mode."""
    bins = 1 << (size_log2 - 1)
    return bins, bins // 8, (1 << size_log2) // 32 << guard


def wrap16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Lanes:
    """CIRs of both lanes of the two-branch build, with their exponents and contributing flags.

    The scan reads the profile sum_a w_a |h_a(n)|^2. The weight is already in the lane's CIR,
    because the load was scaled by the root of the weight, so a lane adds its own |re|^2 + |im|^2,
    floored to the largest exponent among the contributing lanes (FFT and Fine timing chapters,
    Two-branch build). A lane that does not contribute adds nothing.
    """

    def __init__(self, cirs, exponents, contributing):
        self.cirs, self.exponents, self.contributing = cirs, exponents, contributing
        used = [e for e, c in zip(exponents, contributing) if c]
        self.exponent = max(used) if used else 0

    def magnitude(self, address):
        total = 0
        for cir, exponent, used in zip(self.cirs, self.exponents, self.contributing):
            if used:
                re, im = cir[address]
                total += (re * re + im * im) >> (2 * (self.exponent - exponent))
        return total


def magnitude(cir, address):
    if isinstance(cir, Lanes):
        return cir.magnitude(address)
    return cir[address][0] ** 2 + cir[address][1] ** 2


def scan(cir, size_log2, guard, threshold):
    """Scan a CIR given by address: strongest, first and last path and the energy fraction."""
    bins, negative, guard_len = geometry(size_log2, guard)
    order = [(i + bins - negative) % bins for i in range(bins)]
    mags = [magnitude(cir, a) for a in order]
    peak = max(mags)
    peak_index = mags.index(peak)
    total = sum(mags)
    level = (peak * threshold) >> 16
    significant = [m >= level and m > 0 for m in mags]
    found = any(significant)
    first = significant.index(True) if found else 0
    last = bins - 1 - significant[::-1].index(True) if found else 0
    window_end = first + (3 * guard_len) // 2
    window = sum(m for i, m in enumerate(mags) if found and first <= i <= window_end)
    fraction = FRACTION_MAX if total == 0 else min(FRACTION_MAX, (window * 256) // total)
    return {
        "found": int(found),
        "peak": peak_index - negative,
        "first": first - negative if found else -negative,
        "last": last - negative if found else -negative,
        "fraction": fraction,
    }


def target_band(room, margin3, band):
    """Target and accepted band of the first path, in thirds of a sample."""
    if room < 0:
        return 0, 0, band
    if room < ROOMY:
        target = room >> 1
        return target, target - TIGHT_BAND, target + TIGHT_BAND
    target = min(max(margin3, DRIFT), room - DRIFT)
    return target, max(target - band, DRIFT), min(target + band, room - DRIFT)


def target_position(result, reference, size_log2, guard, margin):
    """Window that the decision aims at: the CIR's own window moved by the unbounded request."""
    _, _, guard_len = geometry(size_log2, guard)
    first = 2 * result["first"]
    margin3 = 3 * min(margin, MARGIN_MAX)
    room = 3 * guard_len - (2 * result["last"] - first)
    target, _, _ = target_band(room, margin3, (margin3 >> 1) + 3)
    return (reference + (first - target + 1) // 3) & 0xFFFF


def decide(result, reference, position, size_log2, guard, bound, margin, place=False):
    """Move decision in thirds of a sample. Returns (in_band, over_guard, move, clamped)."""
    _, _, guard_len = geometry(size_log2, guard)
    first = 2 * result["first"]
    last = 2 * result["last"]
    margin3 = 3 * min(margin, MARGIN_MAX)
    moved = wrap16(position - reference)
    room = 3 * guard_len - (last - first)
    target, low, high = target_band(room, margin3, (margin3 >> 1) + 3)
    window_first = first - 3 * moved
    in_band = low <= window_first <= high
    free = 0 <= window_first <= room
    request = (first - target + 1) // 3 - moved
    if place:
        lower, upper = -guard_len, guard_len
    else:
        lower, upper = -min(guard_len, bound), bound
    move = min(max(request, lower), upper)
    found = bool(result["found"])
    return found and in_band, found and room < 0, move, move != request, free


def profile(result, reference, position):
    """Channel profile in samples: first path in the window in force (floored) and the spread
    (rounded up), each clipped to 0 .. PROFILE_MAX."""
    window_first = 2 * result["first"] - 3 * wrap16(position - reference)
    spread = 2 * (result["last"] - result["first"])
    first = min(max(window_first // 3, 0), PROFILE_MAX)
    return first, min(-(-spread // 3), PROFILE_MAX)


class FineTimingModel:
    """Plays the stimulus commands and returns the expected log."""

    def __init__(self):
        self.size_log2, self.guard, self.bound, self.threshold, self.margin = 11, 0, 16, 1024, 8
        self._enable = 0
        self.warm = 0
        self.window_pos = 0
        # with log_targets, every rise or change of the target window is logged as it happens
        self.log_targets = False
        self.reset_unit()

    @property
    def enable(self):
        return self._enable

    @enable.setter
    def enable(self, value):
        # a placement is needed after every rise of the enable
        self._enable = value
        if not value:
            self.placed = False
            self.drop_pending = False

    @property
    def placing(self):
        return self.enable and not self.placed and not self.warm

    def reset_unit(self):
        self.position = 0
        self.known = False
        self.request = None
        self.request_place = False
        self.request_drop = False
        self.clamped = 0
        self.fill = 0
        self.placed = False
        self.drop_pending = False
        self.profile = (0, 0, 0)
        self.fresh = False
        self.target = None

    def drop(self, log):
        """The channel estimator drops its store (any source of ce_invalidate); the target
        window falls in the next clock, and the CIR loaded last no longer counts."""
        self.fill = 0
        self.fresh = False
        if self.target is not None:
            log.append("target_drop")
        self.target = None

    def load(self, log):
        """One CIR loaded by the channel estimator; returns the classes behind it."""
        loaded = min(self.fill + 1, GRID_CLASSES)
        self.fill = loaded
        self.fresh = True
        return loaded

    def boundary(self, log, take=True):
        tag = self.window_pos
        taken = 0
        if self.request is not None and take:
            taken = self.request
            log.append(f"{'place' if self.request_place else 'move'} {taken}")
            self.window_pos = (self.window_pos + taken) & 0xFFFF
            if self.request_place:
                self.placed = True
            if self.request_drop:
                log.append("invalidate")
                self.drop_pending = True
                self.drop(log)
            self.request = None
        elif self.request is not None and not self.enable:
            log.append("withdraw")
            self.request = None
        self.position = (tag + taken) & 0xFFFF
        self.known = True

    def scan_threshold(self, fill):
        if self.placing and fill == GRID_CLASSES - 1 and self.threshold < PLACE_THRESHOLD:
            return PLACE_THRESHOLD
        return self.threshold

    def target_suffix(self):
        return " target 0" if self.target is None else f" target 1 {self.target}"

    def cir(self, log, cir, reference, fill, defer=False):
        """Scan and decide one CIR of `fill` classes. With defer, the scan line is returned
        without its target field instead of being logged, for a drop that falls after the
        decision but before the testbench logs the line."""
        # after a placement, the CIR of every symbol sampled before it drops that symbol
        if self.drop_pending:
            if reference != self.position:
                log.append("invalidate")
                self.drop(log)
            else:
                self.drop_pending = False
        result = scan(cir, self.size_log2, self.guard, self.scan_threshold(fill))
        place = self.placing and fill >= GRID_CLASSES - 1
        complete = fill == GRID_CLASSES
        in_band, over, move, clamped, free = decide(result, reference, self.position,
                                                    self.size_log2, self.guard, self.bound,
                                                    self.margin, place)
        allowed = result["found"] and self.enable and self.known and self.request is None
        issue = allowed and move != 0 and not in_band and (place or complete)
        if allowed and place and (move == 0 or in_band):
            self.placed = True
        if result["found"] and complete and self.known:
            self.profile = (1,) + profile(result, reference, self.position)
        if result["found"] and (place or complete) and self.fresh:
            target = target_position(result, reference, self.size_log2, self.guard, self.margin)
            if self.log_targets and target != self.target:
                log.append(f"target_set {target}")
            self.target = target
        if issue:
            self.request = move
            self.request_place = place
            self.request_drop = place and not free
        self.clamped = int(issue and clamped and not place)
        line = ("scan {found} {peak} {first} {last} {fraction}".format(**result) +
                f" {int(in_band)} {int(over)} {self.clamped} {int(self.request is not None)}"
                " profile {} {} {}".format(*self.profile))
        if defer:
            return line
        log.append(line + self.target_suffix())
        return issue


def channel_cir(size_log2, paths, noise_rms=0.0, rng=None, scale=8192.0, classes=None):
    """Integer CIR, by address, of the time-interpolated pilots of a channel.

    paths: (delay in samples relative to the reference window, complex amplitude). Pilot-grid
    index p is carrier 3p, and the pilot estimate of a delay d is e^{-j 2 pi bin d / N}. With
    classes given, only grid positions p with p mod 4 in classes carry an estimate, as while the
    channel estimator fills its grid, and the others are zero.
    """
    size = 1 << size_log2
    carriers = CARRIERS[size_log2]
    bins = size // 2
    pilots = (carriers - 1) // 3 + 1
    fft_bin = 3 * np.arange(pilots) - (carriers - 1) // 2
    response = np.zeros(pilots, dtype=complex)
    for delay, amplitude in paths:
        response += amplitude * np.exp(-2j * np.pi * fft_bin * delay / size)
    if noise_rms > 0.0:
        response += noise_rms * (rng.standard_normal(pilots) + 1j * rng.standard_normal(pilots))
    if classes is not None:
        response[~np.isin(np.arange(pilots) % 4, list(classes))] = 0.0
    padded = np.zeros(bins, dtype=complex)
    padded[:pilots] = response
    impulse = np.fft.ifft(padded) * bins / pilots * scale
    re = np.clip(np.round(impulse.real), -32768, 32767).astype(int)
    im = np.clip(np.round(impulse.imag), -32768, 32767).astype(int)
    return list(zip(re.tolist(), im.tolist()))
