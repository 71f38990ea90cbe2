#!/usr/bin/env python3
"""Expected mean replica of the carrier table for tb_carr_offset.

Runs the table generator's own check, then writes the bounds and, for every
table index, the angle of the table vector averaged over the 256 odd dither
values, computed here in floating point from the table of the Tracking bank
chapter.
"""
import argparse
import cmath
import importlib.util
import math
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
GENERATOR = os.path.join(ROOT, "rtl", "gen", "mw_carr_offset.py")

COS = (2, 1, -1, -2, -2, -1, 1, 2)
SIN = (1, 2, 2, 1, -1, -2, -2, -1)
UNITS = 4096


def mean_angle(index):
    total = 0j
    for dither in range(-255, 256, 2):
        step = ((index + dither) % UNITS) // 512
        total += complex(COS[step], SIN[step])
    return (cmath.phase(total) / (2 * math.pi) * UNITS) % UNITS


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    check = subprocess.run([sys.executable, GENERATOR, "--check", "--root", ROOT])
    if check.returncode != 0:
        sys.exit("carrier offset table: generator check failed")

    spec = importlib.util.spec_from_file_location("mw_carr_offset", GENERATOR)
    generator = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(generator)
    bound_max = generator.BOUND_MAX_DEG / 360 * UNITS
    bound_rms = generator.BOUND_RMS_DEG / 360 * UNITS

    with open(os.path.join(args.out, "means.txt"), "w") as handle:
        handle.write(f"{args.seed} {bound_max:.9f} {bound_rms:.9f}\n")
        for index in range(UNITS):
            handle.write(f"{mean_angle(index):.9f}\n")


if __name__ == "__main__":
    main()
