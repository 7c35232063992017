"""Channel and tuner: multipath, carrier and sampling offsets, AWGN, and the ADC at 16 MS/s."""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .params import ADC_RATE_HZ, Geometry

# Power-delay profiles. Source: "Adaptive Baseband Processing Techniques for Cognitive Radio
# Systems", section 2.4.1, table 2.1 (rural area) and table 2.2 (urban area), first tap setting.
# Delays in microseconds, average powers in dB.
PROFILES = {
    "AWGN": ([0.0], [0.0]),
    "RA": ([0.0, 0.1, 0.2, 0.3, 0.4, 0.5], [0.0, -4.0, -8.0, -12.0, -16.0, -20.0]),
    "TU": ([0.0, 0.1, 0.3, 0.5, 0.8, 1.1, 1.3, 1.7, 2.3, 3.1, 3.2, 5.0],
           [-4.0, -3.0, 0.0, -2.6, -3.0, -5.0, -7.0, -5.0, -6.5, -8.6, -11.0, -10.0]),
}

# Tuner gain law: the tuner multiplies by 10^((g - 512) / 320), 1/16 dB per step of the gain
# word g and 0 dB at 512. The ADC maps +-1.0 to +-(2^(ADC_W-1) - 1), rounds and saturates. While
# tuner_enable is low the tuner delivers zeros.
GAIN_MID = 512
GAIN_STEPS_PER_20DB = 320
INTERP_HALF = 32
INTERP_BETA = 8.6
INTERP_PHASES = 8192


def tuner_gain(gain_word: int) -> float:
    return 10.0 ** ((gain_word - GAIN_MID) / GAIN_STEPS_PER_20DB)


def adc_quantize(x: np.ndarray, gain_word: int, adc_w: int) -> np.ndarray:
    """Complex analog samples to integer I/Q (two columns)."""
    full = 2 ** (adc_w - 1) - 1
    y = x * tuner_gain(gain_word) * full
    out = np.stack([np.round(y.real), np.round(y.imag)], axis=-1)
    return np.clip(out, -full - 1, full).astype(np.int32)


@lru_cache(maxsize=8)
def _kernel_table(cutoff: float):
    """Kaiser-windowed sinc sampled at INTERP_PHASES fractional positions."""
    half = int(np.ceil(INTERP_HALF / min(cutoff, 1.0)))
    taps = np.arange(-half + 1, half + 1)
    frac = np.arange(INTERP_PHASES + 1) / INTERP_PHASES
    distance = frac[:, None] - taps[None, :]
    ratio = np.clip(distance / half, -1.0, 1.0)
    table = cutoff * np.sinc(cutoff * distance) * np.i0(
        INTERP_BETA * np.sqrt(1.0 - ratio ** 2)) / np.i0(INTERP_BETA)
    return half, taps, table


def interpolate(x: np.ndarray, t: np.ndarray, cutoff: float = 1.0) -> np.ndarray:
    """x evaluated at fractional sample times t, band-limited to cutoff times the Nyquist band.

    Samples outside x are taken as zero. The fractional position is rounded to 1/INTERP_PHASES
    of a sample, which keeps the error below -70 dB across the occupied band.
    """
    half, taps, table = _kernel_table(float(cutoff))
    out = np.zeros(t.size, dtype=complex)
    padded = np.concatenate([np.zeros(half, complex), x, np.zeros(half + 1, complex)])
    chunk = 16384
    for start in range(0, t.size, chunk):
        tc = t[start:start + chunk]
        base = np.floor(tc)
        phase = np.rint((tc - base) * INTERP_PHASES).astype(np.int64)
        index = base.astype(np.int64)[:, None] + taps[None, :] + half
        gathered = padded[np.clip(index, 0, padded.size - 1)]
        out[start:start + chunk] = np.einsum("ij,ij->i", gathered, table[phase])
    return out


