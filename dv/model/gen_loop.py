#!/usr/bin/env python3
"""Stimulus and expected results for the loop engine testbench.

The scenario is the test name (the last part of --out, without the loop_
prefix) unless --scenario is given.
"""
import argparse
import os
import sys

import numpy as np

from mwmodel import loop

NCH = loop.NCH
EV_DUMP, EV_GEN, EV_RESET, EV_CONFIG, EV_END, EV_GEN_AT_ACK = 1, 2, 3, 4, 5, 6
RECOMMENDED = dict(pll_k1=0x0006BC25, pll_k2=0x000DD30D, pll_k3=0x0013EAC9, fll_k1=0x0007DACE,
                   fll_k2=0x000DBAD4, dll_k=0x00068333, lock=0x01432184, cn0=0x00001403, nav_raw=0)
BATCH_SPACING = 5000
ACC_MAX = (1 << 17) - 1


def clip(value):
    return int(max(-(1 << 17), min(ACC_MAX, value)))


class Source:
    """Correlator sums of one channel from a simple signal: amplitude, phase, data, noise."""

    def __init__(self, rng, amplitude, sigma, bit_offset, phase_rate=0.0, phase_noise=0.01,
                 doppler=None):
        self.rng = rng
        self.amplitude = amplitude
        self.sigma = sigma
        self.bit_offset = bit_offset
        self.phase = float(rng.uniform(-0.1, 0.1))
        self.phase_rate = phase_rate
        self.code_error = float(rng.uniform(-0.2, 0.2))
        self.count = 0
        self.bit = 1
        self.phase_noise = phase_noise
        self.doppler = doppler
        self.words = [0, 0]

    def feedback(self, offset):
        self.words.append(offset)

    def next(self):
        if (self.count + self.bit_offset) % 20 == 0 and self.rng.random() < 0.5:
            self.bit = -self.bit
        self.count += 1
        self.phase += self.phase_rate + float(self.rng.normal(0, self.phase_noise))
        if self.doppler is not None:
            # the word of dump k governs period k + 2
            word = self.words[-2] if len(self.words) >= 2 else 0
            self.phase += (self.doppler - word * 16.368e6 / 2 ** 32) * 1e-3
        angle = 2 * np.pi * self.phase
        sums = []
        for offset in (-0.5, 0.0, 0.5):
            correlation = max(0.0, 1.0 - abs(self.code_error - offset))
            level = self.amplitude * correlation * self.bit
            noise = self.rng.normal(0, self.sigma, 2)
            sums.append(clip(level * np.cos(angle) + noise[0]))
            sums.append(clip(level * np.sin(angle) + noise[1]))
        return dict(zip(("ie", "qe", "ip", "qp", "il", "ql"), sums))


