"""Floating-point reference receiver, the per-symbol reference for the design's output."""

from dataclasses import dataclass

import numpy as np
from scipy import fft as scipy_fft

from . import channel, maps, tps
from .params import (ADC_RATE_HZ, CLOCKS_PER_ADC_SAMPLE, GUARDS, MODES, PILOT_BOOST, SEARCH_SPAN,
                     Geometry)

FOLD_SYMBOLS = 6
FIRST_PATH_THRESHOLD = 0.1  # power relative to the strongest CIR sample
WINDOW_MARGIN = 8  # samples the window starts before the first path (FT_MARGIN reset value)


@dataclass
class Acquisition:
    mode: str
    guard: str
    guard_start: int  # elementary sample of a guard start
    frac_offset: float  # carrier spacings
    metric: float


@dataclass
class RxResult:
    geometry: Geometry
    acquisition: Acquisition
    integer_offset: int
    pilot_phase: int  # l mod 4 of symbol 0
    window_start: int  # elementary sample of the first window
    carriers: np.ndarray  # (symbols, K) received carriers, phase steps removed
    equalized: np.ndarray  # (symbols, K), NaN where no full estimate exists
    csi: np.ndarray  # (symbols, K) |H|^2
    estimated: np.ndarray  # (symbols,) bool: time interpolation had both neighbours
    window_times: np.ndarray  # elementary sample of each window start
    window_pos: np.ndarray  # window moves taken before each symbol, samples


def to_elementary(adc: np.ndarray, bandwidth_mhz: int, ppm_correction: float = 0.0) -> np.ndarray:
    """ADC samples (complex, 16 MS/s) to the elementary rate by band-limited interpolation."""
    fs = Geometry("2K", "1/4", bandwidth_mhz).elementary_rate
    step = ADC_RATE_HZ * (1.0 + ppm_correction * 1e-6) / fs
    count = int((adc.size - 1) / step) - 64
    return channel.interpolate(adc, np.arange(count) * step, cutoff=fs / ADC_RATE_HZ)


def _folded_correlation(r: np.ndarray, n_fft: int, n_guard: int, fold: int):
    period = n_fft + n_guard
    span = fold * period
    products = r[:span + n_guard] * np.conj(r[n_fft:span + n_guard + n_fft])
    energy = 0.5 * (np.abs(r[:span + n_guard]) ** 2 + np.abs(r[n_fft:span + n_guard + n_fft]) ** 2)
    cp = np.concatenate([[0], np.cumsum(products)])
    ce = np.concatenate([[0], np.cumsum(energy)])
    corr = cp[n_guard:n_guard + span] - cp[:span]
    power = ce[n_guard:n_guard + span] - ce[:span]
    corr_fold = corr.reshape(fold, period).sum(axis=0)
    power_fold = power.reshape(fold, period).sum(axis=0)
    return corr_fold, power_fold


def acquire(r: np.ndarray, mode: str = None, guard: str = None) -> Acquisition:
    """Mode, guard, coarse timing and fractional offset by CP correlation."""
    return _acquire_sum([r], mode, guard)


