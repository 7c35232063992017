"""OFDM stream model for the acquisition and symbol window unit tests."""

import numpy as np

MODES = {"2K": (2048, 1705), "4K": (4096, 3409), "8K": (8192, 6817)}
GUARDS = {"1/32": 32, "1/16": 16, "1/8": 8, "1/4": 4}
MODE_CODE = {"2K": 0, "4K": 1, "8K": 2}
GUARD_CODE = {"1/32": 0, "1/16": 1, "1/8": 2, "1/4": 3}

SAMPLE_W = 14
SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1
COUNT_MOD = 1 << 24
PHASE_SCALE = 1 << 16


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


def channel(rng, signal, paths, cfo, snr_db, size):
    """Multipath (delay in samples, complex gain), carrier offset in carrier spacings, AWGN."""
    received = np.zeros(len(signal), complex)
    gains = np.array([gain for _, gain in paths], complex)
    gains = gains / np.sqrt(np.sum(np.abs(gains) ** 2))
    for (delay, _), gain in zip(paths, gains):
        received[delay:] += gain * signal[: len(signal) - delay]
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


def ofdm_stream(seed, mode, guard, symbols, cfo, snr_db, paths, rms=900.0, ppm=0.0):
    """Received stream starting at a random point of a symbol, with a receiver clock ppm fast.

    Returns (re, im, first_start) where first_start is the stream index of the first FFT-window
    sample of the first whole symbol of the first path, at the transmitter's clock."""
    rng = np.random.default_rng(seed)
    size, guard_length, symbol = geometry(mode, guard)
    signal = ofdm_symbols(rng, mode, guard, symbols + (2 if ppm else 1))
    received = channel(rng, signal, paths, cfo, snr_db, size)
    if ppm:
        received = sample_offset(received, ppm)
    skip = int(rng.integers(0, symbol))
    received = received[skip:skip + symbols * symbol]
    first_start = (symbol - skip + guard_length) % symbol
    re, im = quantize(received, rms)
    return re, im, first_start


def noise_stream(seed, length, rms=900.0):
    """Receiver noise alone."""
    rng = np.random.default_rng(seed)
    signal = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / np.sqrt(2)
    return quantize(signal, rms)
