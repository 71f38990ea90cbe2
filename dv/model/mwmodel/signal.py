import math

import numpy as np

CHIPS = 1023
SAMPLE_RATE = 16.368e6
CHIP_RATE = 1.023e6
CARRIER_FREQ = 1575.42e6
IF_NOMINAL = 4.092e6
SAMPLES_PER_CHIP = 16
SAMPLES_PER_MS = 16368
TICKS_PER_SAMPLE = 5

# G2 output taps (1-based stages) per PRN
G2_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10),
    7: (1, 8), 8: (2, 9), 9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6),
    13: (6, 7), 14: (7, 8), 15: (8, 9), 16: (9, 10), 17: (1, 4), 18: (2, 5),
    19: (3, 6), 20: (4, 7), 21: (5, 8), 22: (6, 9), 23: (1, 3), 24: (4, 6),
    25: (5, 7), 26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6), 30: (2, 7),
    31: (3, 8), 32: (4, 9), 33: (5, 10), 34: (4, 10), 35: (1, 7), 36: (2, 8),
    37: (4, 10),
}


def ca_code(prn):
    """Chips 0..1022 of the C/A code as 0/1 (logic level, 1 transmits -1)."""
    tap_a, tap_b = G2_TAPS[prn]
    g1 = [1] * 10
    g2 = [1] * 10
    chips = np.zeros(CHIPS, dtype=np.uint8)
    for index in range(CHIPS):
        chips[index] = g1[9] ^ g2[tap_a - 1] ^ g2[tap_b - 1]
        g1_in = g1[2] ^ g1[9]
        g2_in = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
        g1 = [g1_in] + g1[:9]
        g2 = [g2_in] + g2[:9]
    return chips


# first ten chips, in octal, of PRN 1 to 7
FIRST_CHIPS = {1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455, 7: 0o1131}


def check_codes():
    for prn, octal in FIRST_CHIPS.items():
        chips = ca_code(prn)
        value = int("".join(str(int(c)) for c in chips[:10]), 2)
        if value != octal or int(chips.sum()) != 512:
            raise AssertionError(f"C/A code of PRN {prn} is wrong")


def code_words(chips):
    """32 code RAM words: bit i of word w is chip 32 w + i; bit 31 of word 31 is 0."""
    words = []
    for word in range(32):
        value = 0
        for bit in range(32):
            chip = 32 * word + bit
            if chip < CHIPS and chips[chip]:
                value |= 1 << bit
        words.append(value)
    return words


def random_code(rng):
    return rng.integers(0, 2, CHIPS, dtype=np.uint8)


class Trajectory:
    """Truth of one satellite at the antenna, in the receiver's sample time.

    Code phase in chips and carrier phase in cycles at the IF, both
    quadratic in time. Doppler and its rate are given at L1, and the code
    follows the carrier by the ratio 1/1540 unless code_doppler is given.
    """

    def __init__(self, prn, chip0=0.0, doppler=0.0, doppler_rate=0.0,
                 carrier_phase0=0.0, code_doppler=None, cn0_dbhz=45.0,
                 bits=None, bit_offset_ms=0, if_freq=IF_NOMINAL):
        self.prn = prn
        self.chip0 = chip0
        self.doppler = doppler
        self.doppler_rate = doppler_rate
        self.carrier_phase0 = carrier_phase0
        self.code_doppler = doppler / 1540.0 if code_doppler is None else code_doppler
        self.code_doppler_rate = doppler_rate / 1540.0
        self.cn0_dbhz = cn0_dbhz
        self.bits = bits
        self.bit_offset_ms = bit_offset_ms
        self.if_freq = if_freq
        self.code = ca_code(prn)

    def code_phase(self, t):
        chips = self.chip0 + (CHIP_RATE + self.code_doppler) * t + 0.5 * self.code_doppler_rate * t * t
        return chips

    def carrier_phase(self, t):
        return self.carrier_phase0 + (self.if_freq + self.doppler) * t + 0.5 * self.doppler_rate * t * t

    def data_sign(self, chips):
        if self.bits is None:
            return np.ones_like(chips)
        ms = np.floor((chips - self.chip0) / CHIPS).astype(np.int64) + self.bit_offset_ms
        index = np.floor_divide(ms, 20) % len(self.bits)
        return 1.0 - 2.0 * np.asarray(self.bits, dtype=np.float64)[index]

    def amplitude(self, noise_sigma):
        # real samples: C/N0 = (A^2 / 2) / (2 sigma^2 / fs)
        return np.sqrt(4.0 * noise_sigma ** 2 * 10.0 ** (self.cn0_dbhz / 10.0) / SAMPLE_RATE)

    def chip_level(self, chips):
        """Code and data value of whole chips."""
        index = np.floor(chips).astype(np.int64) % CHIPS
        return (1.0 - 2.0 * self.code[index].astype(np.float64)) * self.data_sign(chips)

    def band_limited_level(self, chips, bandwidth):
        """Chips k - 1, k and k + 1 weighted by the front end's step response at the edges of chip k."""
        scale = front_end_scale(bandwidth)
        whole = np.floor(chips)
        phase = chips - whole
        rise = front_step(phase * scale)
        fall = front_step((phase - 1.0) * scale)
        return (self.chip_level(whole - 1.0) * (1.0 - rise) + self.chip_level(whole) * (rise - fall) +
                self.chip_level(whole + 1.0) * fall)

    def signal(self, start_sample, count, noise_sigma=1.0, bandwidth=0.0):
        n = np.arange(start_sample, start_sample + count, dtype=np.float64)
        t = n / SAMPLE_RATE
        chips = self.code_phase(t)
        carrier = np.cos(2.0 * np.pi * self.carrier_phase(t))
        if bandwidth > 0:
            return self.amplitude(noise_sigma) * self.band_limited_level(chips, bandwidth) * carrier
        index = np.floor(chips).astype(np.int64) % CHIPS
        code = 1.0 - 2.0 * self.code[index].astype(np.float64)
        return self.amplitude(noise_sigma) * code * self.data_sign(chips) * carrier


