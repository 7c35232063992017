"""Transmission geometry, rates and output scaling shared by the model's parts."""

from dataclasses import dataclass

CLOCK_HZ = 64e6
ADC_RATE_HZ = 16e6
CLOCKS_PER_ADC_SAMPLE = 4

SYMBOLS_PER_FRAME = 68
FRAMES_PER_SUPERFRAME = 4
SYMBOL_COUNT_MODULO = SYMBOLS_PER_FRAME * FRAMES_PER_SUPERFRAME

PILOT_BOOST = 4.0 / 3.0
SEARCH_SPAN = 64

# mode name -> (FFT size N, active carriers K)
MODES = {"2K": (2048, 1705), "4K": (4096, 3409), "8K": (8192, 6817)}

# guard name -> divisor of N
GUARDS = {"1/32": 32, "1/16": 16, "1/8": 8, "1/4": 4}

# channel bandwidth in MHz -> elementary rate 1/T in Hz
ELEMENTARY_RATE_HZ = {8: 64e6 / 7, 7: 8e6, 6: 48e6 / 7, 5: 40e6 / 7}

# AGC_TARGET reset value, E[I^2 + Q^2] / FS^2 in units of 2^-16 (about -20 dBFS)
AGC_TARGET = 655

# register encodings (msh_pkg)
MODE_CODE = {"2K": 0, "4K": 1, "8K": 2}
GUARD_CODE = {"1/32": 0, "1/16": 1, "1/8": 2, "1/4": 3}
BANDWIDTH_CODE = {8: 0, 7: 1, 6: 2, 5: 3}

# output stream scale: Z * 2^11, 16 bits
OUT_FRAC_BITS = 11
OUT_IQ_W = 16

# cold start at the requirements' conditions (rural, 15 dB, 20.3 carriers, 50 ppm)
COLD_START_GROUP = "cold_target"
COLD_ACQUISITION_SYMBOLS = 10  # acquisition complete after the first sample
COLD_TPS_LOCK_SYMBOLS = 84  # TPS lock after acquisition complete

# MER against the reference: the specification's 0.5 dB at 25 dB SNR holds for the default
# channel-estimate width, and a narrower build adds the quantization of its carriers and estimates
DEFAULT_CE_W = 12
MER_MARGIN_DB = 0.5
MER_TARGET_SNR_DB = 25.0


def ce_quantization_power(ce_w: int) -> float:
    """Rounding noise of one complex carrier-path word, relative to a data carrier's power, with
    the data carrier at the carrier format's RMS of 2^(CE_W-4) LSB."""
    step = 2.0 ** -(ce_w - 4)
    return 2 * step ** 2 / 12


def mer_margin_db(ce_w: int) -> float:
    """The build's MER bound below the reference, in dB, rounded up to 0.01 dB.

    The reference takes the same ADC words, so the ADC width adds nothing. The equalized carrier
    Y / H carries the rounding of Y and of H, each scaled by 1/|H|^2 like the channel noise, so
    against noise at 25 dB SNR the error power grows by (N + 2 q(CE_W)) / (N + 2 q(12)). A build at
    or above the default width keeps the specification's 0.5 dB."""
    import math
    noise = 10.0 ** (-MER_TARGET_SNR_DB / 10.0)
    grows = ((noise + 2 * ce_quantization_power(ce_w))
             / (noise + 2 * ce_quantization_power(DEFAULT_CE_W)))
    return MER_MARGIN_DB + math.ceil(100 * max(0.0, 10 * math.log10(grows))) / 100


@dataclass(frozen=True)
class Geometry:
    """One transmission mode at one guard interval and bandwidth."""

    mode: str
    guard: str
    bandwidth_mhz: int = 8

    @property
    def fft_size(self) -> int:
        return MODES[self.mode][0]

    @property
    def carriers(self) -> int:
        return MODES[self.mode][1]

    @property
    def guard_length(self) -> int:
        return self.fft_size // GUARDS[self.guard]

    @property
    def symbol_length(self) -> int:
        return self.fft_size + self.guard_length

    @property
    def elementary_rate(self) -> float:
        return ELEMENTARY_RATE_HZ[self.bandwidth_mhz]

    @property
    def carrier_spacing(self) -> float:
        return self.elementary_rate / self.fft_size

    @property
    def centre(self) -> int:
        return (self.carriers - 1) // 2

    @property
    def grid_positions(self) -> int:
        return (self.carriers - 1) // 3 + 1

    @property
    def clocks_per_symbol(self) -> float:
        return self.symbol_length * CLOCK_HZ / self.elementary_rate

    @property
    def adc_samples_per_symbol(self) -> float:
        return self.symbol_length * ADC_RATE_HZ / self.elementary_rate

    def carrier_shift(self) -> int:
        """Carrier-format shift s of the sequencer, floor(log2(N)/2) + 2."""
        return (self.fft_size.bit_length() - 1) // 2 + 2
