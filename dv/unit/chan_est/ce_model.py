"""Floating-point reference of the channel estimator, written from the carrier-side specification.

It transmits carrier streams (scattered pilots with the PRBS and boost, continual and TPS flags),
passes them through a multipath channel with window moves, quantizes them to the carrier format,
and estimates the channel as the specification describes: pilots divided by +-boost, two stored
pilots per grid position, every value rotated to the window of the symbol being drained, linear
time interpolation to three symbols back, and linear or Wiener frequency interpolation. The
Wiener sets are designed here as well (real minimum-MSE filters R_hp R_pp^-1 for a delay profile
and a noise level) and applied in floating point from the same quantized coefficients.
"""

import os

import numpy as np

CE_W = int(os.environ.get("MSH_CE_W", "12"))
FFT_W = 16
SYM_MOD = 272
BOOST = 4.0 / 3.0
BOOST_REG = int(round(BOOST * (1 << 14)))
CARRIER_SCALE = 2.0 ** (CE_W - 4)
CE_MAX = (1 << (CE_W - 1)) - 1
# A pilot further than this many symbols from the target is never used
HOLD_LIMIT = 3
# Branch weights are u1.15
WEIGHT_ONE = 1 << 15

# Wiener coefficient map: 16 sets of 8 taps, signed Q2.14
WIENER_SETS = 16
WIENER_TAPS = 8
WIENER_FRAC = 14
EDGE_BASE = 3
EDGE_CASES = 9

# "2k_long" puts two carriers above the top grid position, which DVB-T never does
MODES = {"2k": (2048, 1705), "4k": (4096, 3409), "8k": (8192, 6817), "2k_long": (2048, 1707)}

# Multipath profiles of our own: (delay in samples, power in dB, Doppler in cycles per symbol)
PROFILES = {
    "two_path": [(0.0, 0.0, 0.004), (7.0, -6.0, -0.006)],
    "three_path": [(0.0, 0.0, 0.0), (3.0, -3.0, 0.01), (11.0, -9.0, -0.008)],
    "static": [(0.0, 0.0, 0.0), (4.0, -3.0, 0.0), (13.0, -8.0, 0.0)],
    "null": [(0.0, 0.0, 0.0), (9.0, 0.0, 0.0)],
    "rural": [(0.0, 0.0, 0.002), (1.0, -4.0, 0.006), (2.5, -8.0, -0.005), (4.0, -12.0, 0.01)],
    "urban": [(0.0, -3.0, 0.005), (2.0, 0.0, -0.007), (5.0, -2.0, 0.009), (15.0, -6.0, -0.004),
              (21.0, -8.0, 0.006), (46.0, -10.0, -0.01)],
}


def window_phase_check():
    """A window placed d samples later multiplies bin b by exp(+j 2 pi b d / N); here d < 0."""
    rng = np.random.default_rng(1)
    n, guard, shift = 64, 16, -3
    spectrum = rng.standard_normal(n) + 1j * rng.standard_normal(n)
    time = np.fft.ifft(spectrum)
    symbol = np.concatenate([time[-guard:], time])
    moved = np.fft.fft(symbol[guard + shift:guard + shift + n])
    bins = np.fft.fftfreq(n, 1.0 / n)
    expected = spectrum * np.exp(2j * np.pi * bins * shift / n)
    assert np.allclose(moved, expected), "window phase convention"


def prbs_bits(count):
    """Pilot reference sequence: x^11 + x^2 + 1, all-ones start, one bit per active carrier."""
    state = [1] * 11
    bits = []
    for _ in range(count):
        out = state[10]
        bits.append(out)
        feedback = state[10] ^ state[8]
        state = [feedback] + state[:10]
    return np.array(bits, dtype=int)


def pilot_class(count, pilot_phase):
    return (count + pilot_phase) % 4


def relative(source, target):
    diff = (source - target) % SYM_MOD
    return diff - SYM_MOD if diff >= SYM_MOD // 2 else diff


def weighted(chan, weight):
    """A branch's weighted estimate G = w H (Carrier path chapter, Two-branch build)."""
    return chan * weight / WEIGHT_ONE


