"""Floating-point reference receiver, the per-symbol reference for the design's output."""

from dataclasses import dataclass

import numpy as np
from scipy import fft as scipy_fft

from . import channel, maps, tps
from .params import ADC_RATE_HZ, GUARDS, MODES, PILOT_BOOST, SEARCH_SPAN, Geometry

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
    best = None
    for m in [mode] if mode else MODES:
        n_fft = MODES[m][0]
        for gname in [guard] if guard else GUARDS:
            n_guard = n_fft // GUARDS[gname]
            fold = min(FOLD_SYMBOLS, (r.size - n_fft - n_guard) // (n_fft + n_guard) - 1)
            if fold < 1:
                continue
            corr, power = _folded_correlation(r, n_fft, n_guard, fold)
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
    n_fft = g.fft_size
    walk = (np.arange(g.carriers + 2 * SEARCH_SPAN) - SEARCH_SPAN - g.centre) % n_fft
    d = y1[walk] * np.conj(y0[walk])
    cp = np.asarray(cp_list)
    metric = [abs(np.sum(d[cp + SEARCH_SPAN + m])) for m in range(-SEARCH_SPAN, SEARCH_SPAN + 1)]
    return int(np.argmax(metric)) - SEARCH_SPAN


def pilot_phase(y: np.ndarray) -> int:
    """l mod 4 of one symbol's active carriers, from carrier power by k modulo 12."""
    power = np.abs(y) ** 2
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
                     cp_list=None):
    """Time then frequency interpolation of the scattered pilots.

    carriers: (symbols, K); phases: l mod 4 per symbol; window_pos: window position per symbol in
    samples. A pilot of symbol s used for symbol i is first rotated by e^{+j2 pi b (w_i - w_s)/N}
    with b = k - (K-1)/2, which is what a window move of w_i - w_s does to a carrier.
    restarts: symbols with which the estimator starts empty, as at a warm wake. From such a
    symbol r on, a symbol i uses pilots of symbols r to i+3 only, so a grid position whose last
    pilot came before r holds its next pilot, turned back by its distance from i times the common
    phase step per symbol (measured on the continual pilots of cp_list from r on).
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
    steps = common_phase_steps(carriers, g, window_pos, cp_list) if restarts else None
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
    size = g.fft_size // 2
    spectrum = np.zeros(size, dtype=complex)
    spectrum[:h_grid_row.size] = h_grid_row * np.hanning(h_grid_row.size + 2)[1:-1]
    cir = np.abs(np.fft.ifft(spectrum)) ** 2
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
