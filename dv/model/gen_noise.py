#!/usr/bin/env python3
"""Noise figure of the tracking and loop engine: the stimulus of every point, and the check of the
tracking errors that the closed-loop harness writes against the thermal-noise formulas."""
import argparse
import math
import os
import sys

import numpy as np

from gen_loop import RECOMMENDED
from mwmodel import signal

SAMPLE_RATE = 16.368e6
CHIP_RATE = 1.023e6
IF_HZ = 4.092e6
METRES_PER_CHIP = 299792458.0 / CHIP_RATE
CHIPS_PER_PERIOD = 1023
# code lags about a channel pair's offset that its correlators can meet, with a chip of margin
REACH = range(-3, 5)

# points: C/N0 in dB-Hz, each at a Doppler above 1 kHz and one near zero
CN0_POINTS = (35.0, 38.0, 41.0, 44.0, 47.0, 50.0)
DOPPLER_POINTS = (("high", 1500.0), ("low", 0.5))
SECONDS = 100.0
# pull-in transient left out of the figures
SKIP_SECONDS = 2.0

# loop settings as configured (recommended settings) and the sample format
PLL_BN_HZ = 15.0
DLL_BN_HZ = 1.0
DUMP_S = 1e-3
SPACING_CHIPS = 1.0
NOISE_SIGMA = 1.0
THRESHOLD = 1.0
LIMIT = 0.20
# front end ahead of the sampler, two-sided -3 dB bandwidth
BANDWIDTH_HZ = 2.0e6


# two runs of six channels; channels at one Doppler sit where their codes' cross-correlation is -1/1023
RUNS = (("run_a", (35.0, 41.0, 47.0)), ("run_b", (38.0, 44.0, 50.0)))


def channel_of(cn0, label):
    for name, points in RUNS:
        if cn0 in points:
            labels = [entry[0] for entry in DOPPLER_POINTS]
            return name, 2 * points.index(cn0) + labels.index(label)
    raise KeyError(cn0)


def quantization_loss_db(threshold):
    """SNR loss of the 2-bit sign/magnitude sampler (levels 1 and 3, threshold in noise sigmas)."""
    phi0 = 1.0 / math.sqrt(2.0 * math.pi)
    phit = math.exp(-0.5 * threshold ** 2) / math.sqrt(2.0 * math.pi)
    tail = 0.5 * math.erfc(threshold / math.sqrt(2.0))
    efficiency = (2.0 * phi0 + 4.0 * phit) ** 2 / (1.0 + 16.0 * tail)
    return -10.0 * math.log10(efficiency)


def formulas(cn0_dbhz):
    """PLL jitter in degrees and DLL noise in chips from the standard thermal-noise formulas."""
    cn0 = 10.0 ** ((cn0_dbhz - quantization_loss_db(THRESHOLD / NOISE_SIGMA)) / 10.0)
    pll = math.degrees(math.sqrt(PLL_BN_HZ / cn0 * (1.0 + 1.0 / (2.0 * DUMP_S * cn0))))
    dll = math.sqrt(DLL_BN_HZ * SPACING_CHIPS / (2.0 * cn0) *
                    (1.0 + 2.0 / (DUMP_S * cn0 * (2.0 - SPACING_CHIPS))))
    return pll, dll


def cross_correlation(first, second):
    """Periodic cross-correlation: entry k is the sum of chip n of the first code times chip n + k of
    the second."""
    x = 1.0 - 2.0 * signal.ca_code(first)
    y = 1.0 - 2.0 * signal.ca_code(second)
    return np.rint(np.real(np.fft.ifft(np.conj(np.fft.fft(x)) * np.fft.fft(y)))).astype(int)


def quiet_offsets(rng, prns):
    """Code phases for channels of one Doppler with every pair three chips or more from a large
    cross-correlation value, so that no channel disturbs another. Channels of one Doppler keep
    their code lag and carrier phase difference for the whole run, so one large value in the
    correlators' reach adds an interference that only the data bits modulate."""
    table = {(a, b): cross_correlation(a, b) for a in prns for b in prns if a != b}
    while True:
        chips = rng.uniform(0, 1023, len(prns))
        quiet = True
        for i, a in enumerate(prns):
            for j, b in enumerate(prns):
                if i == j:
                    continue
                # chip n of channel i's replica meets chip n + lag of signal j
                lag = int(np.floor(chips[j] - chips[i])) % 1023
                lags = [(lag + k) % CHIPS_PER_PERIOD for k in REACH]
                if np.any(np.abs(table[(a, b)][lags]) > 1):
                    quiet = False
        if quiet:
            return [float(c) for c in chips]


