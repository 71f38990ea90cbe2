#!/usr/bin/env python3
"""Scenarios of the carrier loop modes for tb_loop_modes.

The scenario is the test name (the last part of --out, without the loop_ prefix and any _seedN
suffix) unless --scenario is given.
"""
import argparse
import os
import sys

import numpy as np

from gen_loop import Run, closed_channel, scenario_name

# bounds of the loop engine chapter, recommended settings
PULL_IN_HZ = 400.0
PULL_IN_CHIP = 0.13
LOCK_BY = 700
FREQUENCY_TOLERANCE_HZ = 2.0
FALSE_LOCK_HZ = 250.0
ACQUISITION_CN0 = 38.0

# a declared lock must hold this long with the signal present
HOLD_DUMPS = 2000
# below 38 dB-Hz the chapter gives no lock time, so the lock must come early enough for the hold
WEAK_LOCK_BY = 1000
WEAK_DUMPS = WEAK_LOCK_BY + HOLD_DUMPS
# dumps after a return, for the lock bound and the settled mean
AFTER_RETURN = LOCK_BY + 300

HALF_BIN_HZ = 250.0
BIN_HZ = 500.0


class Plan:
    """One channel's start, signal plan and the checks that apply to it."""

    def __init__(self, spec, lock_by=0, hold=HOLD_DUMPS, settle=False):
        self.spec = spec
        self.lock_by = lock_by
        self.hold = hold
        self.settle = settle
        self.blank_from = 0
        self.blank_dumps = 0
        self.after = 0
        self.step_at = 0
        self.step_hz = 0.0
        self.relock_by = 0
        self.relock_hz = 0.0
        self.relock_chip = 0.0
        self.range_hz = 0.0

    def line(self):
        spec = self.spec
        return (f"{spec['ch']} {spec['prn']} {spec['data']:x} {self.lock_by} {self.hold} {int(self.settle)} "
                f"{self.blank_from} {self.blank_dumps} {self.after} {self.step_at} {self.step_hz:.17g} "
                f"{self.relock_by} {self.relock_hz:.17g} {self.relock_chip:.17g} {self.range_hz:.17g}")


class Scenario:
    def __init__(self, seed):
        self.run = Run(np.random.default_rng(seed))
        self.run.set_config()
        self.rng = self.run.rng
        self.noise_seed = int(self.rng.integers(1, 1 << 31))
        self.plans = []
        self.dumps = 0

    def channel(self, ch, prn, cn0, error, **checks):
        doppler = float(self.rng.uniform(-3000, 3000))
        code_error = float(self.rng.uniform(-0.1, 0.1))
        spec = closed_channel(self.run, ch, prn, doppler, cn0, error, code_error, int(self.rng.integers(0, 20)))
        plan = Plan(spec, **checks)
        self.plans.append(plan)
        return plan

    def write(self, directory):
        os.makedirs(directory, exist_ok=True)
        c = self.run.config
        tick0 = int(self.rng.integers(1 << 20, 1 << 40))
        with open(os.path.join(directory, "modes.txt"), "w") as handle:
            handle.write(f"{tick0:x} {len(self.plans)} {self.dumps}\n")
            handle.write(" ".join(f"{v:x}" for v in (c.pll_k1, c.pll_k2, c.pll_k3, c.fll_k1, c.fll_k2, c.dll_k,
                                                      c.lock, c.cn0, c.nav_raw)) + "\n")
            handle.write(f"{self.noise_seed} 1.0 1\n")
            handle.write(f"{LOCK_BY} {FREQUENCY_TOLERANCE_HZ} 0 0 0 {FALSE_LOCK_HZ}\n")
            handle.write("0 0 0\n")
            for plan in self.plans:
                spec = plan.spec
                handle.write(" ".join(str(v) for v in (spec["ch"], spec["prn"])) + " " +
                             " ".join(f"{v:.17g}" for v in spec["signal"]) + " " +
                             " ".join(f"{v:x}" for v in (spec["carr"], spec["code"], spec["chip"], spec["frac"],
                                                         spec["tx"], spec["data"])) + "\n")
            for plan in self.plans:
                handle.write(plan.line() + "\n")
        for plan in self.plans:
            spec = plan.spec
            error = spec["carr"] * 16.368e6 / 2 ** 32 - spec["signal"][4]
            print(f"channel {spec['ch']}: PRN {spec['prn']}, {spec['signal'][6]:.1f} dB-Hz, start {error:+.1f} Hz, "
                  f"lock by {plan.lock_by}, blank {plan.blank_from}+{plan.blank_dumps}, "
                  f"step {plan.step_hz:+.1f} Hz at {plan.step_at}")


def signed_errors(rng, low, high, count):
    """Errors drawn between low and high Hz, alternating in sign."""
    return [float(rng.uniform(low, high)) * (1 if index % 2 == 0 else -1) for index in range(count)]


