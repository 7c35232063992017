"""OFDM stream model for the acquisition and symbol window unit tests."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.model.channel import PROFILES  # noqa: E402

MODES = {"2K": (2048, 1705), "4K": (4096, 3409), "8K": (8192, 6817)}
GUARDS = {"1/32": 32, "1/16": 16, "1/8": 8, "1/4": 4}
MODE_CODE = {"2K": 0, "4K": 1, "8K": 2}
GUARD_CODE = {"1/32": 0, "1/16": 1, "1/8": 2, "1/4": 3}

SAMPLE_W = 14
SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1
COUNT_MOD = 1 << 24
PHASE_SCALE = 1 << 16
# elementary rate of an 8 MHz channel
ELEMENTARY_RATE_HZ = 64e6 / 7
# zeros behind the stream before the frequency-domain delay, so no path wraps onto its start
DELAY_PAD = 1024


def geometry(mode, guard):
    """FFT size, guard length and symbol length in samples."""
    size = MODES[mode][0]
    guard_length = size // GUARDS[guard]
    return size, guard_length, size + guard_length


def ofdm_symbols(rng, mode, guard, count):
    """Transmitted baseband: random 16-QAM on the active carriers, cyclic prefix, unit power."""
    size, guard_length, _ = geometry(mode, guard)
    active = MODES[mode][1]
    levels = np.array([-3, -1, 1, 3]) / np.sqrt(10)
    bins = np.arange(active) - (active - 1) // 2
    out = []
    for _ in range(count):
        spectrum = np.zeros(size, complex)
        spectrum[bins % size] = rng.choice(levels, active) + 1j * rng.choice(levels, active)
        body = np.fft.ifft(spectrum) * size / np.sqrt(active)
        out.append(np.concatenate([body[-guard_length:], body]))
    return np.concatenate(out)


def microsecond_paths(paths_us):
    """Paths given as (delay in microseconds, complex gain), with their delays in samples of an
    8 MHz channel. 0.1 us is 0.914 sample."""
    return [(delay * 1e-6 * ELEMENTARY_RATE_HZ, complex(gain)) for delay, gain in paths_us]


def rural_paths(seed):
    """A draw of the rural profile of the channel model: its delays and mean powers, static
    Rayleigh gains. channel() scales the draw to unit power."""
    delays_us, powers_db = PROFILES["RA"]
    rng = np.random.default_rng(seed + 4000)
    powers = 10 ** (np.array(powers_db) / 10)
    powers = powers / powers.sum()
    gains = np.sqrt(powers / 2) * (rng.standard_normal(len(powers))
                                   + 1j * rng.standard_normal(len(powers)))
    return microsecond_paths(zip(delays_us, gains))


def fractional_multipath(signal, delays, gains):
    """Paths of any delay, band-limited: the whole stream is delayed in the frequency domain,
    with zeros behind it so no path wraps round onto its start."""
    length = 1 << int(np.ceil(np.log2(len(signal) + DELAY_PAD)))
    frequency = np.fft.fftfreq(length)
    response = np.zeros(length, complex)
    for delay, gain in zip(delays, gains):
        response += gain * np.exp(-2j * np.pi * frequency * delay)
    return np.fft.ifft(np.fft.fft(signal, length) * response)[:len(signal)]


def channel(rng, signal, paths, cfo, snr_db, size):
    """Multipath (delay in samples, complex gain), carrier offset in carrier spacings, AWGN.
    Whole-sample delays shift the stream, and a fractional one takes fractional_multipath."""
    received = np.zeros(len(signal), complex)
    gains = np.array([gain for _, gain in paths], complex)
    gains = gains / np.sqrt(np.sum(np.abs(gains) ** 2))
    delays = [delay for delay, _ in paths]
    if all(float(delay).is_integer() for delay in delays):
        for delay, gain in zip(delays, gains):
            delay = int(delay)
            received[delay:] += gain * signal[: len(signal) - delay]
    else:
        received = fractional_multipath(signal, delays, gains)
    n = np.arange(len(signal))
    received *= np.exp(2j * np.pi * cfo * n / size)
    noise_power = 10 ** (-snr_db / 10)
    received += np.sqrt(noise_power / 2) * (
        rng.standard_normal(len(signal)) + 1j * rng.standard_normal(len(signal)))
    return received


def quantize(signal, rms):
    """Scale to the given RMS in resampler units and round to SAMPLE_W-bit integers."""
    scaled = signal * rms
    re = np.clip(np.round(scaled.real), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(int)
    im = np.clip(np.round(scaled.imag), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(int)
    return re, im


def sample_offset(signal, ppm, taps=16):
    """The stream as a receiver clock ppm fast samples it, from the transmitter's sample 0 on, by
    windowed-sinc interpolation; the last 2 taps samples are dropped."""
    times = np.arange(int((len(signal) - 2 * taps) * (1.0 + ppm * 1e-6))) / (1.0 + ppm * 1e-6)
    base = np.floor(times).astype(int)
    frac = times - base
    padded = np.concatenate([np.zeros(taps, complex), signal, np.zeros(taps + 1, complex)])
    out = np.zeros(len(times), complex)
    for k in range(-taps + 1, taps + 1):
        arg = k - frac
        out += np.sinc(arg) * (0.5 + 0.5 * np.cos(np.pi * arg / taps)) * padded[base + k + taps]
    return out


def ofdm_stream(seed, mode, guard, symbols, cfo, snr_db, paths, rms=900.0, ppm=0.0, lead=0):
    """Received stream starting at a random point of a symbol, with a receiver clock ppm fast.
    With lead, that many whole symbols are sent and dropped ahead of the stream, so every path
    has arrived by its first sample.

    Returns (re, im, first_start) where first_start is the stream index of the first FFT-window
    sample of the first whole symbol of the first path, at the transmitter's clock."""
    rng = np.random.default_rng(seed)
    size, guard_length, symbol = geometry(mode, guard)
    signal = ofdm_symbols(rng, mode, guard, symbols + (2 if ppm else 1) + lead)
    received = channel(rng, signal, paths, cfo, snr_db, size)
    if ppm:
        received = sample_offset(received, ppm)
    skip = int(rng.integers(0, symbol))
    received = received[lead * symbol + skip:(lead + symbols) * symbol + skip]
    first_start = (symbol - skip + guard_length) % symbol
    re, im = quantize(received, rms)
    return re, im, first_start