@dataclass
class ChannelConfig:
    profile: str = "AWGN"
    snr_db: float = 40.0  # carrier power to noise power in the occupied band
    offset_carriers: float = 0.0  # whole plus fractional carrier spacings, positive is higher
    sampling_ppm: float = 0.0  # positive: the ADC clock runs fast
    doppler_hz: float = 0.0
    level: float = 0.25  # RMS of the signal at the tuner input
    start: float = 0.0  # TX time of the first ADC sample, in elementary samples
    seed: int = 7
    delay_step: float = 0.0  # every path later by this many elementary samples ...
    delay_step_at: float = 0.0  # ... from this TX time (elementary samples) on
    echo_delay: float = 0.0  # ECHO profile: second path, elementary samples after the first
    echo_gain: float = 0.7  # ECHO profile: its amplitude against the first path
    offset_ramp: float = 0.0  # carrier offset change over the run, carrier spacings
    ppm_ramp: float = 0.0  # sampling offset change over the run, ppm
    paths: tuple = ()  # PATHS profile: (delay in elementary samples, complex gain) per path
    phases_only: bool = False  # static paths at the profile's mean amplitudes, random phases


def _branch_rng(seed: int, branch: int):
    # branch 0 keeps the one-branch draws; the others take their own streams of the same seed
    return np.random.default_rng(seed if branch == 0 else [seed, branch])


def path_gains(config: ChannelConfig, times_s: np.ndarray, elementary_rate: float = 64e6 / 7,
               branch: int = 0):
    """Delays in seconds and complex gains (paths, samples); total mean power 1. Every branch has
    the same delays and path powers and its own draw of the gains."""
    rng = _branch_rng(config.seed, branch)
    if config.profile == "ECHO":
        # two fixed paths, the echo at a random phase, total power 1
        delay_s = config.echo_delay / elementary_rate
        echo = config.echo_gain * np.exp(2j * np.pi * rng.uniform())
        gains = np.array([1.0, echo]) / np.sqrt(1.0 + config.echo_gain ** 2)
        return np.array([0.0, delay_s]), gains[:, None] * np.ones(times_s.size)[None, :]
    if config.profile == "PATHS":
        # the gains as given, with no normalization
        if not config.paths:
            raise ValueError("the PATHS profile has no paths")
        delays = np.array([delay for delay, _ in config.paths], dtype=float) / elementary_rate
        gains = np.array([gain for _, gain in config.paths], dtype=complex)
        return delays, gains[:, None] * np.ones(times_s.size)[None, :]
    delays_us, powers_db = PROFILES[config.profile]
    powers = 10.0 ** (np.array(powers_db) / 10.0)
    powers /= powers.sum()
    paths = len(delays_us)
    if config.profile == "AWGN":
        gains = np.ones((1, times_s.size), dtype=complex)
    elif config.doppler_hz == 0.0 and config.phases_only:
        static = np.exp(2j * np.pi * rng.uniform(size=paths))
        gains = (np.sqrt(powers) * static)[:, None] * np.ones(times_s.size)[None, :]
    elif config.doppler_hz == 0.0:
        static = (rng.normal(size=paths) + 1j * rng.normal(size=paths)) / np.sqrt(2.0)
        gains = (np.sqrt(powers) * static)[:, None] * np.ones(times_s.size)[None, :]
    else:
        # sum of sinusoids per path, Jakes spectrum
        rays = 16
        angle = rng.uniform(0, 2 * np.pi, (paths, rays))
        phase = rng.uniform(0, 2 * np.pi, (paths, rays))
        gains = np.zeros((paths, times_s.size), dtype=complex)
        for p in range(paths):
            for r in range(rays):
                gains[p] += np.exp(1j * (2 * np.pi * config.doppler_hz * np.cos(angle[p, r])
                                         * times_s + phase[p, r]))
            gains[p] *= np.sqrt(powers[p] / rays)
    return np.array(delays_us) * 1e-6, gains


def sample_times(config: ChannelConfig, fs: float, adc_samples: int) -> np.ndarray:
    """TX seconds of each ADC sample. With a ppm ramp the ADC period follows the offset of its
    own sample, so the clock offset changes linearly over the run."""
    n = np.arange(adc_samples)
    if not config.ppm_ramp:
        return config.start / fs + n / (ADC_RATE_HZ * (1.0 + config.sampling_ppm * 1e-6))
    ppm = config.sampling_ppm + config.ppm_ramp * n / max(adc_samples - 1, 1)
    periods = 1.0 / (ADC_RATE_HZ * (1.0 + ppm * 1e-6))
    return config.start / fs + np.concatenate([[0.0], np.cumsum(periods[:-1])])