# two-sided -3 dB bandwidth of the front end in the chain, multi-satellite and cold scenarios
FRONT_END_HZ = 2.0e6
FRONT_PER_UNIT = 512
FRONT_REACH = 6
FRONT_PIECES = 2 * FRONT_REACH * FRONT_PER_UNIT


def _front_pieces():
    """Cubic Hermite pieces of 0.5 (1 + erf(x)), built as the C model builds them."""
    width = 1.0 / FRONT_PER_UNIT
    root_pi = math.sqrt(math.pi)
    nodes = [(i - FRONT_PIECES // 2) / FRONT_PER_UNIT for i in range(FRONT_PIECES + 1)]
    level = np.array([0.5 * (1.0 + math.erf(x)) for x in nodes])
    slope = np.array([width * math.exp(-x * x) / root_pi for x in nodes])
    g0, g1, d0, d1 = level[:-1], level[1:], slope[:-1], slope[1:]
    return (g0, d0, 3.0 * (g1 - g0) - (2.0 * d0 + d1), 2.0 * (g0 - g1) + (d0 + d1))


_FRONT = _front_pieces()


def front_step(x):
    """Step response 0.5 (1 + erf(x)) of the front end, within 1e-13, and equal to the C model's to the bit."""
    y = (np.asarray(x, dtype=np.float64) + FRONT_REACH) * FRONT_PER_UNIT
    whole = np.clip(np.floor(y), 0, FRONT_PIECES - 1)
    index = whole.astype(np.int64)
    t = y - whole
    c0, c1, c2, c3 = (piece[index] for piece in _FRONT)
    value = c0 + t * (c1 + t * (c2 + t * c3))
    return np.where(y <= 0.0, 0.0, np.where(y >= FRONT_PIECES, 1.0, value))


def front_end_scale(bandwidth):
    """1 / (sigma sqrt 2) in chips of a Gaussian front end whose -3 dB bandwidth is given two-sided.

    The filter acts on the chip waveform in continuous time, so the samples carry the position of
    the chip edges within a sample. A filter on the samples themselves cannot do that.
    """
    return 1.0 / (CHIP_RATE * math.sqrt(math.log(2.0)) / (math.pi * bandwidth) * math.sqrt(2.0))


def quantize(values, threshold):
    """2-bit sign/magnitude: bit 1 sign (1 negative), bit 0 magnitude (1 is 3)."""
    sign = (values < 0).astype(np.uint8)
    magnitude = (np.abs(values) >= threshold).astype(np.uint8)
    return (sign << 1) | magnitude


def sample_value(code):
    magnitude = np.where(np.asarray(code) & 1, 3, 1)
    return np.where(np.asarray(code) & 2, -magnitude, magnitude)


def synthesize(trajectories, start_sample, count, rng, noise_sigma=1.0, threshold=1.0, bandwidth=0.0):
    """Quantized samples of the sum of trajectories and white noise; a bandwidth band-limits the signals."""
    total = rng.normal(0.0, noise_sigma, count) if noise_sigma > 0 else np.zeros(count)
    for trajectory in trajectories:
        total = total + trajectory.signal(start_sample, count, noise_sigma if noise_sigma > 0 else 1.0, bandwidth)
    return quantize(total, threshold)


def carrier_word(doppler, if_freq=IF_NOMINAL):
    return int(round((if_freq + doppler) / SAMPLE_RATE * 2 ** 32)) & 0xFFFFFFFF


def code_word(code_doppler):
    return int(round((CHIP_RATE + code_doppler) / SAMPLE_RATE * 2 ** 32)) & 0xFFFFFFFF


def chip_state(chips):
    """Chip index and 32-bit fraction of a code phase in chips."""
    chips = chips % CHIPS
    index = int(np.floor(chips))
    fraction = int(np.floor((chips - index) * 2 ** 32)) & 0xFFFFFFFF
    return index, fraction