def filter_power(prn, bandwidth=BANDWIDTH_HZ, steps=64):
    """Power of the band-limited code waveform of a PRN, relative to sharp chips, over one period."""
    scale = signal.front_end_scale(bandwidth)
    trajectory = signal.Trajectory(prn)
    chips = (np.arange(CHIPS_PER_PERIOD * steps) + 0.5) / steps
    return float(np.mean(np.square(trajectory.band_limited_level(chips, bandwidth))))


def filter_correlation(prn, bandwidth=BANDWIDTH_HZ, steps=64):
    """Correlation of the band-limited code waveform with the sharp code, relative to sharp chips."""
    trajectory = signal.Trajectory(prn)
    chips = (np.arange(CHIPS_PER_PERIOD * steps) + 0.5) / steps
    return float(np.mean(trajectory.band_limited_level(chips, bandwidth) * trajectory.chip_level(chips)))


def channel_line(rng, ch, prn, chip0, cn0, doppler):
    carrier0 = float(rng.random())
    start_error_hz = float(rng.uniform(-5, 5))
    code_error = float(rng.uniform(-0.05, 0.05))
    carr = int(round((IF_HZ + doppler + start_error_hz) / SAMPLE_RATE * 2 ** 32))
    code = int(round((CHIP_RATE + (doppler + start_error_hz) / 1540.0) / SAMPLE_RATE * 2 ** 32))
    chip_start = chip0 + code_error
    chip = int(math.floor(chip_start)) % 1023
    frac = int((chip_start - math.floor(chip_start)) * 2 ** 32)
    # whole code periods move the bit edges off the first dump without moving the code
    bit_offset = int(rng.integers(0, 20))
    # the C/N0 of a point holds at the sampler input, behind the front end
    model_cn0 = cn0 - 10.0 * math.log10(filter_power(prn))
    signal_values = (chip0 + 1023.0 * bit_offset, CHIP_RATE + doppler / 1540.0, 0.0, carrier0, IF_HZ + doppler,
                     0.0, model_cn0)
    return (f"{ch} {prn} " + " ".join(f"{v:.17g}" for v in signal_values) + " " +
            " ".join(f"{v:x}" for v in (carr, code, chip, frac, int(rng.integers(0, 1 << 40)),
                                        int(rng.integers(1, 1 << 40)))))


def gain(register, error_lsb):
    """Loop gain of a gain register in Hz (or chip/s) per unit of error, from its mantissa and shift."""
    mantissa, shift = register & 0xffff, (register >> 16) & 0x1f
    return mantissa * 2.0 ** (-16 - shift) / error_lsb * SAMPLE_RATE / 2 ** 32


def loop_bandwidths(delay=2, dumps=20000):
    """Noise bandwidths of the PLL and DLL as configured, with the update that governs the second
    period after its dump, from the impulse response of the linear loop."""
    k1 = gain(RECOMMENDED["pll_k1"], 2.0 ** -20)
    k2 = gain(RECOMMENDED["pll_k2"], 2.0 ** -20)
    k3 = gain(RECOMMENDED["pll_k3"], 2.0 ** -20)
    # the discriminator gives 2^17 LSB per chip on the triangle of a one-chip spacing
    kd = gain(RECOMMENDED["dll_k"], 2.0 ** -17)
    result = []
    for pll in (True, False):
        phase, rate, second, first = 0.0, [0.0] * (dumps + delay + 1), 0.0, 0.0
        energy = 0.0
        for k in range(dumps):
            error = (1.0 if k == 0 else 0.0) - (phase + rate[k] * DUMP_S / 2.0)
            if pll:
                second += k3 * error
                first += k2 * error + second
                rate[k + delay] = first + k1 * error
            else:
                rate[k + delay] = kd * error
            phase += rate[k] * DUMP_S
            energy += phase * phase
        result.append(energy / (2.0 * DUMP_S))
    return result