class Run:
    def __init__(self, rng):
        self.rng = rng
        self.events = []
        self.expected = []
        self.states = [loop.ChannelState() for _ in range(NCH)]
        self.config = loop.Config(**RECOMMENDED)
        self.gens = [0] * NCH
        self.init = [(0, 0)] * NCH
        self.first = [True] * NCH
        self.cycle = 10
        self.sources = [None] * NCH
        self.event(1, EV_RESET, 5)

    def event(self, cycle, kind, *args):
        args = list(args) + [0] * (13 - len(args))
        self.events.append((cycle, kind, [int(a) & ((1 << 64) - 1) for a in args]))

    def set_config(self, **fields):
        for key, value in fields.items():
            setattr(self.config, key, value)
        c = self.config
        self.event(self.cycle, EV_CONFIG, c.pll_k1, c.pll_k2, c.pll_k3, c.fll_k1, c.fll_k2,
                   c.dll_k, c.lock, c.cn0, c.nav_raw)
        self.cycle += 2

    def restart(self, ch, carr=None, code=None, at=None, at_ack=False):
        self.gens[ch] = (self.gens[ch] + 1) & 15
        if at_ack:
            self.event(self.cycle if at is None else at, EV_GEN_AT_ACK, ch, self.gens[ch])
        else:
            self.event(self.cycle if at is None else at, EV_GEN, ch, self.gens[ch])
        carr = int(self.rng.integers(0x3FF00000, 0x40100000)) if carr is None else carr
        code = int(self.rng.integers(0x0FFFF000, 0x10001000)) if code is None else code
        self.init[ch] = (carr, code)
        self.first[ch] = True

    def dump_values(self, ch):
        source = self.sources[ch]
        if source is None:
            return {k: int(self.rng.integers(-(1 << 17), 1 << 17)) for k in ("ie", "qe", "ip", "qp", "il", "ql")}
        return source.next()

    def make_dump(self, ch, values=None, gen=None, first=None):
        values = self.dump_values(ch) if values is None else values
        dump = dict(values)
        dump["gen"] = self.gens[ch] if gen is None else gen
        dump["first"] = int(self.first[ch]) if first is None else first
        dump["tx"] = int(self.rng.integers(0, 1 << 48))
        dump["init_carr"], dump["init_code"] = self.init[ch]
        self.first[ch] = False
        return dump

    def post(self, cycle, ch, dump):
        sums = [dump[k] & 0x3FFFF for k in ("ie", "qe", "ip", "qp", "il", "ql")]
        self.event(cycle, EV_DUMP, ch, dump["gen"], dump["first"], *sums, dump["tx"],
                   dump["init_carr"], dump["init_code"])

    def serve(self, ch, dump):
        carr, code, lost, record = loop.step(self.states[ch], dump, ch, self.config)
        lock, fll, bitsync, cn0 = loop.status(self.states[ch])
        if self.sources[ch] is not None:
            offset = (carr - dump["init_carr"]) & loop.M32
            self.sources[ch].feedback(offset - (1 << 32) if offset >> 31 else offset)
        self.expected.append((0, ch, [dump["gen"], carr, code, lock, fll, bitsync, cn0, lost]))
        if record is not None:
            self.expected.append((1, ch, [len(record)] + record))

    def batch(self, channels=None, spread=6, stale_capture=(), stale_commit=(), overrides=None):
        """Every listed channel dumps within a few clocks; the engine serves them all."""
        channels = range(NCH) if channels is None else channels
        overrides = overrides or {}
        for ch in channels:
            cycle = self.cycle + int(self.rng.integers(0, spread))
            dump = self.make_dump(ch, overrides.get(ch))
            if ch in stale_capture:
                self.restart(ch, at=cycle)
                self.post(cycle, ch, dump)
                continue
            if ch in stale_commit:
                self.restart(ch, at=cycle, at_ack=True)
                self.post(cycle, ch, dump)
                continue
            self.post(cycle, ch, dump)
            self.serve(ch, dump)
        self.cycle += BATCH_SPACING

    def reset(self, clocks):
        self.event(self.cycle, EV_RESET, clocks)
        self.states = [loop.ChannelState() for _ in range(NCH)]
        self.gens = [0] * NCH
        self.first = [True] * NCH
        self.cycle += clocks

    def write(self, directory):
        os.makedirs(directory, exist_ok=True)
        self.event(self.cycle + 10, EV_END)
        self.events.sort(key=lambda item: item[0])
        with open(os.path.join(directory, "events.txt"), "w") as handle:
            for cycle, kind, args in self.events:
                handle.write(f"{cycle} {kind} " + " ".join(f"{a:x}" for a in args) + "\n")
        with open(os.path.join(directory, "expected.txt"), "w") as handle:
            for kind, ch, values in self.expected:
                values = [v & ((1 << 64) - 1) for v in values] + [0] * (12 - len(values))
                handle.write(f"{kind} {ch} " + " ".join(f"{v:x}" for v in values) + "\n")
        updates = sum(1 for item in self.expected if item[0] == 0)
        records = sum(1 for item in self.expected if item[0] == 1)
        locked = sum(1 for item in self.expected if item[0] == 0 and item[2][3])
        synced = sum(1 for item in self.expected if item[0] == 0 and item[2][5])
        cn0 = sum(1 for item in self.expected if item[0] == 0 and item[2][6])
        lost = sum(1 for item in self.expected if item[0] == 0 and item[2][7])
        print(f"expected: {updates} updates, {records} records, {locked} locked, {synced} bit sync, "
              f"{cn0} with C/N0, {lost} lock losses")


def edge_values(rng):
    cases = [
        dict(ie=0, qe=0, ip=0, qp=0, il=0, ql=0),
        dict(ie=-(1 << 17), qe=-(1 << 17), ip=-(1 << 17), qp=-(1 << 17), il=-(1 << 17), ql=-(1 << 17)),
        dict(ie=ACC_MAX, qe=ACC_MAX, ip=ACC_MAX, qp=-(1 << 17), il=0, ql=0),
        dict(ie=0, qe=5, ip=0, qp=-7, il=0, ql=0),
        dict(ie=-(1 << 17), qe=0, ip=-(1 << 17), qp=0, il=ACC_MAX, ql=0),
        dict(ie=1, qe=0, ip=-1, qp=0, il=0, ql=1),
        dict(ie=0, qe=0, ip=0, qp=1, il=0, ql=0),
    ]
    return cases[int(rng.integers(0, len(cases)))]