def noise_stream(seed, length, rms=900.0):
    """Receiver noise alone."""
    rng = np.random.default_rng(seed)
    signal = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / np.sqrt(2)
    return quantize(signal, rms)


def branch_streams(seed, mode, guard, symbols, cfo, branches, rms=900.0):
    """Two or more receive branches of one transmission. Each branch is (paths, snr_db) with its
    own channel and noise, or None for noise alone, and the front end brings every branch to the
    same RMS. Returns ([(re, im), ...], first_start) as ofdm_stream does."""
    rng = np.random.default_rng(seed)
    size, guard_length, symbol = geometry(mode, guard)
    signal = ofdm_symbols(rng, mode, guard, symbols + 1)
    skip = int(rng.integers(0, symbol))
    first_start = (symbol - skip + guard_length) % symbol
    out = []
    for index, branch in enumerate(branches):
        branch_rng = np.random.default_rng(seed * 16 + index + 1)
        if branch is None:
            noise = (branch_rng.standard_normal(len(signal))
                     + 1j * branch_rng.standard_normal(len(signal))) / np.sqrt(2)
            received = noise
        else:
            paths, snr_db = branch
            received = channel(branch_rng, signal, paths, cfo, snr_db, size)
            received = received / np.sqrt(1.0 + 10 ** (-snr_db / 10))
        out.append(quantize(received[skip:skip + symbols * symbol], rms))
    return out, first_start


def rounded(re, im):
    """The unit's 8-bit rounding of the resampler samples."""
    def one(value):
        return np.clip(np.floor((np.asarray(value) + 16) / 32), -127, 127)
    return one(re) + 1j * one(im)


def normalized_correlation(re, im, size, window):
    """rho(n) = 2|c|/E of the cyclic-prefix correlation at lag size over the window ending at n,
    for every n from size + window - 1 on."""
    stream = rounded(re, im)
    products = stream[size:] * np.conj(stream[:-size])
    energies = np.abs(stream[size:]) ** 2 + np.abs(stream[:-size]) ** 2
    kernel = np.ones(window)
    c = np.convolve(products, kernel, "valid")
    e = np.convolve(energies, kernel, "valid")
    return 2 * np.abs(c) / np.maximum(e, 1e-9)


def mode_participants(streams, mode, threshold, margin=0.15):
    """Participants of a cold attempt under the two-branch rule: a branch takes part when its own
    mode correlator (lag N over N/32 samples) finds the mode, that is when it crosses the threshold
    at every symbol. We ask for a clear answer: a participant's per-symbol peak stays at least
    margin above the threshold at every symbol, and any other branch stays margin below it over
    the whole stream. Returns the mask, or raises when a branch is in between."""
    size = MODES[mode][0]
    mask = 0
    for index, (re, im) in enumerate(streams):
        rho = normalized_correlation(re, im, size, size // 32)
        symbol = size + size // 4
        peaks = [rho[start:start + symbol].max()
                 for start in range(0, len(rho) - symbol + 1, symbol)]
        if min(peaks) >= threshold * (1 + margin):
            mask |= 1 << index
        elif rho.max() >= threshold * (1 - margin):
            raise ValueError(f"branch {index}: mode peaks {min(peaks):.3f} to {rho.max():.3f} "
                             f"too near the threshold {threshold:.3f}")
    return mask


def warm_qualified(streams, size, guard_length, end_first, end_last, threshold, margin=0.15):
    """Qualified mask of a warm check: a branch qualifies when its own guard-matched correlation
    reaches the threshold between stream positions end_first and end_last. Raises when a branch's
    peak there lies within margin of the threshold."""
    mask = 0
    for index, (re, im) in enumerate(streams):
        rho = normalized_correlation(re, im, size, guard_length)
        offset = size + guard_length - 1
        peak = rho[end_first - offset:end_last - offset + 1].max()
        if peak >= threshold * (1 + margin):
            mask |= 1 << index
        elif peak >= threshold * (1 - margin):
            raise ValueError(f"branch {index}: warm peak {peak:.3f} too near the threshold")
    return mask
