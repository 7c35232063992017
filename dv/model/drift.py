"""Reference front end for a drifting channel: the known ramps are undone before the receiver."""

import numpy as np

from . import channel
from .params import ADC_RATE_HZ, Geometry


def elementary(adc: np.ndarray, geometry: Geometry, config: channel.ChannelConfig) -> np.ndarray:
    """ADC samples (complex) at the elementary rate on the transmitter's time axis, with the phase
    of the carrier-offset ramp removed, so only the offset at the run start is left to the
    receiver. Elementary sample m is TX time start + m."""
    fs = geometry.elementary_rate
    t_adc = channel.sample_times(config, fs, adc.size)
    count = int((t_adc[-1] - t_adc[0]) * fs) - 64
    t = t_adc[0] + np.arange(count) / fs
    position = np.interp(t, t_adc, np.arange(adc.size, dtype=float))
    r = channel.interpolate(adc, position, cutoff=fs / ADC_RATE_HZ)
    return r * np.exp(-2j * np.pi * channel.ramp_phase(config, geometry, t, t_adc))
