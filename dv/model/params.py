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

# register encodings (msh_pkg)
MODE_CODE = {"2K": 0, "4K": 1, "8K": 2}
GUARD_CODE = {"1/32": 0, "1/16": 1, "1/8": 2, "1/4": 3}
BANDWIDTH_CODE = {8: 0, 7: 1, 6: 2, 5: 3}

# output stream scale: Z * 2^11, 16 bits
OUT_FRAC_BITS = 11
OUT_IQ_W = 16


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
