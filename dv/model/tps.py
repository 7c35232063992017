"""TPS word construction, BCH(67,53) parity and the reference decoder."""

from dataclasses import dataclass

import numpy as np

from .params import SYMBOLS_PER_FRAME

TPS_BITS = 68
SYNC_EVEN = 0b0011010111101110  # frames 0 and 2 of the superframe
SYNC_ODD = SYNC_EVEN ^ 0xFFFF  # frames 1 and 3
PARITY_POLY = 0x4377  # x^14 + x^9 + x^8 + x^6 + x^5 + x^4 + x^2 + x + 1
PARITY_BITS = 14

CONSTELLATION_CODE = {"QPSK": 0, "16QAM": 1, "64QAM": 2}
GUARD_TPS_CODE = {"1/32": 0, "1/16": 1, "1/8": 2, "1/4": 3}
MODE_TPS_CODE = {"2K": 0, "8K": 1, "4K": 2}
LENGTH_WITH_CELL_ID = 0b011111


@dataclass(frozen=True)
class TpsInfo:
    mode: str = "2K"
    guard: str = "1/4"
    constellation: str = "16QAM"
    hierarchy: int = 0
    rate_hp: int = 1
    rate_lp: int = 1
    cell_id: int = 0x5AC3
    reserved: int = 0


def _put(bits, first, width, value):
    for i in range(width):
        bits[first + i] = (value >> (width - 1 - i)) & 1


def parity(info_bits) -> list:
    """Parity s54..s67 for information bits s1..s53 (list of 53 bits), MSB first."""
    remainder = 0
    for b in list(info_bits) + [0] * PARITY_BITS:
        remainder = (remainder << 1) | int(b)
        if remainder >> PARITY_BITS:
            remainder ^= PARITY_POLY
    return [(remainder >> (PARITY_BITS - 1 - i)) & 1 for i in range(PARITY_BITS)]


def syndrome(codeword_bits, poly: int = PARITY_POLY) -> int:
    """Remainder of s1..s67 (67 bits, s1 first) divided by the generator; zero when valid."""
    width = poly.bit_length() - 1
    remainder = 0
    for b in codeword_bits:
        remainder = (remainder << 1) | int(b)
        if remainder >> width:
            remainder ^= poly
    return remainder


def tps_word(frame: int, info: TpsInfo) -> np.ndarray:
    """The 68 bits s0..s67 of frame 0..3 of the superframe."""
    bits = [0] * TPS_BITS
    _put(bits, 1, 16, SYNC_EVEN if frame % 2 == 0 else SYNC_ODD)
    _put(bits, 17, 6, LENGTH_WITH_CELL_ID)
    _put(bits, 23, 2, frame % 4)
    _put(bits, 25, 2, CONSTELLATION_CODE[info.constellation])
    _put(bits, 27, 3, info.hierarchy)
    _put(bits, 30, 3, info.rate_hp)
    _put(bits, 33, 3, info.rate_lp)
    _put(bits, 36, 2, GUARD_TPS_CODE[info.guard])
    _put(bits, 38, 2, MODE_TPS_CODE[info.mode])
    cell_byte = (info.cell_id >> 8) & 0xFF if frame % 2 == 0 else info.cell_id & 0xFF
    _put(bits, 40, 8, cell_byte)
    _put(bits, 48, 6, info.reserved)
    bits[54:68] = parity(bits[1:54])
    return np.array(bits, dtype=np.uint8)


def word_value(bits) -> int:
    """s0 as the most significant of 68 bits."""
    value = 0
    for b in bits:
        value = (value << 1) | int(b)
    return value


def differential_bits(tps_carriers: np.ndarray) -> np.ndarray:
    """DBPSK decision per symbol, combined over the TPS carriers.

    tps_carriers is (symbols, carriers) of received values with the per-symbol phase steps already
    removed. Bit j is the decision between symbols j-1 and j (bit 0 has no predecessor and is 0).
    """
    products = tps_carriers[1:] * np.conj(tps_carriers[:-1])
    metric = np.sum(products.real, axis=1)
    bits = np.zeros(tps_carriers.shape[0], dtype=np.uint8)
    bits[1:] = (metric < 0).astype(np.uint8)
    return bits


@dataclass
class TpsDecode:
    frame_start: int  # index of the symbol carrying s0 of the first complete frame
    words: list  # 68-bit arrays, one per complete frame found
    syndromes: list


def decode(bits: np.ndarray) -> TpsDecode:
    """Find a sync word in the differential bit stream and cut complete frames.

    bits[j] is s_{l} of the symbol j. A frame starts at the symbol whose next 16 bits are a sync
    word; s0 of each frame is taken as 0 since it carries nothing. As in the decoder's
    specification, a sync word whose first codeword has a nonzero syndrome is a false one, and the
    search goes on after it.
    """
    stream = [int(b) for b in bits]
    start = None
    for j in range(len(stream) - 16):
        value = 0
        for b in stream[j + 1:j + 17]:
            value = (value << 1) | b
        if value not in (SYNC_EVEN, SYNC_ODD):
            continue
        first = stream[j + 1:j + SYMBOLS_PER_FRAME]
        if len(first) == SYMBOLS_PER_FRAME - 1 and syndrome(first) != 0:
            continue
        start = j
        break
    if start is None:
        return TpsDecode(-1, [], [])
    words, syndromes = [], []
    j = start
    while j + SYMBOLS_PER_FRAME <= len(stream):
        word = np.array([0] + stream[j + 1:j + SYMBOLS_PER_FRAME], dtype=np.uint8)
        words.append(word)
        syndromes.append(syndrome(word[1:]))
        j += SYMBOLS_PER_FRAME
    return TpsDecode(start, words, syndromes)