def blank_narrow(scenario, blank_dumps):
    """Signal removed in the narrow mode, at a fixed dump or when the first trial starts (its failure
    without signal returns the channel to the narrow mode), then returned."""
    fixed_at = 30
    trial_wait = 400
    for index, (ch, prn) in enumerate(((0, 5), (3, 12), (6, 19), (9, 26))):
        error = float(scenario.rng.uniform(20.0, 40.0)) * (1 if index % 2 == 0 else -1)
        plan = scenario.channel(ch, prn, 40.0, error)
        plan.blank_from = fixed_at if index < 2 else -1
        plan.blank_dumps = blank_dumps
        plan.after = AFTER_RETURN
        plan.relock_by = LOCK_BY
        plan.relock_hz = PULL_IN_HZ
        plan.relock_chip = PULL_IN_CHIP
    scenario.dumps = trial_wait


def scenario_blank_1s(scenario):
    blank_narrow(scenario, 1000)


def scenario_blank_5s(scenario):
    blank_narrow(scenario, 5000)


def scenario_blank_10s(scenario):
    blank_narrow(scenario, 10000)


def scenario_lost(scenario):
    """Signal removed after phase lock, absent 3 s: the frequency must stay within the pull-in range, and
    the channel must lock again after the return."""
    blank_at = 1000
    for index, (ch, prn, cn0) in enumerate(((1, 7, 40.0), (4, 14, 40.0), (7, 21, 45.0), (10, 28, 45.0))):
        error = float(scenario.rng.uniform(0.0, 100.0)) * (1 if index % 2 == 0 else -1)
        plan = scenario.channel(ch, prn, cn0, error, lock_by=LOCK_BY)
        plan.blank_from = blank_at
        plan.blank_dumps = 3000
        plan.after = AFTER_RETURN
        plan.relock_by = LOCK_BY
        plan.range_hz = PULL_IN_HZ
    scenario.dumps = blank_at


def scenario_alias(scenario):
    """Starts 480 to 520 Hz off, both signs, at 38 and 45 dB-Hz: no lock off the true frequency."""
    levels = (ACQUISITION_CN0,) * 4 + (45.0, 45.0)
    errors = signed_errors(scenario.rng, 480.0, 520.0, 6)
    for index, (cn0, error) in enumerate(zip(levels, errors)):
        scenario.channel(2 * index, 3 + 5 * index, cn0, error)
    scenario.dumps = 1500


def scenario_narrow_step(scenario):
    """A narrow channel whose signal steps 480 to 520 Hz: the carrier loop then sits near the alias."""
    steps = signed_errors(scenario.rng, 480.0, 520.0, 6)
    for index, step in enumerate(steps):
        error = float(scenario.rng.uniform(20.0, 40.0)) * (1 if index % 2 == 0 else -1)
        plan = scenario.channel(2 * index + 1, 4 + 5 * index, 45.0, error)
        plan.step_at = 30
        plan.step_hz = step
    scenario.dumps = 1500


def scenario_range(scenario):
    """Starts across the pull-in range at 38 dB-Hz, both signs: lock by dump 700 on the true frequency."""
    errors = []
    for low, high in ((0.0, PULL_IN_HZ / 3), (PULL_IN_HZ / 3, 2 * PULL_IN_HZ / 3), (2 * PULL_IN_HZ / 3, PULL_IN_HZ)):
        errors += signed_errors(scenario.rng, low, high, 2)
    for index, error in enumerate(errors):
        scenario.channel(2 * index, 2 + 5 * index, ACQUISITION_CN0, error, lock_by=LOCK_BY, settle=True)
    scenario.dumps = LOCK_BY + HOLD_DUMPS


def weak(scenario, cn0):
    """Hand-offs half a bin and a bin off, and two drawn within a bin, at one weak C/N0."""
    errors = [HALF_BIN_HZ, -HALF_BIN_HZ, BIN_HZ, -BIN_HZ] + signed_errors(scenario.rng, 0.0, BIN_HZ, 2)
    for index, error in enumerate(errors):
        if abs(error) > PULL_IN_HZ:
            checks = {}
        elif cn0 >= ACQUISITION_CN0:
            checks = dict(lock_by=LOCK_BY, settle=True)
        else:
            checks = dict(lock_by=WEAK_LOCK_BY)
        scenario.channel(2 * index + 1, 6 + 5 * index, cn0, error, **checks)
    scenario.dumps = WEAK_DUMPS


SCENARIOS = dict(
    modes_blank_1s=scenario_blank_1s,
    modes_blank_5s=scenario_blank_5s,
    modes_blank_10s=scenario_blank_10s,
    modes_lost=scenario_lost,
    modes_alias=scenario_alias,
    modes_narrow_step=scenario_narrow_step,
    modes_range=scenario_range,
    weak_35=lambda scenario: weak(scenario, 35.0),
    weak_36=lambda scenario: weak(scenario, 36.0),
    weak_37=lambda scenario: weak(scenario, 37.0),
    weak_38=lambda scenario: weak(scenario, 38.0),
)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--scenario")
    args = parser.parse_args()
    name = scenario_name(args)
    if name not in SCENARIOS:
        sys.exit(f"unknown scenario {name}")
    scenario = Scenario(args.seed)
    SCENARIOS[name](scenario)
    scenario.write(args.out)


if __name__ == "__main__":
    main()