def _acquire_sum(streams, mode: str = None, guard: str = None) -> Acquisition:
    """acquire on the correlation and energy summed over the streams."""
    best = None
    size = streams[0].size
    for m in [mode] if mode else MODES:
        n_fft = MODES[m][0]
        for gname in [guard] if guard else GUARDS:
            n_guard = n_fft // GUARDS[gname]
            fold = min(FOLD_SYMBOLS, (size - n_fft - n_guard) // (n_fft + n_guard) - 1)
            if fold < 1:
                continue
            corr, power = _folded_correlation(streams[0], n_fft, n_guard, fold)
            for r in streams[1:]:
                more_corr, more_power = _folded_correlation(r, n_fft, n_guard, fold)
                corr, power = corr + more_corr, power + more_power
            metric = np.abs(corr) / np.maximum(power, 1e-30)
            peak = int(np.argmax(metric))
            if best is None or metric[peak] > best.metric:
                frac = -np.angle(corr[peak]) / (2 * np.pi)
                best = Acquisition(m, gname, peak, frac, float(metric[peak]))
    return best


def _symbols_fft(r, starts, n_fft):
    index = np.asarray(starts)[:, None] + np.arange(n_fft)[None, :]
    return scipy_fft.fft(r[index], axis=1, workers=-1)


def integer_search(y0: np.ndarray, y1: np.ndarray, g: Geometry, cp_list) -> int:
    """Integer offset from d(k) = Y1 Y0* summed over the continual pilots, for |m| <= 64."""
    return integer_search_sum([(y0, y1)], g, cp_list)


def integer_search_sum(pairs, g: Geometry, cp_list) -> int:
    """integer_search on d(k) summed over the (Y0, Y1) pairs of several branches."""
    n_fft = g.fft_size
    walk = (np.arange(g.carriers + 2 * SEARCH_SPAN) - SEARCH_SPAN - g.centre) % n_fft
    d = None
    for y0, y1 in pairs:
        term = y1[walk] * np.conj(y0[walk])
        d = term if d is None else d + term
    cp = np.asarray(cp_list)
    metric = [abs(np.sum(d[cp + SEARCH_SPAN + m])) for m in range(-SEARCH_SPAN, SEARCH_SPAN + 1)]
    return int(np.argmax(metric)) - SEARCH_SPAN


def pilot_phase(*branches: np.ndarray) -> int:
    """l mod 4 of one symbol's active carriers, from carrier power by k modulo 12 (summed over
    the branches given)."""
    power = np.abs(branches[0]) ** 2
    for y in branches[1:]:
        power = power + np.abs(y) ** 2
    classes = [power[c::12].mean() for c in (0, 3, 6, 9)]
    return int(np.argmax(classes))


def common_phase_steps(carriers, g: Geometry, window_pos, cp_list):
    """Common phase step of each symbol over the one before, in turns: the angle of the
    continual-pilot sum Y(l) Y*(l-1), with the earlier symbol brought to the later one's window."""
    cp = np.asarray(cp_list)
    turn = 2j * np.pi * (cp - g.centre) / g.fft_size
    sums = np.zeros(carriers.shape[0], dtype=complex)
    for i in range(1, carriers.shape[0]):
        earlier = carriers[i - 1, cp] * np.exp(turn * (window_pos[i] - window_pos[i - 1]))
        sums[i] = np.sum(carriers[i, cp] * np.conj(earlier))
    return sums


def channel_estimate(carriers, phases, g: Geometry, reference, window_pos=None, restarts=(),
                     cp_list=None, steps=None):
    """Time then frequency interpolation of the scattered pilots.

    carriers: (symbols, K); phases: l mod 4 per symbol; window_pos: window position per symbol in
    samples. A pilot of symbol s used for symbol i is first rotated by e^{+j2 pi b (w_i - w_s)/N}
    with b = k - (K-1)/2, which is what a window move of w_i - w_s does to a carrier.
    restarts: symbols with which the estimator starts empty, as at a warm wake. From such a
    symbol r on, a symbol i uses pilots of symbols r to i+3 only, so a grid position whose last
    pilot came before r holds its next pilot, turned back by its distance from i times the common
    phase step per symbol (measured on the continual pilots of cp_list from r on, or the angles of
    steps where given).
    Returns (H, full, grid estimates) where full marks symbols whose every grid position had a
    pilot within 3 symbols on both sides, or a held one after a restart.
    """
    n_sym, n_car = carriers.shape
    grid = np.arange(0, n_car, 3)
    window_pos = np.zeros(n_sym) if window_pos is None else np.asarray(window_pos, dtype=float)
    grid_bin = grid - g.centre
    pilots = np.full((n_sym, grid.size), np.nan + 0j)
    for i in range(n_sym):
        k = np.arange(3 * phases[i], n_car, 12)
        pilots[i, k // 3] = carriers[i, k] / (PILOT_BOOST * reference[k])
    restarts = sorted(int(r) for r in restarts)
    if restarts and steps is None:
        steps = common_phase_steps(carriers, g, window_pos, cp_list)
    h_grid = np.full((n_sym, grid.size), np.nan + 0j)
    full = np.zeros(n_sym, dtype=bool)
    q = np.arange(grid.size)
    for i in range(3, n_sym - 3):
        offset = (phases[i] - q) % 4  # symbols since this position's last pilot
        source_before = i - offset
        source_after = np.where(offset == 0, i, i - offset + 4)
        turn = 2j * np.pi * grid_bin / g.fft_size
        before = pilots[source_before, q] * np.exp(turn * (window_pos[i]
                                                          - window_pos[source_before]))
        after = pilots[source_after, q] * np.exp(turn * (window_pos[i]
                                                        - window_pos[source_after]))
        h_grid[i] = before + (after - before) * offset / 4.0
        first = max((r for r in restarts if r <= i), default=None)
        if first is not None and first > source_before.min():
            # the pairs since the restart give the step the held pilots are turned back by
            step = np.angle(np.sum(steps[first + 1:i + 4])) / (2 * np.pi)
            held = source_before < first
            distance = source_after[held] - i
            h_grid[i, held] = after[held] * np.exp(-2j * np.pi * distance * step)
        full[i] = True
    k = np.arange(n_car)
    low = np.minimum(k // 3, grid.size - 1)
    high = np.minimum(low + 1, grid.size - 1)
    weight = (k % 3) / 3.0
    h = h_grid[:, low] * (1 - weight) + h_grid[:, high] * weight
    return h, full, h_grid


def first_path(h_grid_row: np.ndarray, g: Geometry) -> float:
    """First path delay in samples relative to the window, from the pilot-grid CIR."""
    return _first_path_of(_cir_power(h_grid_row, g), g)


def _cir_power(h_grid_row: np.ndarray, g: Geometry) -> np.ndarray:
    spectrum = np.zeros(g.fft_size // 2, dtype=complex)
    spectrum[:h_grid_row.size] = h_grid_row * np.hanning(h_grid_row.size + 2)[1:-1]
    return np.abs(np.fft.ifft(spectrum)) ** 2


def _first_path_of(cir: np.ndarray, g: Geometry) -> float:
    size = g.fft_size // 2
    delay = np.arange(size) * g.fft_size / (3.0 * size)
    # delays beyond the guard wrap to negative (pre-echo relative to the window)
    period = g.fft_size / 3.0
    delay = np.where(delay > period - g.guard_length, delay - period, delay)
    strong = cir >= FIRST_PATH_THRESHOLD * cir.max()
    return float(np.min(delay[strong]))


def receive(adc: np.ndarray, bandwidth_mhz: int = 8, mode: str = None, guard: str = None,
            ppm_correction: float = 0.0, prbs_poly: int = maps.PRBS_POLY,
            prbs_seed: int = maps.PRBS_SEED, window_margin: int = WINDOW_MARGIN,
            window_moves=(), elementary: np.ndarray = None, restart_times=()) -> RxResult:
    """CP-correlation acquisition, FFT, integer search on continual pilots, pilot phase, time and
    linear frequency interpolation, one-tap equalization. The window is placed once from the CIR
    of the first estimates, window_margin samples before the first path.

    window_moves: (time, samples) pairs in elementary samples of the resampled stream; every
    window that starts at or after the time is moved by the samples (a known timing step).
    elementary: samples already at the elementary rate, which replace the resampled ADC samples.
    restart_times: elementary samples of the resampled stream; the channel estimator starts empty
    with the first window whose nominal start (before any window move) is at or after each."""
    r = to_elementary(adc, bandwidth_mhz, ppm_correction) if elementary is None else elementary
    acq = acquire(r, mode, guard)
    g = Geometry(acq.mode, acq.guard, bandwidth_mhz)
    n_fft, n_guard, period = g.fft_size, g.guard_length, g.symbol_length
    cp_list, _ = maps.carrier_maps(g.mode)
    reference = maps.pilot_reference(g.carriers, prbs_poly, prbs_seed)

    # NCO for the fractional part
    r = r * np.exp(-2j * np.pi * acq.frac_offset * np.arange(r.size) / n_fft)

    def demodulate(first_window):
        count = (r.size - first_window - n_fft - 2 * n_guard) // period + 1
        nominal = first_window + period * np.arange(count)
        position = np.zeros(count, dtype=int)
        for time, samples in window_moves:
            position += np.where(nominal >= time, int(samples), 0)
        starts = nominal + position
        spectra = _symbols_fft(r, starts, n_fft) / np.sqrt(n_fft)
        return starts, spectra, position

    window = (acq.guard_start + n_guard - n_guard // 8) % period
    starts, spectra, position = demodulate(window)
    offset = integer_search(spectra[0], spectra[1], g, cp_list)
    bins = (np.arange(g.carriers) - g.centre + offset) % n_fft

    def carriers_of(starts, spectra):
        step = np.exp(-2j * np.pi * offset * (starts - starts[0]) / n_fft)
        return spectra[:, bins] * step[:, None]

    carriers = carriers_of(starts, spectra)
    phase1 = pilot_phase(carriers[1])
    phases = (phase1 - 1 + np.arange(carriers.shape[0])) % 4
    _, full, h_grid = channel_estimate(carriers, phases, g, reference, position)

    # place the window once, just before the first path
    delays = [first_path(h_grid[i], g) for i in np.flatnonzero(full)[:4]]
    move = int(np.floor(np.median(delays))) - window_margin
    shift, window = divmod(window + move, period)
    starts, spectra, position = demodulate(window)
    carriers = carriers_of(starts, spectra)
    phases = (phase1 - 1 + shift + np.arange(carriers.shape[0])) % 4
    nominal = starts - position
    restarts = [int(np.searchsorted(nominal, t)) for t in restart_times]
    h, full, _ = channel_estimate(carriers, phases, g, reference, position, restarts, cp_list)
    with np.errstate(invalid="ignore", divide="ignore"):
        equalized = carriers / h
    return RxResult(g, acq, offset, int(phases[0]), int(window), carriers, equalized,
                    np.abs(h) ** 2, full, starts, position)


def mer_db(equalized: np.ndarray, transmitted: np.ndarray, mask: np.ndarray) -> float:
    """Modulation error ratio over the masked carriers, in dB."""
    error = equalized[mask] - transmitted[mask]
    return float(10 * np.log10(np.sum(np.abs(transmitted[mask]) ** 2) / np.sum(np.abs(error) ** 2)))


def tps_bits(result: RxResult) -> np.ndarray:
    """Differential TPS bits of the reference, one per demodulated symbol."""
    g = result.geometry
    _, tps_list = maps.carrier_maps(g.mode)
    index = np.array(tps_list)
    values = result.carriers[:, index].copy()
    # bring every symbol to the window of the first, so a move does not flip distant carriers
    turn = 2j * np.pi * (index - g.centre) / g.fft_size
    values *= np.exp(-turn[None, :] * result.window_pos[:, None])
    return tps.differential_bits(values)


# Two-branch build: the DIVERSITY reset values, the weight format and the tests' mode threshold
SETTLE = 8
NOISE_AVG = 3
SNR_FLOOR = 1024  # u8.8, 4.0
WEIGHT_ONE = 2 ** 15
MODE_THRESHOLD = 0.5


@dataclass
class BranchStates:
    """Branch states by symbol (rows) and branch (columns), as decided at the symbol's boundary,
    and the measurement of each symbol."""

    capturing: np.ndarray  # bool
    in_service: np.ndarray  # bool
    weights: np.ndarray  # u1.15 weights of the symbol's tag
    noise: np.ndarray  # last full average N_a at the boundary, NaN before the first
    pilot: np.ndarray  # last full average P_a at the boundary
    qualified: np.ndarray  # bool
    noise_sums: np.ndarray  # n of the symbol's measurement, NaN where the branch counts none
    pilot_sums: np.ndarray  # p of the symbol's measurement
    low: np.ndarray  # (symbols,) bool, the summed continual pilots are low


@dataclass
class BranchResult:
    geometry: Geometry
    acquisition: Acquisition
    participants: np.ndarray  # (branches,) bool, the branches that took part in acquisition
    integer_offset: int
    pilot_phase: int
    window_start: int
    carriers: list  # per branch (symbols, K)
    estimates: list  # per branch H (symbols, K)
    branch_estimated: np.ndarray  # (symbols, branches) the branch's estimator sends the symbol
    equalized: np.ndarray  # (symbols, K) combined carriers, NaN where the symbol is not sent
    csi: np.ndarray  # (symbols, K) sum w |H|^2 with w in units of one
    estimated: np.ndarray  # (symbols,) the symbol is sent
    window_times: np.ndarray
    window_pos: np.ndarray
    states: BranchStates


def acquire_branches(streams, mode: str = None, guard: str = None,
                     threshold: float = MODE_THRESHOLD):
    """Acquisition over the enabled branches: (result, participant mask). The mode is the one
    that the strongest branch finds, a participant is a branch whose own normalized correlation at
    that mode reaches the threshold, and the guard, timing and offset come from the correlation and
    energy summed over the participants."""
    if len(streams) == 1:
        return acquire(streams[0], mode, guard), np.array([True])
    own = [_acquire_sum([r], mode, guard) for r in streams]
    found = max(own, key=lambda a: a.metric).mode
    participants = np.array([_acquire_sum([r], found, guard).metric >= threshold
                             for r in streams])
    if not participants.any():
        # the design takes a mode only from a branch's own crossings, so it would not finish; the
        # model goes on with the strongest branch
        participants[int(np.argmax([a.metric for a in own]))] = True
    chosen = [r for r, taking in zip(streams, participants) if taking]
    return _acquire_sum(chosen, found, guard), participants


def store_scale(g: Geometry, adc_w: int) -> float:
    """Search store LSB per unit of the model's carriers: the ADC code to 14-bit full scale, the
    unscaled transform (sqrt(N) of the model's), the sequencer's shift and the store's
    CE_W - 8, which together leave floor(log2(N) / 2) + 6 bits whatever CE_W is."""
    full = 2 ** (adc_w - 1) - 1
    shift = (g.fft_size.bit_length() - 1) // 2 + 6
    return full * 2.0 ** (14 - adc_w) * np.sqrt(g.fft_size) / 2.0 ** shift


def store_values(values: np.ndarray, scale: float) -> np.ndarray:
    """8+8-bit store values, rounded half up and saturated."""
    def rail(x):
        return np.clip(np.floor(x * scale + 0.5), -128, 127)
    return rail(values.real) + 1j * rail(values.imag)


def pilot_products(carriers, g: Geometry, window_pos, cp_list, scale: float = None):
    """Continual-pilot products y y'* of each symbol with the one before, the earlier symbol
    brought to the later one's window, and the powers |y|^2 and |y'|^2; row 0 is zero. With a
    scale the pilots are the search store's 8+8-bit values at that scale."""
    cp = np.asarray(cp_list)
    turn = 2j * np.pi * (cp - g.centre) / g.fft_size
    y = carriers[:, cp]
    if scale is not None:
        y = store_values(y, scale)
    earlier = np.zeros_like(y)
    earlier[1:] = y[:-1] * np.exp(turn[None, :] * np.diff(np.asarray(window_pos))[:, None])
    return y * np.conj(earlier), np.abs(y) ** 2, np.abs(earlier) ** 2


def branch_states(carriers, g: Geometry, window_pos, cp_list, participants, capture_from,
                  first_tracked: int = 2, noise_avg: int = NOISE_AVG,
                  snr_floor: int = SNR_FLOOR, scale: float = None) -> BranchStates:
    """The branch states, noise and pilot averages, qualification and weights, symbol by symbol.

    capture_from: per branch, the first symbol it captures (0 for a branch enabled at the start,
    None for one never enabled). Symbol first_tracked is the first tracked walk, so symbol
    first_tracked + 1 is the first one measured. scale: the search store's LSB per unit of the
    carriers, for the 8+8-bit pilots of the sums (None keeps them unrounded). At boundary i the states and the weights of
    symbol i are decided from the averages complete by then, and then symbol i is measured."""
    branches = len(carriers)
    count = carriers[0].shape[0]
    bins = np.asarray(cp_list) - g.centre
    products = [pilot_products(c, g, window_pos, cp_list, scale) for c in carriers]
    block = 2 ** noise_avg

    shape = (count, branches)
    capturing = np.zeros(shape, bool)
    in_service = np.zeros(shape, bool)
    weights = np.zeros(shape, dtype=np.int64)
    noise = np.full(shape, np.nan)
    pilot = np.full(shape, np.nan)
    qualified = np.zeros(shape, bool)
    noise_sums = np.full(shape, np.nan)
    pilot_sums = np.full(shape, np.nan)
    low = np.zeros(count, bool)

    average = [None] * branches  # (N_a, P_a) of the last full block
    sums = [[0.0, 0.0, 0] for _ in range(branches)]
    serving = np.array([bool(p) and f == 0 for p, f in zip(participants, capture_from)])
    weight = np.where(serving, WEIGHT_ONE, 0)

    def passes(a):
        return average[a] is not None and 512 * average[a][1] > snr_floor * average[a][0]

    for i in range(count):
        capturing[i] = [f is not None and i >= f for f in capture_from]
        for a in range(branches):
            if capture_from[a] is not None and capture_from[a] > 0 and i == capture_from[a]:
                average[a], sums[a] = None, [0.0, 0.0, 0]

        # joins and leaves, and the weights of the symbol's tag
        kept = serving.copy()
        for a in range(branches):
            if serving[a] and average[a] is not None and not passes(a):
                serving[a] = False
            elif not serving[a] and capturing[i, a] and passes(a):
                serving[a] = True
        if not serving.any():
            serving = kept
        reference = [a for a in range(branches) if serving[a] and passes(a)]
        if reference:
            least = min(average[a][0] for a in reference)
            weight = np.zeros(branches, dtype=np.int64)
            for a in reference:
                weight[a] = WEIGHT_ONE if average[a][0] == least else int(
                    np.floor(WEIGHT_ONE * least / average[a][0] + 0.5))
        in_service[i] = serving
        weights[i] = weight
        qualified[i] = [passes(a) for a in range(branches)]
        noise[i] = [np.nan if v is None else v[0] for v in average]
        pilot[i] = [np.nan if v is None else v[1] for v in average]

        # the measurement: common phase and slope from the branches in service, then each
        # capturing branch's noise and pilot sums
        if i < first_tracked + 1:
            continue
        whole = positive = negative = 0j
        power = 0.0
        for a in np.flatnonzero(serving):
            d, y_power, _ = products[a]
            whole += np.sum(d[i])
            positive += np.sum(d[i][bins > 0])
            negative += np.sum(d[i][bins < 0])
            power += np.sum(y_power[i])
        low[i] = 2 * abs(whole) <= power
        if low[i]:
            continue
        a_low = np.angle(negative) / (2 * np.pi)
        slope = (np.angle(positive) / (2 * np.pi) - a_low + 0.5) % 1.0 - 0.5
        error = a_low + slope / 2
        psi = error + 2 * slope * bins / g.fft_size
        for a in range(branches):
            if not (capturing[i, a] and capturing[i - 1, a]):
                continue
            d, y_power, earlier_power = products[a]
            t = np.real(d[i] * np.exp(-2j * np.pi * psi))
            noise_sums[i, a] = max(0.0, np.sum(y_power[i] + earlier_power[i]) - 2 * np.sum(t))
            pilot_sums[i, a] = np.sum(y_power[i])
            sums[a][0] += noise_sums[i, a]
            sums[a][1] += pilot_sums[i, a]
            sums[a][2] += 1
            if sums[a][2] == block:
                average[a] = (sums[a][0], sums[a][1])
                sums[a] = [0.0, 0.0, 0]
    return BranchStates(capturing, in_service, weights, noise, pilot, qualified, noise_sums,
                        pilot_sums, low)


def combine(carriers, estimates, usable, weights):
    """Maximum-ratio combination of one symbol: Z = sum w H* Y / sum w |H|^2 and the CSI
    sum w |H|^2 over the branches whose term is usable, w in units of one. A carrier with a single
    term takes Y / H, which is the same value and keeps one branch equal to the one-branch
    receiver to the bit."""
    terms = [a for a in range(len(carriers)) if usable[a] and weights[a] > 0]
    if len(terms) == 1:
        a = terms[0]
        w = weights[a] / WEIGHT_ONE
        with np.errstate(invalid="ignore", divide="ignore"):
            return carriers[a] / estimates[a], w * np.abs(estimates[a]) ** 2
    numerator = 0j
    denominator = 0.0
    for a in terms:
        w = weights[a] / WEIGHT_ONE
        numerator = numerator + w * np.conj(estimates[a]) * carriers[a]
        denominator = denominator + w * np.abs(estimates[a]) ** 2
    with np.errstate(invalid="ignore", divide="ignore"):
        z = np.where(denominator > 0, numerator / denominator, 0j)
    return z, denominator


def receive_branches(adc_streams, bandwidth_mhz: int = 8, mode: str = None, guard: str = None,
                     ppm_correction: float = 0.0, prbs_poly: int = maps.PRBS_POLY,
                     prbs_seed: int = maps.PRBS_SEED, window_margin: int = WINDOW_MARGIN,
                     window_moves=(), elementary=None, restart_times=(), enable_at=None,
                     settle: int = SETTLE, noise_avg: int = NOISE_AVG, snr_floor: int = SNR_FLOOR,
                     first_tracked: int = 2, mode_threshold: float = MODE_THRESHOLD,
                     acquired_clock: int = None, adc_w: int = None):
    """receive for several branches by the two-branch rules.

    adc_streams: one stream per branch. enable_at: per branch, 0 for a branch enabled at the
    cold start, a symbol boundary n for one enabled there (it captures from n + settle + 1), or
    None for one never enabled; every branch is enabled at the start by default. elementary:
    one array per branch, or None. acquired_clock: the clock by which acquisition completed
    (ADC sample 0 at clock 0); the first window that starts after it is the search walk A, so
    A + 2 replaces first_tracked. adc_w: the ADC width, which puts the noise and pilot sums on
    the search store's 8+8-bit values."""
    branches = len(adc_streams)
    enable_at = [0] * branches if enable_at is None else list(enable_at)
    if elementary is None:
        r = [to_elementary(adc, bandwidth_mhz, ppm_correction) for adc in adc_streams]
    else:
        r = list(elementary)
    starting = [a for a in range(branches) if enable_at[a] == 0]
    acq, taking = acquire_branches([r[a] for a in starting], mode, guard, mode_threshold)
    participants = np.zeros(branches, bool)
    participants[starting] = taking
    capture_from = [None if n is None else (0 if n == 0 else n + settle + 1) for n in enable_at]
    g = Geometry(acq.mode, acq.guard, bandwidth_mhz)
    n_fft, n_guard, period = g.fft_size, g.guard_length, g.symbol_length
    cp_list, _ = maps.carrier_maps(g.mode)
    reference = maps.pilot_reference(g.carriers, prbs_poly, prbs_seed)

    # NCO for the fractional part, the one-branch expression for each branch
    r = [x * np.exp(-2j * np.pi * acq.frac_offset * np.arange(x.size) / n_fft) for x in r]

    def demodulate(first_window):
        count = (r[0].size - first_window - n_fft - 2 * n_guard) // period + 1
        nominal = first_window + period * np.arange(count)
        position = np.zeros(count, dtype=int)
        for time, samples in window_moves:
            position += np.where(nominal >= time, int(samples), 0)
        starts = nominal + position
        spectra = [_symbols_fft(x, starts, n_fft) / np.sqrt(n_fft) for x in r]
        return starts, spectra, position

    window = (acq.guard_start + n_guard - n_guard // 8) % period
    starts, spectra, position = demodulate(window)
    searching = [a for a in range(branches) if participants[a]]
    offset = integer_search_sum([(spectra[a][0], spectra[a][1]) for a in searching], g, cp_list)
    bins = (np.arange(g.carriers) - g.centre + offset) % n_fft

    def carriers_of(starts, spectra):
        step = np.exp(-2j * np.pi * offset * (starts - starts[0]) / n_fft)
        return [x[:, bins] * step[:, None] for x in spectra]

    scale = None if adc_w is None else store_scale(g, adc_w)

    def tracked_from(starts):
        if acquired_clock is None:
            return first_tracked
        clocks = starts * ADC_RATE_HZ * (1.0 + ppm_correction * 1e-6) / g.elementary_rate
        walk_a = int(np.searchsorted(clocks * CLOCKS_PER_ADC_SAMPLE, acquired_clock,
                                     side="right"))
        return walk_a + 2

    def estimate(carriers, phases, position, restarts, starts):
        states = branch_states(carriers, g, position, cp_list, participants, capture_from,
                               tracked_from(starts), noise_avg, snr_floor, scale)
        steps = None
        if restarts:
            own = [common_phase_steps(c, g, position, cp_list) for c in carriers]
            steps = np.zeros(carriers[0].shape[0], dtype=complex)
            for a in range(branches):
                steps = np.where(states.in_service[:, a], steps + own[a], steps)
        h, full, h_grid = [], [], []
        for a in range(branches):
            result = channel_estimate(carriers[a], phases, g, reference, position, restarts,
                                      cp_list, steps)
            # a branch enabled mid-run starts cold with its first captured symbol c, so its
            # first two-sided estimate is for c + 3
            first = capture_from[a]
            sends = np.zeros_like(result[1]) if first is None else result[1].copy()
            if first:
                sends[:first + 3] = False
            h.append(result[0])
            full.append(sends)
            h_grid.append(result[2])
        return states, h, np.array(full).T, h_grid

    carriers = carriers_of(starts, spectra)
    phase1 = pilot_phase(*[carriers[a][1] for a in searching])
    phases = (phase1 - 1 + np.arange(carriers[0].shape[0])) % 4
    states, _, full, h_grid = estimate(carriers, phases, position, [], starts)

    # place the window once, just before the first path of the weighted profile
    contributing = (states.weights > 0) & full
    delays = []
    for i in np.flatnonzero(contributing.any(axis=1))[:4]:
        profile = None
        for a in np.flatnonzero(contributing[i]):
            term = _cir_power(h_grid[a][i], g) * (states.weights[i, a] / WEIGHT_ONE)
            profile = term if profile is None else profile + term
        delays.append(_first_path_of(profile, g))
    move = int(np.floor(np.median(delays))) - window_margin
    shift, window = divmod(window + move, period)
    starts, spectra, position = demodulate(window)
    carriers = carriers_of(starts, spectra)
    phases = (phase1 - 1 + shift + np.arange(carriers[0].shape[0])) % 4
    nominal = starts - position
    restarts = [int(np.searchsorted(nominal, t)) for t in restart_times]
    states, h, full, _ = estimate(carriers, phases, position, restarts, starts)

    count, k = carriers[0].shape
    equalized = np.full((count, k), np.nan + 0j)
    csi = np.full((count, k), np.nan)
    usable = full & (states.weights > 0)
    sent = usable.any(axis=1)
    for i in np.flatnonzero(sent):
        equalized[i], csi[i] = combine([c[i] for c in carriers], [x[i] for x in h], usable[i],
                                       states.weights[i])
    return BranchResult(g, acq, participants, offset, int(phases[0]), int(window), carriers, h,
                        full, equalized, csi, sent, starts, position, states)


def tps_bits_branches(result: BranchResult) -> np.ndarray:
    """tps_bits with the differential products summed over the branches in service that captured
    the symbol before as well."""
    g = result.geometry
    _, tps_list = maps.carrier_maps(g.mode)
    index = np.array(tps_list)
    turn = 2j * np.pi * (index - g.centre) / g.fft_size
    states = result.states
    metric = np.zeros(result.window_pos.size)
    for a, carriers in enumerate(result.carriers):
        values = carriers[:, index] * np.exp(-turn[None, :] * result.window_pos[:, None])
        counts = states.in_service[1:, a] & states.capturing[:-1, a]
        real = np.sum((values[1:] * np.conj(values[:-1])).real, axis=1)
        metric[1:] += np.where(counts, real, 0.0)
    bits = np.zeros(metric.size, dtype=np.uint8)
    bits[1:] = (metric[1:] < 0).astype(np.uint8)
    return bits
