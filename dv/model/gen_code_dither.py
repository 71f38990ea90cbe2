#!/usr/bin/env python3
"""Expected mean code replica for tb_code_dither.

Writes the code of one satellite as code RAM words and, for a set of fixed
code phases, the early, prompt and late replicas averaged over a code dither
that spans two samples. The means are computed here in floating point as the
code smoothed by a box of two samples (1/8 chip), from the code alone.
Also prints the prompt correlation of the mean replica for a dither of one and
of two samples, with sharp chips and through the 2.0 MHz front end.
"""
import argparse
import math
import os

import numpy as np

from mwmodel import signal

CHIPS = 1023
FRAC_UNITS = 8192
BOX = 1.0 / 8.0
SPACINGS = (0.5, 0.0, -0.5)

# The dither takes 256 values 1/2048 chip apart, each standing for a cell of
# the box, so the discrete mean can differ from the box by one cell's weight
# at the one chip edge that a box of 1/8 chip can hold.
TOLERANCE = 1.0 / 256 + 1e-9

CHIP_POINTS = (0, 1, 31, 32, 33, 511, 991, 992, 1021, 1022)
FRAC_POINTS = (0, 2, 254, 256, 258, 509, 510, 512, 514, 1022, 1024, 2048, 4094, 4096, 4098, 6144,
               7168, 7678, 7680, 7682, 7934, 8188, 8191)
RANDOM_POINTS = 40


def chip_value(chips, chip):
    return 1.0 - 2.0 * float(chips[chip % CHIPS])


def box_mean(chips, position):
    low = position - BOX / 2
    high = position + BOX / 2
    total = 0.0
    edge = np.floor(low)
    start = low
    while start < high:
        stop = min(edge + 1.0, high)
        total += (stop - start) * chip_value(chips, int(edge))
        start = stop
        edge += 1.0
    return total / BOX


def prompt_correlation(box, sigma):
    """Code autocorrelation 1 - |t| (1 + 1/1023) averaged over a Gaussian front end and the box."""
    offsets = (np.arange(4096) + 0.5) / 4096 * box - box / 2
    if sigma == 0.0:
        spread = np.abs(offsets)
    else:
        tail = np.array([math.erfc(value / (sigma * math.sqrt(2.0))) for value in offsets])
        spread = (sigma * math.sqrt(2.0 / math.pi) * np.exp(-offsets**2 / (2 * sigma**2)) +
                  offsets * (1.0 - tail))
    return 1.0 - (1.0 + 1.0 / CHIPS) * float(np.mean(spread))


def print_correlations():
    sigma = 1.0 / (signal.front_end_scale(2.0e6) * math.sqrt(2.0))
    for name, width in (("sharp chips", 0.0), ("2.0 MHz front end", sigma)):
        one = prompt_correlation(BOX / 2, width)
        two = prompt_correlation(BOX, width)
        print(f"prompt correlation, {name}: one-sample dither {one:.4f}, two-sample dither "
              f"{two:.4f} ({20 * math.log10(two / one):+.3f} dB)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    signal.check_codes()
    print_correlations()
    prn = 1 + args.seed % 32
    chips = signal.ca_code(prn)

    points = [(chip, unit << 19) for chip in CHIP_POINTS for unit in FRAC_POINTS]
    for _ in range(RANDOM_POINTS):
        points.append((int(rng.integers(0, CHIPS)), int(rng.integers(0, 1 << 32))))

    with open(os.path.join(args.out, "code.txt"), "w") as handle:
        for word in signal.code_words(chips):
            handle.write(f"{word:08x}\n")

    with open(os.path.join(args.out, "points.txt"), "w") as handle:
        handle.write(f"{len(points)} {TOLERANCE:.12f}\n")
        for chip, frac in points:
            position = chip + frac / 2.0**32
            means = [box_mean(chips, position + spacing) for spacing in SPACINGS]
            handle.write(f"{chip} {frac:08x} " + " ".join(f"{mean:.12f}" for mean in means) + "\n")


if __name__ == "__main__":
    main()