def ramp_phase(config: ChannelConfig, geometry: Geometry, t: np.ndarray, t_run: np.ndarray):
    """Phase in turns that the carrier-offset ramp adds at TX times t; the offset rises linearly
    from the first to the last time of t_run."""
    if not config.offset_ramp:
        return np.zeros(t.size)
    span = t_run[-1] - t_run[0]
    rate = config.offset_ramp * geometry.carrier_spacing / span  # Hz per second
    return 0.5 * rate * (t - t_run[0]) ** 2


@dataclass
class Branch:
    """One receive antenna. Branch 0 takes the run's level and SNR where these are None.

    fault: "dead" leaves the signal out and gives noise at the branch's level, which is what its
    AGC brings it to; "stuck" makes the ADC deliver code whatever its input; "zeros" is a stuck
    code of zero; "lsb" makes the ADC deliver its own noise of about one LSB per rail, as with the
    tuner unpowered. signal_until: TX time in elementary samples from which the signal is left out
    and the noise rises to the branch's level, as its AGC would bring it."""

    snr_db: float = None
    level: float = None
    fault: str = ""
    code: tuple = (0, 0)
    signal_until: float = None


ADC_FAULTS = ("stuck", "zeros", "lsb")


def apply(tx_signal: np.ndarray, geometry: Geometry, config: ChannelConfig, adc_samples: int):
    """Analog samples at the tuner input, one per ADC sample, and the ideal noiseless part.

    Each path evaluates the transmitted signal at the ADC's sampling instants minus its delay by
    band-limited interpolation, so fractional delays, the rate change and a clock offset are one
    step."""
    fs = geometry.elementary_rate
    adc_rate = ADC_RATE_HZ * (1.0 + config.sampling_ppm * 1e-6)
    t_tx = sample_times(config, fs, adc_samples)  # TX seconds of each ADC sample
    delays, gains = path_gains(config, t_tx, fs)
    step = np.where(t_tx * fs >= config.delay_step_at, config.delay_step, 0.0) if \
        config.delay_step else 0.0
    received = np.zeros(adc_samples, dtype=complex)
    for p, delay in enumerate(delays):
        received += gains[p] * interpolate(tx_signal, (t_tx - delay) * fs - step)
    received *= np.exp(2j * np.pi * config.offset_carriers * geometry.carrier_spacing * t_tx)
    received *= np.exp(2j * np.pi * ramp_phase(config, geometry, t_tx, t_tx))
    clean = received * config.level

    # noise over the full ADC band, set so that the occupied band K/N * fs sees the given SNR
    occupied = geometry.carriers * geometry.carrier_spacing
    noise_power = config.level ** 2 * 10.0 ** (-config.snr_db / 10.0) * adc_rate / occupied
    rng = np.random.default_rng(config.seed + 1000003)
    noise = (rng.normal(size=adc_samples) + 1j * rng.normal(size=adc_samples)) * np.sqrt(
        noise_power / 2.0)
    return clean + noise, clean


def apply_branches(tx_signal: np.ndarray, geometry: Geometry, config: ChannelConfig, branches,
                   adc_samples: int):
    """apply for several antennas: (analog, clean) per branch. The branches share the path delays,
    the carrier and sampling offsets, the timing step and the ADC clock, and have their own path
    gains, level, SNR and noise. Branch 0 with the run's settings gives apply's streams to the
    bit. An ADC fault's analog stream is its ADC noise in LSB, which adc_words takes."""
    fs = geometry.elementary_rate
    adc_rate = ADC_RATE_HZ * (1.0 + config.sampling_ppm * 1e-6)
    t_tx = sample_times(config, fs, adc_samples)  # TX seconds of each ADC sample
    delays, _ = path_gains(config, t_tx[:1], fs)
    gains = [path_gains(config, t_tx, fs, a)[1] for a in range(len(branches))]
    step = np.where(t_tx * fs >= config.delay_step_at, config.delay_step, 0.0) if \
        config.delay_step else 0.0
    received = [np.zeros(adc_samples, dtype=complex) for _ in branches]
    for p, delay in enumerate(delays):
        path = interpolate(tx_signal, (t_tx - delay) * fs - step)
        for a in range(len(branches)):
            # numpy reuses a temporary operand and may swap the operands, which can change the
            # last bit, so each branch multiplies a fresh copy as the one-branch channel did
            received[a] += gains[a][p] * path.copy()
    offset = np.exp(2j * np.pi * config.offset_carriers * geometry.carrier_spacing * t_tx)
    ramp = np.exp(2j * np.pi * ramp_phase(config, geometry, t_tx, t_tx))

    # noise over the full ADC band, set so that the occupied band K/N * fs sees the given SNR
    occupied = geometry.carriers * geometry.carrier_spacing
    streams = []
    for a, branch in enumerate(branches):
        level = config.level if branch.level is None else branch.level
        snr_db = config.snr_db if branch.snr_db is None else branch.snr_db
        received[a] *= offset
        received[a] *= ramp
        clean = received[a] * level
        noise_power = level ** 2 * 10.0 ** (-snr_db / 10.0) * adc_rate / occupied
        if branch.fault == "dead" or branch.fault in ADC_FAULTS:
            clean = np.zeros(adc_samples, dtype=complex)
            noise_power = level ** 2
        if branch.fault in ADC_FAULTS:
            noise_power = 2.0
        rng = _branch_rng(config.seed + 1000003, a)
        noise = (rng.normal(size=adc_samples) + 1j * rng.normal(size=adc_samples)) * np.sqrt(
            noise_power / 2.0)
        if branch.signal_until is not None:
            lost = t_tx * fs >= branch.signal_until
            clean = np.where(lost, 0.0, clean)
            noise = np.where(lost, noise * level / np.sqrt(noise_power), noise)
        streams.append((clean + noise, clean))
    return streams