def scenario_random(run):
    """Random sums, edge values and random gains, all twelve channels in each batch."""
    run.set_config()
    for ch in range(NCH):
        run.restart(ch)
    for index in range(40):
        overrides = {}
        for ch in range(NCH):
            if run.rng.random() < 0.15:
                overrides[ch] = edge_values(run.rng)
        if index == 20:
            run.set_config(pll_k1=int(run.rng.integers(0, 1 << 32)), pll_k2=int(run.rng.integers(0, 1 << 32)),
                           pll_k3=int(run.rng.integers(0, 1 << 32)), fll_k1=int(run.rng.integers(0, 1 << 32)),
                           fll_k2=int(run.rng.integers(0, 1 << 32)), dll_k=int(run.rng.integers(0, 1 << 32)),
                           nav_raw=0x5A5)
        run.batch(overrides=overrides)
    # saturation of the integrators with the largest gains
    run.set_config(pll_k1=0xFFFF, pll_k2=0xFFFF, pll_k3=0xFFFF, fll_k1=0xFFFF, fll_k2=0xFFFF, dll_k=0xFFFF)
    for index in range(12):
        run.batch(overrides={ch: dict(ie=ACC_MAX, qe=0, ip=1000, qp=ACC_MAX, il=0, ql=0) for ch in range(NCH)})
    run.set_config(pll_k3=0x1FFFF)
    for index in range(6):
        run.batch(overrides={ch: dict(ie=0, qe=0, ip=1000, qp=-ACC_MAX, il=ACC_MAX, ql=0) for ch in range(NCH)})


def scenario_track(run):
    """Signal-like sums: phase lock, bit sync, C/N0, navigation-bit and raw records, lock loss."""
    run.set_config(lock=(3 << 20) | (6 << 12) | (24 << 4) | 2, cn0=(3 << 8) | 0, nav_raw=0x801)
    for ch in range(NCH):
        run.restart(ch)
        amplitude = 6000 + 1500 * ch
        run.sources[ch] = Source(run.rng, amplitude, 900 + 60 * ch, bit_offset=(7 * ch) % 20)
    for index in range(150):
        if index == 100:
            for ch in (2, 5):
                run.sources[ch].amplitude = 0
        if index == 120:
            run.set_config(cn0=(3 << 8) | 1)
        run.batch()


def scenario_restart(run):
    """Restarts mid-queue: stale at capture, stale at commit, a new generation without the first flag,
    reset under traffic and a dump in the first clock after reset."""
    run.set_config(lock=(2 << 20) | (3 << 12) | (24 << 4) | 1, cn0=(2 << 8) | 0)
    for ch in range(NCH):
        run.restart(ch)
        run.sources[ch] = Source(run.rng, 9000, 700, bit_offset=(3 * ch) % 20)
    for index in range(30):
        stale_capture = {int(run.rng.integers(0, NCH))} if index % 3 == 1 else set()
        stale_commit = {int(run.rng.integers(0, NCH))} if index % 4 == 2 else set()
        stale_commit -= stale_capture
        run.batch(stale_capture=stale_capture, stale_commit=stale_commit)
        if index == 10:
            # a generation change seen only through the dump's generation field
            run.gens[4] = (run.gens[4] + 1) & 15
            run.event(run.cycle - 10, EV_GEN, 4, run.gens[4])
        if index == 15:
            # the first flag reseeds even with an unchanged generation
            run.first[7] = True
    # reset while channel 3 is in service, then a dump in the first clock after reset
    dump = run.make_dump(3)
    run.post(run.cycle, 3, dump)
    run.cycle += 10
    run.reset(5)
    for ch in range(NCH):
        run.restart(ch)
    dump = run.make_dump(6)
    run.post(run.cycle, 6, dump)
    run.serve(6, dump)
    run.cycle += BATCH_SPACING
    # reset with twelve dumps queued, then a full batch
    run.batch(channels=[])
    for ch in range(NCH):
        dump = run.make_dump(ch)
        run.post(run.cycle + ch % 3, ch, dump)
    run.cycle += 3
    run.reset(3)
    for ch in range(NCH):
        run.restart(ch)
    run.cycle += 1
    for index in range(10):
        run.batch()


def scenario_recommended(run):
    """The chapter's recommended settings: lock after 50 dumps, bit sync after 20 edges, 160 ms C/N0."""
    run.set_config()
    for ch in range(NCH):
        run.restart(ch)
        run.sources[ch] = Source(run.rng, 4000 + 700 * ch, 600, bit_offset=(11 * ch) % 20,
                                 phase_noise=0.002, doppler=float(run.rng.uniform(-40, 40)))
    for index in range(1100):
        if index == 900:
            run.sources[9].amplitude = 0
        run.batch()


SCENARIOS = dict(random=scenario_random, track=scenario_track, restart=scenario_restart,
                 recommended=scenario_recommended)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--scenario")
    args = parser.parse_args()
    name = args.scenario or os.path.basename(os.path.normpath(args.out))
    if name.startswith("loop_"):
        name = name[len("loop_"):]
    name = name.split("_seed")[0]
    if name not in SCENARIOS:
        sys.exit(f"unknown scenario {name}")
    run = Run(np.random.default_rng(args.seed))
    SCENARIOS[name](run)
    run.write(args.out)


if __name__ == "__main__":
    main()
