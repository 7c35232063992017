"""OFDM transmitter at the elementary rate: carriers, pilots, TPS, IFFT and guard interval."""

from dataclasses import dataclass, field

import numpy as np

from . import maps, tps
from .params import (FRAMES_PER_SUPERFRAME, PILOT_BOOST, SYMBOL_COUNT_MODULO, SYMBOLS_PER_FRAME,
                     Geometry)

QAM_LEVELS = {"QPSK": 2, "16QAM": 4, "64QAM": 8}


def qam_points(constellation: str) -> np.ndarray:
    """Gray-free square constellation with unit mean power (only the points matter here)."""
    m = QAM_LEVELS[constellation]
    levels = np.arange(-(m - 1), m, 2, dtype=float)
    grid = (levels[:, None] + 1j * levels[None, :]).ravel()
    return grid / np.sqrt(np.mean(np.abs(grid) ** 2))


@dataclass
class TxConfig:
    geometry: Geometry
    constellation: str = "16QAM"
    first_symbol: int = 0  # superframe position (0..271) of the first transmitted symbol
    symbols: int = 16
    seed: int = 1
    tps_info: tps.TpsInfo = None
    prbs_poly: int = maps.PRBS_POLY
    prbs_seed: int = maps.PRBS_SEED
    # TPS fields sent from this symbol index on (a frame start), and one inverted TPS bit
    tps_change_at: int = -1
    tps_change_info: tps.TpsInfo = None
    tps_flip_at: int = -1


@dataclass
class TxResult:
    config: TxConfig
    signal: np.ndarray  # complex baseband at the elementary rate, mean power about 1
    carriers: np.ndarray  # (symbols, K) transmitted carrier values
    data_mask: np.ndarray  # (symbols, K) data carriers
    scattered: np.ndarray  # (symbols, K)
    continual: np.ndarray  # (K,)
    tps_carrier: np.ndarray  # (K,)
    positions: np.ndarray  # superframe position of each symbol
    tps_words: dict = field(default_factory=dict)  # frame -> 68 bits
    tps_words_after: dict = field(default_factory=dict)  # the same from tps_change_at on


def transmit(config: TxConfig) -> TxResult:
    g = config.geometry
    n_fft, n_car, n_guard = g.fft_size, g.carriers, g.guard_length
    info = config.tps_info or tps.TpsInfo(mode=g.mode, guard=g.guard,
                                          constellation=config.constellation)
    cp_list, tps_list = maps.carrier_maps(g.mode)
    continual = np.zeros(n_car, dtype=bool)
    continual[list(cp_list)] = True
    tps_carrier = np.zeros(n_car, dtype=bool)
    tps_carrier[list(tps_list)] = True
    reference = maps.pilot_reference(n_car, config.prbs_poly, config.prbs_seed)
    words = {f: tps.tps_word(f, info) for f in range(FRAMES_PER_SUPERFRAME)}
    words_after = {}
    if config.tps_change_at >= 0:
        words_after = {f: tps.tps_word(f, config.tps_change_info)
                       for f in range(FRAMES_PER_SUPERFRAME)}
    points = qam_points(config.constellation)
    rng = np.random.default_rng(config.seed)

    n_sym = config.symbols
    positions = (config.first_symbol + np.arange(n_sym)) % SYMBOL_COUNT_MODULO
    carriers = np.empty((n_sym, n_car), dtype=complex)
    scattered = np.zeros((n_sym, n_car), dtype=bool)
    data_mask = np.zeros((n_sym, n_car), dtype=bool)

    # the TPS state before the first symbol follows from its frame's bits so far
    tps_value = reference[tps_carrier].copy()
    first_l = positions[0] % SYMBOLS_PER_FRAME
    first_word = words[positions[0] // SYMBOLS_PER_FRAME]
    for j in range(1, first_l):
        if first_word[j]:
            tps_value = -tps_value

    if config.tps_change_at >= 0 and positions[config.tps_change_at] % SYMBOLS_PER_FRAME:
        raise ValueError("a TPS change starts at a frame boundary")

    for i, position in enumerate(positions):
        frame, l = divmod(int(position), SYMBOLS_PER_FRAME)
        sent = words_after if 0 <= config.tps_change_at <= i else words
        if l == 0:
            tps_value = reference[tps_carrier].copy()
        elif sent[frame][l] ^ (i == config.tps_flip_at):
            tps_value = -tps_value
        sp = maps.scattered_mask(n_car, l)
        pilot = sp | continual
        data = ~pilot & ~tps_carrier
        row = np.zeros(n_car, dtype=complex)
        row[data] = points[rng.integers(0, points.size, int(data.sum()))]
        row[pilot] = PILOT_BOOST * reference[pilot]
        row[tps_carrier] = tps_value
        carriers[i] = row
        scattered[i] = sp
        data_mask[i] = data

    spectrum = np.zeros((n_sym, n_fft), dtype=complex)
    bins = (np.arange(n_car) - g.centre) % n_fft
    spectrum[:, bins] = carriers
    useful = np.fft.ifft(spectrum, axis=1) * (n_fft / np.sqrt(n_car))
    symbols = np.concatenate([useful[:, n_fft - n_guard:], useful], axis=1)
    return TxResult(config, symbols.ravel(), carriers, data_mask, scattered, continual, tps_carrier,
                    positions, words, words_after)
