"""The AGC loop of the Front end chapter, run on one branch's analog stream."""

import numpy as np

from . import channel
from .params import AGC_TARGET

HOLDOFF = 32
BLOCK = 256
# the word shows 9 clocks after the block's last sample, and the holdoff counts from that clock
UPDATE_SAMPLES = 3
SHIFT = 1
WORD_MAX = 1023


def level(value: int) -> int:
    """L(v), 256 log2(v) by the leading one and the eight bits below it."""
    value = int(value)
    if value <= 0:
        return 0
    e = value.bit_length() - 1
    f = ((value << 8) >> e) & 0xFF
    return 256 * e + f + (11 * f * (256 - f)) // 2 ** 13


def next_word(codes: np.ndarray, word: int, adc_w: int, target: int = AGC_TARGET,
              shift: int = SHIFT) -> int:
    """The word after one block of ADC codes (two columns)."""
    full = 2 ** (adc_w - 1) - 1
    codes = codes.astype(np.int64)
    power = int(np.sum(codes[:, 0] ** 2 + codes[:, 1] ** 2))
    clipped = int(np.sum((np.abs(codes[:, 0]) >= full) | (np.abs(codes[:, 1]) >= full)))
    error = level(target) - level(power) + 256 * (2 * adc_w - 10)
    step = (abs(error) * 12330) >> 16
    if clipped >= 4:
        word -= max(step, 96)
    else:
        word += (step >> shift) if error > 0 else -(step >> shift)
    return min(max(word, 0), WORD_MAX)


def word_sequence(analog: np.ndarray, adc_w: int, first_end: int, start_word: int):
    """The tuner word of every ADC sample when the first block ends with sample first_end:
    (word per sample, [(first sample of the word, word)])."""
    words = np.full(analog.size, start_word, dtype=np.int64)
    word = start_word
    end = first_end
    changes = []
    while end < analog.size:
        codes = channel.adc_quantize(analog[end - BLOCK + 1:end + 1], word, adc_w)
        word = next_word(codes, word, adc_w)
        first = end + UPDATE_SAMPLES
        words[first:] = word
        changes.append((first, word))
        end = first + HOLDOFF + BLOCK - 1
    return words, changes