def write_run(directory, seed, points, seconds):
    rng = np.random.default_rng(seed)
    os.makedirs(directory, exist_ok=True)
    prns = [int(p) for p in rng.choice(np.arange(1, 33), len(points) * len(DOPPLER_POINTS), replace=False)]
    lines = [None] * len(prns)
    for offset, (label, doppler) in enumerate(DOPPLER_POINTS):
        channels = list(range(offset, len(prns), len(DOPPLER_POINTS)))
        chips = quiet_offsets(rng, [prns[ch] for ch in channels])
        for ch, chip0 in zip(channels, chips):
            lines[ch] = channel_line(rng, ch, prns[ch], chip0, points[ch // len(DOPPLER_POINTS)], doppler)
    tick0 = int(rng.integers(1 << 20, 1 << 40))
    dumps = int(round(seconds / DUMP_S))
    config = [RECOMMENDED[name] for name in ("pll_k1", "pll_k2", "pll_k3", "fll_k1", "fll_k2", "dll_k",
                                             "lock", "cn0", "nav_raw")]
    with open(os.path.join(directory, "noise.txt"), "w") as handle:
        handle.write(f"{tick0:x} {len(lines)} {dumps}\n")
        handle.write(" ".join(f"{v:x}" for v in config) + "\n")
        handle.write(f"{int(rng.integers(1, 1 << 31))} {NOISE_SIGMA} {THRESHOLD} {BANDWIDTH_HZ}\n")
        handle.write("\n".join(lines) + "\n")


def stimulus(args):
    for index, (name, points) in enumerate(RUNS):
        write_run(os.path.join(args.out, name), args.seed + index, points, args.seconds)
    with open(os.path.join(args.out, "runs.txt"), "w") as handle:
        handle.write("\n".join(name for name, _ in RUNS) + "\n")


def read_run(directory, ch):
    """Dumps a channel of the run, and the channel's signal values."""
    with open(os.path.join(directory, "noise.txt")) as handle:
        lines = handle.read().split("\n")
    words = lines[3 + ch].split()
    return int(lines[0].split()[2]), [float(v) for v in words[2:9]]


LOADED = {}


def measure(directory, ch, skip_dumps):
    """Tracking errors of one channel after the pull-in: jitter, code noise and lock."""
    path = os.path.join(directory, "errors.txt")
    if not os.path.exists(path):
        raise ValueError("no errors.txt")
    if path not in LOADED:
        LOADED[path] = np.loadtxt(path, ndmin=2)
    data = LOADED[path]
    data = data[data[:, 0] == ch]
    dumps, values = read_run(directory, ch)
    if data.shape[0] != dumps:
        raise ValueError(f"{data.shape[0]} dumps of {dumps}")
    if dumps <= skip_dumps + 1000:
        raise ValueError(f"{dumps} dumps, too few after the pull-in")
    kept = data[skip_dumps:]
    unlocked = int(np.sum(kept[:, 3] == 0))
    lost = int(np.sum(kept[:, 4] != 0))

    # Costas loop: the phase is known modulo half a cycle
    carrier = kept[:, 6]
    centre = np.angle(np.mean(np.exp(4j * np.pi * carrier))) / (4.0 * np.pi)
    residual = carrier - centre
    residual -= 0.5 * np.floor(residual / 0.5 + 0.5)
    slips = int(np.sum(np.abs(np.diff(residual)) > 0.25))
    jitter = 360.0 * float(np.std(residual))

    code = kept[:, 7]
    code_noise = float(np.std(code))
    return dict(dumps=int(data.shape[0]), unlocked=unlocked, lost=lost, slips=slips, jitter=jitter,
                carrier_mean=360.0 * centre, code_noise=code_noise, code_mean=float(np.mean(code)))


def largest_cross_correlation(directory):
    """Largest periodic cross-correlation, in chips, that one channel's correlators can meet from a
    signal of the same Doppler in the run."""
    with open(os.path.join(directory, "noise.txt")) as handle:
        lines = [line.split() for line in handle.read().split("\n")[3:] if line.strip()]
    largest = 0
    for first in lines:
        for second in lines:
            if first is second or abs(float(first[6]) - float(second[6])) > 1.0:
                continue
            table = cross_correlation(int(first[1]), int(second[1]))
            lag = int(np.floor(float(second[2]) - float(first[2])))
            reach = [(lag + k) % CHIPS_PER_PERIOD for k in REACH]
            largest = max(largest, int(np.max(np.abs(table[reach]))))
    return largest


def check(args):
    skip = int(round(SKIP_SECONDS / DUMP_S))
    print(f"2-bit quantization loss {quantization_loss_db(THRESHOLD / NOISE_SIGMA):.2f} dB, "
          f"PLL Bn {PLL_BN_HZ:g} Hz, DLL Bn {DLL_BN_HZ:g} Hz, T {DUMP_S * 1e3:g} ms, "
          f"early-late spacing {SPACING_CHIPS:g} chip, first {SKIP_SECONDS:g} s left out")
    pll_bn, dll_bn = loop_bandwidths()
    print(f"noise bandwidths of the configured loops with their update delay: PLL {pll_bn:.2f} Hz, "
          f"DLL {dll_bn:.3f} Hz")
    prns = [int(line.split()[1]) for name, _ in RUNS
            for line in open(os.path.join(args.out, name, "noise.txt")).read().split("\n")[3:] if line.strip()]
    power = [filter_power(prn) for prn in prns]
    mismatch = [20.0 * math.log10(filter_correlation(prn)) - 10.0 * math.log10(filter_power(prn)) for prn in prns]
    print(f"front end {BANDWIDTH_HZ / 1e6:g} MHz: passes {min(power):.3f} to {max(power):.3f} of the code power, "
          f"which the signal amplitude makes up; the sharp replica then loses {-max(mismatch):.2f} to "
          f"{-min(mismatch):.2f} dB")
    crossed = 0
    for name, _ in RUNS:
        largest = largest_cross_correlation(os.path.join(args.out, name))
        print(f"{name}: largest cross-correlation within reach between channels of one Doppler {largest}/1023")
        crossed += 1 if largest > 1 else 0
    failed = 0
    print(f"{'point':<14} {'s':>5} {'PLL deg':>8} {'formula':>8} {'ratio':>6} {'DLL m':>7} {'formula':>8} "
          f"{'ratio':>6} {'slips':>5} {'unlock':>6}")
    for cn0 in CN0_POINTS:
        for label, doppler in DOPPLER_POINTS:
            name = f"{cn0:.0f} dB-Hz {label}"
            run, ch = channel_of(cn0, label)
            try:
                result = measure(os.path.join(args.out, run), ch, skip)
            except (OSError, ValueError) as error:
                print(f"{name:<14} FAIL: {error}")
                failed += 1
                continue
            pll, dll = formulas(cn0)
            pll_ratio = result["jitter"] / pll
            dll_ratio = result["code_noise"] / dll
            ok = (abs(pll_ratio - 1.0) <= LIMIT and abs(dll_ratio - 1.0) <= LIMIT and result["slips"] == 0
                  and result["unlocked"] == 0 and result["lost"] == 0)
            failed += 0 if ok else 1
            print(f"{name:<14} {(result['dumps'] - skip) * DUMP_S:5.0f} {result['jitter']:8.2f} {pll:8.2f} "
                  f"{pll_ratio:6.2f} {result['code_noise'] * METRES_PER_CHIP:7.2f} {dll * METRES_PER_CHIP:8.2f} "
                  f"{dll_ratio:6.2f} {result['slips']:5d} "
                  f"{result['unlocked']:6d}  {'PASS' if ok else 'FAIL'}")
    print(f"noise-figure: {len(CN0_POINTS) * len(DOPPLER_POINTS) - failed} points within "
          f"{LIMIT * 100:.0f}%, {failed} outside" + (f", {crossed} runs with a large cross-correlation" if crossed else ""))
    return 1 if failed or crossed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("stimulus", "check"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=5100)
    parser.add_argument("--seconds", type=float, default=SECONDS)
    args = parser.parse_args()
    if args.command == "stimulus":
        stimulus(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