def weighted_unturned(re, im, weight):
    """G where no target window turn is active: each part of the rounded estimate H times the
    weight, rounded half up, floor((w h + 2^14) / 2^15)."""
    return tuple((part * weight + (WEIGHT_ONE >> 1)) // WEIGHT_ONE for part in (re, im))


def wiener_taps(k, last):
    """Set, tap grid positions and coefficient index of carrier k; last is the top grid position.

    Returns (set, [(tap grid position, coefficient index)]) or None where the last grid value is
    held (a carrier above the top grid position).
    """
    g, r = divmod(k, 3)
    if g == last and r != 0:
        return None
    width = 7 if r == 0 else 8
    positions = [g - 3 + t for t in range(width)]
    d = 3 * last - k
    if g <= 2:
        return EDGE_BASE + k, [(x, t) for t, x in enumerate(positions) if x >= 0]
    if d <= EDGE_CASES - 1:
        # Mirror of the lower-edge case d: tap t takes the coefficient of tap width-1-t
        return EDGE_BASE + d, [(x, width - 1 - t) for t, x in enumerate(positions) if x <= last]
    return r, list(zip(positions, range(width)))


def frequency_correlation(kind, spread, delta, n_fft):
    """E{H[k] H*[k - delta]} of a unit-power delay profile, spread in samples."""
    x = np.asarray(delta, dtype=float) / n_fft
    if kind == "uniform":
        # uniform over [0, spread]
        return np.exp(-1j * np.pi * x * spread) * np.sinc(x * spread)
    # exponential with rms delay spread
    return 1.0 / (1.0 + 2j * np.pi * x * spread)


def wiener_design(kind, spread, snr_db, n_fft, boost=BOOST, interp_gain=0.75):
    """Real Wiener sets w = Re(R_pp)^-1 Re(r_hp) over each set's own taps, as floats (16 x 8).

    The pilot-grid noise is the carrier noise divided by the boost squared, times the average
    noise gain of the linear time interpolation. Taking real parts gives the best real filter,
    which is the Wiener filter of the delay profile mirrored about zero delay.
    """
    noise = 10 ** (-snr_db / 10.0) / boost ** 2 * interp_gain
    sets = np.zeros((WIENER_SETS, WIENER_TAPS))
    for number in range(EDGE_BASE + EDGE_CASES):
        # an interior carrier of phase r is 9 + r, a lower-edge case e is carrier e
        k = 9 + number if number < EDGE_BASE else number - EDGE_BASE
        chosen, taps = wiener_taps(k, 10 ** 6)
        assert chosen == number
        carriers = np.array([3 * x for x, _ in taps])
        r_pp = frequency_correlation(kind, spread, carriers[:, None] - carriers[None, :], n_fft)
        r_pp = r_pp.real + noise * np.eye(len(carriers))
        r_hp = frequency_correlation(kind, spread, k - carriers, n_fft).real
        weights = np.linalg.solve(r_pp, r_hp)
        for (_, index), weight in zip(taps, weights):
            sets[number, index] = weight
    return sets


def quantize_sets(sets):
    """Signed Q2.14 map words, saturated to 16 bits."""
    return np.clip(np.round(np.asarray(sets) * (1 << WIENER_FRAC)), -32768, 32767).astype(int)


def wiener_interp(values, valid, k_total, words, phi=0.0):
    """Frequency interpolation by the Wiener map (integer words) in floating point.

    phi is the target window turn 2 pi tau / N: grid value x is weighted as T[x] e^{+j 3x phi}
    and the sum turned back by e^{-j k phi}, so tap x carries e^{-j (k - 3x) phi}.
    """
    last = (k_total - 1) // 3
    coefs = np.asarray(words, dtype=float) / (1 << WIENER_FRAC)
    chan = np.zeros(k_total, dtype=complex)
    ok = np.zeros(k_total, dtype=bool)
    limit = float(CE_MAX)
    for k in range(k_total):
        found = wiener_taps(k, last)
        if found is None:
            chan[k] = values[k // 3] * np.exp(-1j * phi * (k % 3))
            ok[k] = valid[k // 3]
            continue
        number, taps = found
        total = sum(coefs[number, index] * values[x] * np.exp(-1j * phi * (k - 3 * x))
                    for x, index in taps)
        chan[k] = complex(np.clip(total.real, -limit - 1, limit), np.clip(total.imag, -limit - 1,
                                                                           limit))
        ok[k] = all(valid[x] for x, _ in taps)
    return chan, ok


class Stream:
    """Transmitted and received symbols of one test."""

    def __init__(self, mode, profile, windows, seed, offset=0, pilot_phase=1, snr_db=35.0,
                 first_count=0, boost=BOOST, search_walks=0, skips=None, phase_step=0,
                 phase_pulses=True, phase_slope=0, first_path=0.0):
        """skips: symbol index -> symbols never sent before it (the count and the channel move
        on by that many). phase_step: common phase step per symbol in 2^-16 turns, as a carrier
        loop leaves it while it settles. phase_pulses: the tracking unit's step is sent before
        every symbol; without it the estimator must measure the step itself. phase_slope: the
        phase difference per symbol between bins K/4 and -K/4 in 2^-16 turns, the timing drift a
        sampling loop leaves while it pulls in. first_path: samples added to every path's delay,
        which puts the first path that far into the window without telling the estimator."""
        window_phase_check()
        self.boost = boost
        self.search_walks = search_walks
        self.first_count = first_count
        first_count = first_count + search_walks
        self.n_fft, self.k = MODES[mode]
        self.log2 = int(np.log2(self.n_fft))
        self.offset = offset
        self.pilot_phase = pilot_phase
        self.phase_step = phase_step
        self.phase_pulses = phase_pulses
        self.phase_slope = phase_slope
        rng = np.random.default_rng(seed)
        k = np.arange(self.k)
        self.bins = k - (self.k - 1) // 2 + offset
        self.prbs = prbs_bits(self.k)
        self.continual = (k % 45 == 0) | (k % 97 == 13)
        self.tps = (k % 61 == 34) & (k % 3 != 0) & ~self.continual
        paths = PROFILES[profile]
        gains = np.array([10 ** (p[1] / 20.0) for p in paths])
        gains = gains / np.sqrt(np.sum(gains ** 2))
        phases = rng.uniform(0, 2 * np.pi, len(paths))
        self.symbols = []
        skipped = 0
        for index, window in enumerate(windows):
            skipped += (skips or {}).get(index, 0)
            time = index + skipped
            count = (first_count + time) % SYM_MOD
            cls = pilot_class(count, pilot_phase)
            scattered = (k % 12) == 3 * cls
            data = (rng.choice([-1, 1], self.k) + 1j * rng.choice([-1, 1], self.k)) / np.sqrt(2)
            tx = data.copy()
            tx[scattered | self.continual] = boost * (1 - 2 * self.prbs[scattered | self.continual])
            tx[self.tps] = rng.choice([-1, 1], int(np.sum(self.tps)))
            channel = np.zeros(self.k, dtype=complex) + 0j
            for path, (delay, _, doppler) in enumerate(paths):
                channel += gains[path] * np.exp(1j * (phases[path] + 2 * np.pi * doppler * time)) \
                    * np.exp(-2j * np.pi * self.bins * (delay + first_path) / self.n_fft)
            channel *= np.exp(2j * np.pi * (phase_step + phase_slope * self.bins / (self.k / 2.0))
                              * time / 65536.0)
            noise = (rng.standard_normal(self.k) + 1j * rng.standard_normal(self.k)) \
                * np.sqrt(10 ** (-snr_db / 10) / 2)
            received = (channel * tx + noise) * np.exp(2j * np.pi * self.bins * window / self.n_fft)
            scaled = received * CARRIER_SCALE
            re = np.clip(np.round(scaled.real), -CE_MAX - 1, CE_MAX).astype(int)
            im = np.clip(np.round(scaled.imag), -CE_MAX - 1, CE_MAX).astype(int)
            self.symbols.append({
                "count": count, "win": window % 65536, "window": window, "re": re, "im": im,
                "scattered": scattered, "class": cls, "channel": channel,
                "sym_in_frame": count % 68, "frame": (count // 68) % 4,
                "frame_known": 1 if index >= 2 else 0, "tx": tx,
            })

    def write(self, path, invalidate_before=(), cuts=None, gap=300, before=None, warm_before=()):
        """cuts: symbol index -> ("X", carriers) for an invalidate, ("R", carriers) for a reset,
        ("XE", 0) for an invalidate in the clock after the symbol's end.

        warm_before: symbol indices before which the power controller's warm start is given,
        after the invalidate where there is one.

        before: symbol index -> stimulus lines (map loads, bank swaps, interpolation settings)
        played after the previous symbol's end, at least gap clocks ahead of the symbol start.
        """
        cuts = cuts or {}
        before = before or {}
        rng = np.random.default_rng(99)
        with open(path, "w") as out:
            for walk in range(self.search_walks):
                count = (self.first_count + walk) % SYM_MOD
                out.write("S %d 0 %d %d 0 1 %d\n" % (count, count % 68, (count // 68) % 4, gap))
                for index in range(self.k + 128):
                    out.write("C %d 0 %d %d 0\n" % (index, rng.integers(-900, 900),
                                                     rng.integers(-900, 900)))
                out.write("E\n")
            after_cut = False
            for index, sym in enumerate(self.symbols):
                if index in invalidate_before:
                    out.write("I\n")
                if index in warm_before:
                    out.write("V\n")
                for line in before.get(index, ()):
                    out.write(line + "\n")
                if self.phase_pulses and (self.phase_step or self.phase_slope):
                    out.write("P %d %d\n" % (self.phase_step, self.phase_slope))
                out.write("S %d %d %d %d %d 0 %d\n" % (
                    sym["count"], sym["win"], sym["sym_in_frame"], sym["frame"],
                    sym["frame_known"], 0 if after_cut else gap))
                after_cut = False
                for k in range(self.k):
                    if index in cuts and cuts[index][0] != "XE" and k == cuts[index][1]:
                        out.write("X\n" if cuts[index][0] == "X" else "R 4\n")
                        after_cut = True
                        break
                    flags = (int(sym["scattered"][k]) << 5) | (int(self.continual[k]) << 4) \
                        | (int(self.tps[k]) << 3) | (int(k == 0) << 2) \
                        | (int(k == self.k - 1) << 1) | int(self.prbs[k])
                    out.write("C %d %d %d %d %d\n" % (k, self.bins[k], sym["re"][k], sym["im"][k],
                                                      flags))
                if not after_cut:
                    out.write("E\n")
                if index in cuts and cuts[index][0] == "XE":
                    out.write("X\n")
            out.write("Q\n")


class Estimator:
    """The channel estimator of the specification, in floating point."""

    def __init__(self, stream):
        self.s = stream
        grid = (stream.k - 1) // 3 + 1
        self.grid = grid
        self.store = [[None] * grid for _ in range(2)]
        self.ring = [None] * 3
        self.pointer = 0
        self.outputs = []
        self.loads = []
        self.phase_pairs = []
        # step measured on the continual pilots while the ring fills, in 2^-16 turns
        self.own_step = None
        # after a reset or an invalidate that no warm start follows, nothing is sent until a
        # symbol's time interpolation holds no pilot
        self.cold = True

    def invalidate(self, reset=False):
        self.store = [[None] * self.grid for _ in range(2)]
        self.ring = [None] * 3
        self.cold = True
        if reset:
            self.own_step = None

    def warm_start(self):
        self.cold = False

    def step(self):
        """The tracking unit's step where the stimulus sends one before every symbol, else the
        last one the estimator measured itself since the reset."""
        if self.pulsed():
            return self.s.phase_step
        return self.own_step or 0

    def pulsed(self):
        return self.s.phase_pulses and bool(self.s.phase_step or self.s.phase_slope)

    def slope(self):
        """The tracking unit's slope; the estimator measures none itself, so it is zero until
        the tracking unit sends one."""
        return self.s.phase_slope if self.pulsed() else 0

    def rotate(self, value, k, w_from, w_to):
        delta = ((w_to - w_from + 32768) % 65536) - 32768
        return value * np.exp(2j * np.pi * self.s.bins[k] * delta / self.s.n_fft)

    def band_weight(self, k):
        """Where the phase slope is taken for carrier k: the centre of its band of bins, as a
        fraction of the half-band distance K/2; the band edges lie at 0 and +-0.203 N."""
        n = self.s.n_fft
        edge = n // 4 - n // 32 - n // 64
        b = self.s.bins[k]
        if b < -edge:
            return -0.75
        if b < 0:
            return -0.25
        if b < edge:
            return 0.25
        return 0.75

    def weights(self, candidates, target, k):
        """candidates: list of (source count, value); linear between two four apart, else the
        nearest within HOLD_LIMIT symbols held, else no estimate. Returns the value, its valid
        flag and whether it holds no pilot (a pair, or a pilot of the target symbol)."""
        fresh = [(relative(src, target), v) for src, v in candidates
                 if abs(relative(src, target)) <= HOLD_LIMIT]
        for rel_a, va in fresh:
            for rel_b, vb in fresh:
                if rel_a - rel_b == 4 and rel_b <= 0 <= rel_a:
                    return (-rel_b * va + rel_a * vb) / 4.0, True, True
        if fresh:
            # a held pilot is turned back by its distance times the loops' phase step and the
            # slope at the centre of its band
            fresh.sort(key=lambda item: abs(item[0]))
            rel, value = fresh[0]
            turn = self.step() + self.band_weight(k) * self.slope()
            return value * np.exp(-2j * np.pi * rel * turn / 65536.0), True, rel == 0
        return 0j, False, False

    def drain(self, index, cut=None, interp="linear", words=None, target_pos=None):
        """interp and words (the Wiener map in force) are those of this symbol's drain. target_pos
        is fine timing's target window position, or None when it is not valid."""
        sym = self.s.symbols[index]
        count, w_l = sym["count"], sym["win"]
        # every mode interpolates as from the target window, tau samples after this one
        tau = 0 if target_pos is None else ((target_pos - w_l + 32768) % 65536) - 32768
        phi = 2 * np.pi * tau / self.s.n_fft
        y = (sym["re"] + 1j * sym["im"]).astype(complex)
        delayed = self.ring[self.pointer]
        target = delayed["count"] if delayed else (count - 3) % SYM_MOD
        previous = self.ring[(self.pointer - 1) % 3]
        measure = delayed is None and previous is not None \
            and previous["count"] == (count - 1) % SYM_MOD
        slot_now = (count >> 2) & 1
        grid_values = np.zeros(self.grid, dtype=complex)
        grid_valid = np.zeros(self.grid, dtype=bool)
        grid_clean = np.zeros(self.grid, dtype=bool)
        for g in range(self.grid):
            k = 3 * g
            if sym["scattered"][k]:
                pilot = y[k] / (self.s.boost * (1 - 2 * self.s.prbs[k]))
                cands = [(count, pilot)]
                other = self.store[1 - slot_now][g]
                if other:
                    rotated = self.rotate(other[1], k, other[2], w_l)
                    cands.append((other[0], rotated))
                    self.phase_pairs.append((count, g, g % 4, pilot, rotated))
            else:
                cands = []
                for slot in range(2):
                    entry = self.store[slot][g]
                    if entry:
                        cands.append((entry[0], self.rotate(entry[1], k, entry[2], w_l)))
            grid_values[g], grid_valid[g], grid_clean[g] = self.weights(cands, target, k)
        self.loads.append({"win": w_l, "values": grid_values, "valid": grid_valid})
        # the delayed symbol is not sent after a cold start while any estimate holds a pilot
        send = delayed and (not self.cold or bool(np.all(grid_clean)))
        if send:
            self.cold = False
            rows = []
            linear = []
            if interp == "wiener":
                wiener, wiener_ok = wiener_interp(grid_values, grid_valid, self.s.k, words, phi)
            for k in range(self.s.k):
                g0, r = divmod(k, 3)
                left = grid_values[g0]
                right = grid_values[g0 + 1] if g0 + 1 < self.grid else left
                valid = grid_valid[g0] and (grid_valid[g0 + 1] if g0 + 1 < self.grid else True)
                held = left * np.exp(-1j * phi * r)
                if g0 + 1 < self.grid:
                    chan = held * (3 - r) / 3.0 + right * np.exp(1j * phi * (3 - r)) * r / 3.0
                else:
                    chan = held
                linear.append(chan)
                if interp == "hold":
                    chan = held
                if interp == "wiener":
                    chan, valid = wiener[k], wiener_ok[k]
                data = self.rotate(delayed["y"][k], k, delayed["win"], w_l)
                true = delayed["channel"][k] * CARRIER_SCALE \
                    * np.exp(2j * np.pi * self.s.bins[k] * sym["window"] / self.s.n_fft)
                rows.append((k, data, chan, valid, bool(delayed["scattered"][k]), true))
            self.outputs.append({"count": delayed["count"], "rows": rows, "tag": delayed,
                                 "cut": cut, "interp": interp, "linear": linear,
                                 "turned": target_pos is not None})
        if cut:
            self.loads.pop()
            self.invalidate(reset=(cut == "R"))
            return
        if measure:
            # Y(l) Y*(l-1) over the continual pilots, the previous symbol in this window
            total = 0j
            for k in np.flatnonzero(self.s.continual):
                total += y[k] * np.conj(self.rotate(previous["y"][k], k, previous["win"], w_l))
            if total != 0:
                self.own_step = int(np.round(np.angle(total) / (2 * np.pi) * 65536.0))
        for g in range(self.grid):
            k = 3 * g
            if sym["scattered"][k]:
                pilot = y[k] / (self.s.boost * (1 - 2 * self.s.prbs[k]))
                self.store[slot_now][g] = (count, pilot, w_l)
        self.ring[self.pointer] = {"count": count, "win": w_l, "window": sym["window"], "y": y,
                                   "scattered": sym["scattered"], "channel": sym["channel"],
                                   "sym_in_frame": sym["sym_in_frame"], "frame": sym["frame"],
                                   "frame_known": sym["frame_known"]}
        self.pointer = (self.pointer + 1) % 3
