import json
import math

import numpy as np

from .fixed import round_shift, to_fixed

TICKS_PER_SECOND = 81.84e6
TICKS_PER_MS = 81840
SECONDS_PER_DAY = 86400.0

# the oscillator keeps its time error in units of 2**-64 tick
STATE_FRAC = 64
MEAS_FRAC = 32

DEFAULTS = dict(
    wfm_adev_1s=1e-11,
    rwfm_per_sqrt_s=2e-14,
    aging_per_day=5e-10,
    freq_offset=0.0,
    bias_ns=0.0,
    dac_gain=-1e-12,
    dac_center=0x80000,
    meas_noise_ns=5.0,
)


def load_scenario(path):
    with open(path) as handle:
        return json.load(handle)


class Oscillator:
    """Receiver clock bias driven by free-running noise, aging and the DAC.

    The bias x grows with the fractional frequency y of the oscillator
    (a fast clock reads ahead, so pseudoranges and the bias grow). The
    DAC adds dac_gain * (word - dac_center) to y. Free-running increments
    are drawn per epoch from one seeded generator, so two loops fed from
    one instance see the same noise realization.
    """

    def __init__(self, params, seed):
        self.params = dict(DEFAULTS)
        self.params.update(params)
        self.rng = np.random.default_rng(seed)
        self.time_s = 0.0
        self.random_walk = 0.0
        self.gain_q = to_fixed(self.params["dac_gain"] * TICKS_PER_MS, STATE_FRAC)

    def free_increment(self, period_ms):
        """Free-running bias increment over one period, in 2**-64 tick."""
        p = self.params
        period_s = period_ms * 1e-3
        white = p["wfm_adev_1s"] * math.sqrt(period_s) * self.rng.standard_normal()
        step = p["rwfm_per_sqrt_s"] * math.sqrt(period_s) * self.rng.standard_normal()
        aging = p["aging_per_day"] / SECONDS_PER_DAY
        phase = (p["freq_offset"] + self.random_walk + step / 2) * period_s
        phase += aging * (self.time_s * period_s + period_s * period_s / 2) + white
        self.random_walk += step
        self.time_s += period_s
        return to_fixed(phase * TICKS_PER_SECOND, STATE_FRAC)

    def measurement_noise(self):
        """Measurement noise in 2**-32 tick."""
        noise_s = self.params["meas_noise_ns"] * 1e-9 * self.rng.standard_normal()
        return to_fixed(noise_s * TICKS_PER_SECOND, MEAS_FRAC)

    def initial_state(self):
        return to_fixed(self.params["bias_ns"] * 1e-9 * TICKS_PER_SECOND, STATE_FRAC)

    def dac_increment(self, period_ms, offset):
        """Bias increment of a DAC offset (word minus centre) held for one period."""
        return self.gain_q * period_ms * offset


def measure(state_q, noise_q):
    """Measured bias in 32.32 ticks from the state and its noise sample."""
    return round_shift(state_q, STATE_FRAC - MEAS_FRAC) + noise_q


def state_to_ticks(state_q):
    return state_q / float(1 << STATE_FRAC)