def adc_words(analog: np.ndarray, gain_word: int, adc_w: int, branch: Branch) -> np.ndarray:
    """ADC words of one branch (two columns): adc_quantize, or the branch's ADC fault."""
    if branch.fault == "lsb":
        full = 2 ** (adc_w - 1) - 1
        out = np.stack([np.round(analog.real), np.round(analog.imag)], axis=-1)
        return np.clip(out, -full - 1, full).astype(np.int32)
    if branch.fault in ("stuck", "zeros"):
        code = branch.code if branch.fault == "stuck" else (0, 0)
        return np.tile(np.array(code, dtype=np.int32), (analog.size, 1))
    return adc_quantize(analog, gain_word, adc_w)


def receiver_input(words: np.ndarray, adc_w: int, branch: Branch) -> np.ndarray:
    """The reference receiver's complex samples of one branch's ADC words.

    The design's input conditioning removes DC, and the channel puts none into a branch except a
    stuck code, so that code is taken out exactly and a stuck branch reaches the receiver as
    zeros."""
    full = 2 ** (adc_w - 1) - 1
    if branch.fault == "stuck":
        words = words - np.array(branch.code, dtype=np.int32)
    return (words[:, 0] + 1j * words[:, 1]) / full


def path_settings(config: dict, elementary_rate: float) -> dict:
    """ChannelConfig fields of a test's explicit paths: paths_us or paths_samples, each path as
    [delay, real, imaginary], and phases_only."""
    settings = {"phases_only": bool(config.get("phases_only", 0))}
    for key, scale in (("paths_us", elementary_rate * 1e-6), ("paths_samples", 1.0)):
        if config.get(key):
            settings["paths"] = tuple((float(delay) * scale, complex(re, im))
                                      for delay, re, im in config[key])
    if config.get("profile") == "PATHS" and "paths" not in settings:
        raise ValueError("the PATHS profile needs paths_us or paths_samples")
    return settings


def carrier_response(geometry: Geometry, config: ChannelConfig, branch: int = 0):
    """Static channel at each active carrier as transmitted, before the carrier offset."""
    delays, gains = path_gains(config, np.array([0.0]), geometry.elementary_rate, branch)
    f = (np.arange(geometry.carriers) - geometry.centre) * geometry.carrier_spacing
    return np.sum(gains[:, 0][:, None] * np.exp(-2j * np.pi * f[None, :] * delays[:, None]), axis=0)


def frequency_response(geometry: Geometry, config: ChannelConfig, time_s: float = 0.0,
                       branch: int = 0):
    """True channel per active carrier (static channels), for checks."""
    delays, gains = path_gains(config, np.array([time_s]), geometry.elementary_rate, branch)
    k = np.arange(geometry.carriers) - geometry.centre
    f = (k + config.offset_carriers) * geometry.carrier_spacing
    return np.sum(gains[:, 0][:, None] * np.exp(-2j * np.pi * f[None, :] * delays[:, None]), axis=0)
