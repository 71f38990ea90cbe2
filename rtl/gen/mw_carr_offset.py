#!/usr/bin/env python3
"""Write the carrier table offset of the tracking channel.

The carrier table holds eight vectors that lie 4.07 degrees off the centres
of their 45-degree steps, and the dither spans one step, so the replica
averaged over the dither leads or lags the NCO phase. The offset is added
to the table index so that this mean replica meets the NCO phase.

Phase positions are units of 2^-12 cycle (NCO phase bits 31:20). For every
position p the offset o(p) is the whole number that brings the angle of the
mean table vector at index p + o(p), over the 256 odd dither values from
-255 to +255, closest to the middle of the unit, p + 1/2. A tie takes the
smaller magnitude. The offset repeats every 1,024 units (the table turns by
90 degrees every two steps) and o(1023 - p) = -o(p), so the table holds the
magnitude for the first step of a pair (NCO phase bits 28:20 with bit 29
clear). With bit 29 set the bits 28:20 are inverted and the sign is turned.

The same table is written for the RTL (a function included in
mw_track_channel), the C channel model and the Python channel model.
--check writes nothing and exits nonzero when a written file differs from
what would be written now or a figure misses its bound.
"""

import argparse
import cmath
import math
import os
import sys

COS = (2, 1, -1, -2, -2, -1, 1, 2)
SIN = (1, 2, 2, 1, -1, -2, -2, -1)
DITHER = tuple(range(-255, 256, 2))

PHASE_UNITS = 4096
PERIOD = 1024
ENTRIES = 512
MAGNITUDE_W = 6
SEARCH = 96

# bounds on the mean replica against the NCO phase, in degrees
BOUND_MAX_DEG = 0.16
BOUND_RMS_DEG = 0.06
BOUND_CENTRE_RMS_DEG = 0.055

UNIT = 2 * math.pi / PHASE_UNITS
DEGREES = 360 / PHASE_UNITS

VERILOG = "rtl/mw_carr_offset.vh"
C_HEADER = "dv/c/mw_carr_offset.h"
PYTHON = "dv/model/mwmodel/carr_offset.py"


def mean_vector(index):
    total = 0j
    for dither in DITHER:
        step = ((index + dither) % PHASE_UNITS) >> 9
        total += complex(COS[step], SIN[step])
    return total / len(DITHER)


MEANS = [mean_vector(index) for index in range(PHASE_UNITS)]


def wrap(angle):
    return (angle + math.pi) % (2 * math.pi) - math.pi


def centre_error(position, offset):
    """Mean replica less the middle of the unit, in units."""
    mean = MEANS[(position + offset) % PHASE_UNITS]
    return wrap(cmath.phase(mean) - (position + 0.5) * UNIT) / UNIT


def best_offset(position):
    candidates = sorted(range(-SEARCH, SEARCH + 1), key=lambda offset: (
        round(abs(centre_error(position, offset)), 12), abs(offset), offset))
    return candidates[0]


def derive():
    offsets = [best_offset(position) for position in range(PHASE_UNITS)]
    problems = []
    for position in range(PHASE_UNITS):
        if offsets[position] != offsets[position % PERIOD]:
            problems.append(f"offset of position {position} does not repeat every {PERIOD}")
    for position in range(PERIOD):
        if offsets[PERIOD - 1 - position] != -offsets[position]:
            problems.append(f"offset of position {position} is not odd about the step pair")
    table = [-offsets[position] for position in range(ENTRIES)]
    for position, magnitude in enumerate(table):
        if not 0 <= magnitude < (1 << MAGNITUDE_W):
            problems.append(f"magnitude {magnitude} at position {position} out of range")
    return table, problems


def folded_offset(table, position):
    """Offset of a 12-bit position as the RTL and both models form it."""
    step_odd = (position >> 9) & 1
    low = position & (ENTRIES - 1)
    return table[ENTRIES - 1 - low] if step_odd else -table[low]


def bias_figures(offset_of):
    """Largest and rms mean replica error over every NCO phase, in degrees.

    Within a unit the NCO phase runs on while the index stays, which adds a
    sawtooth of half a unit either way to the error at the unit's middle.
    """
    errors = [centre_error(position, offset_of(position)) for position in range(PHASE_UNITS)]
    largest = max(abs(error) for error in errors) + 0.5
    centre_rms = math.sqrt(sum(error * error for error in errors) / PHASE_UNITS)
    rms = math.sqrt(centre_rms * centre_rms + 1 / 12)
    return largest * DEGREES, rms * DEGREES, centre_rms * DEGREES


def loss_db(offset_of):
    """Correlation loss against an ideal replica with the NCO phase spread
    evenly over the cycle (a Doppler well above the loop bandwidth)."""
    total = 0.0
    for position in range(PHASE_UNITS):
        mean = MEANS[(position + offset_of(position)) % PHASE_UNITS]
        total += (mean * cmath.exp(-1j * (position + 0.5) * UNIT)).real
    return -20 * math.log10(total / PHASE_UNITS / math.sqrt(5))


def locked_loss_db(offset_of):
    """Correlation loss of a loop at rest, which holds the NCO where the mean
    replica meets the signal, averaged over the signal phase."""
    reach = {}
    for position in range(PHASE_UNITS):
        index = (position + offset_of(position)) % PHASE_UNITS
        reach[index] = MEANS[index]
    points = sorted((cmath.phase(mean) % (2 * math.pi), abs(mean)) for mean in reach.values())
    total = 0.0
    for number, (angle, magnitude) in enumerate(points):
        following = points[(number + 1) % len(points)][0]
        width = (following - angle) % (2 * math.pi)
        total += magnitude * width
    return -20 * math.log10(total / (2 * math.pi) / math.sqrt(5))


def verilog(table):
    lines = [
        "// generated by rtl/gen/mw_carr_offset.py, do not edit",
        f"function [{MAGNITUDE_W - 1}:0] carr_offset_magnitude;",
        "  input [8:0] position;",
        "  begin",
        "    case (position)",
    ]
    for position in range(ENTRIES - 1):
        lines.append(f"      9'd{position}: carr_offset_magnitude = {MAGNITUDE_W}'d{table[position]};")
    lines += [
        f"      default: carr_offset_magnitude = {MAGNITUDE_W}'d{table[ENTRIES - 1]};",
        "    endcase",
        "  end",
        "endfunction",
    ]
    return "\n".join(lines) + "\n"


def rows(table, per_row):
    return [", ".join(str(value) for value in table[start:start + per_row])
            for start in range(0, len(table), per_row)]


def c_header(table):
    lines = [
        "/* generated by rtl/gen/mw_carr_offset.py, do not edit */",
        "static const unsigned char carr_offset_table[512] = {",
    ]
    lines += [f"    {row}," for row in rows(table, 16)]
    lines.append("};")
    return "\n".join(lines) + "\n"


def python_module(table):
    lines = [
        "# generated by rtl/gen/mw_carr_offset.py, do not edit",
        "TABLE = (",
    ]
    lines += [f"    {row}," for row in rows(table, 16)]
    lines.append(")")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()

    table, problems = derive()
    outputs = {VERILOG: verilog(table), C_HEADER: c_header(table), PYTHON: python_module(table)}

    plain = bias_figures(lambda position: 0)
    fixed = bias_figures(lambda position: folded_offset(table, position))
    print(f"largest offset: {max(table)} units of 2^-12 cycle")
    print(f"without offset: mean replica within {plain[0]:.3f} deg, {plain[1]:.3f} deg rms, "
          f"{plain[2]:.3f} deg rms at the unit middles")
    print(f"with offset:    mean replica within {fixed[0]:.3f} deg, {fixed[1]:.3f} deg rms, "
          f"{fixed[2]:.3f} deg rms at the unit middles")
    spread = (loss_db(lambda position: 0), loss_db(lambda position: folded_offset(table, position)))
    rest = (locked_loss_db(lambda position: 0), locked_loss_db(lambda position: folded_offset(table, position)))
    print(f"correlation loss, phase spread over the cycle: {spread[0]:.3f} dB without, {spread[1]:.3f} dB with")
    print(f"correlation loss, loop at rest: {rest[0]:.3f} dB without, {rest[1]:.3f} dB with")

    if fixed[0] > BOUND_MAX_DEG:
        problems.append(f"largest error {fixed[0]:.3f} deg above {BOUND_MAX_DEG}")
    if fixed[1] > BOUND_RMS_DEG:
        problems.append(f"rms error {fixed[1]:.3f} deg above {BOUND_RMS_DEG}")
    if fixed[2] > BOUND_CENTRE_RMS_DEG:
        problems.append(f"rms error at the unit middles {fixed[2]:.3f} deg above {BOUND_CENTRE_RMS_DEG}")
    if rest[1] > rest[0] + 1e-9:
        problems.append("the offset raises the correlation loss of a loop at rest")

    for path, text in outputs.items():
        full = os.path.join(args.root, path)
        if args.check:
            current = open(full, encoding="ascii").read() if os.path.exists(full) else None
            if current != text:
                problems.append(f"{path} differs from the generator")
        else:
            with open(full, "w", encoding="ascii") as handle:
                handle.write(text)

    for problem in problems:
        print("error: " + problem)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
