#!/usr/bin/env python3
"""Stimulus and expected results for the loop engine testbench.

The scenario is the test name (the last part of --out, without the loop_
prefix) unless --scenario is given.
"""
import argparse
import ctypes
import math
import os
import re
import subprocess
import sys

import numpy as np

from gen_chain import NOISE_MARGIN, dll_sigma_ns
from mwmodel import loop
from mwmodel import signal

NCH = loop.NCH
EV_DUMP, EV_GEN, EV_RESET, EV_CONFIG, EV_END, EV_GEN_AT_ACK = 1, 2, 3, 4, 5, 6
RECOMMENDED = dict(pll_k1=0x0006BC25, pll_k2=0x000DD30D, pll_k3=0x0013EAC9, fll_k1=0x0007DACE,
                   fll_k2=0x00000000, dll_k=0x00068333, lock=0x01432184, cn0=0x00001403, nav_raw=0)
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
        self.tx = [int(rng.integers(0, 1 << 48)) for _ in range(NCH)]
        self.bit_ends = [[] for _ in range(NCH)]
        # closed loop: front-end bandwidth in Hz (0 for none), and the code bias window and bound
        self.bandwidth = 0.0
        self.bias_from = 0
        self.bias_limit_ns = 0.0
        # closed loop: every declared lock must hold to the end of the run
        self.hold_lock = 0
        # closed loop: signal changes by channel and dump, and a hook that plans them from the model
        self.signal_plan = {}
        self.signal_hook = None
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
        loop.retire(self.states[ch])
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
        # consecutive code periods, 81,840 ticks apart
        self.tx[ch] = (self.tx[ch] + 81840) & ((1 << 48) - 1)
        dump["tx"] = self.tx[ch]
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
        if record is not None and record[0] >> 28 == 1 and self.sources[ch] is not None:
            self.bit_ends[ch].append(self.sources[ch].count)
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
    # a configuration change during a service: the values of the capture clock serve it
    when = run.cycle
    run.batch(channels=[3], spread=1)
    c = run.config
    c.pll_k1, c.dll_k, c.nav_raw = 0x0003BC25, 0x00058333, 0x008
    run.event(when + 5, EV_CONFIG, c.pll_k1, c.pll_k2, c.pll_k3, c.fll_k1, c.fll_k2, c.dll_k, c.lock, c.cn0,
              c.nav_raw)
    run.batch()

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
            run.set_config(cn0=(3 << 8) | 2)
        if index == 131:
            # a smaller window mid-window
            run.set_config(cn0=(3 << 8) | 0)
        run.batch()


def scenario_gap(run):
    """Dumps lost to an overrun and a transmit-epoch correction: the bit edge is found again, and
    every navigation bit spans exactly one bit of its source."""
    run.set_config(lock=(3 << 20) | (6 << 12) | (24 << 4) | 2, cn0=(3 << 8) | 2, nav_raw=0x001)
    for ch in range(NCH):
        run.restart(ch)
        run.sources[ch] = Source(run.rng, 6000 + 400 * ch, 600, bit_offset=(7 * ch) % 20,
                                 phase_noise=0.002, doppler=float(run.rng.uniform(-20, 20)))
    for index in range(700):
        if index in (150, 270):
            # one dump of channels 1 and 4 lost, three of channel 7
            for ch, lost in ((1, 1), (4, 1), (7, 3)):
                for _ in range(lost):
                    run.sources[ch].next()
                    run.sources[ch].words.append(run.sources[ch].words[-1])
                    run.tx[ch] = (run.tx[ch] + 81840) & ((1 << 48) - 1)
        if index == 200:
            # a transmit-epoch correction on channel 8
            run.tx[8] += 12345
        run.batch()
    check_bit_edges(run, after=300)


def check_bit_edges(run, after):
    """Every navigation bit of the model spans exactly one bit of its source, and every channel
    that sends navigation bits has some after the given dump."""
    for ch in range(NCH):
        if (run.config.nav_raw >> ch) & 1:
            continue
        source = run.sources[ch]
        for count in run.bit_ends[ch]:
            if (count + source.bit_offset) % 20 != 0:
                raise AssertionError(f"channel {ch}: a navigation bit ends at dump {count}, off the bit edge")
        if not any(count > after for count in run.bit_ends[ch]):
            raise AssertionError(f"channel {ch}: no navigation bit after dump {after}")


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
            loop.retire(run.states[4])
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

    # reset while the state of a committed dump is being written back
    dump = run.make_dump(9)
    run.post(run.cycle, 9, dump)
    run.serve(9, dump)
    run.cycle += 225
    run.reset(3)
    for ch in range(NCH):
        run.restart(ch)
    for index in range(4):
        run.batch()


def scenario_recommended(run):
    """Recommended settings: lock after 50 dumps, bit sync after 20 edges, 160 ms C/N0."""
    run.set_config()
    for ch in range(NCH):
        run.restart(ch)
        run.sources[ch] = Source(run.rng, 4000 + 700 * ch, 600, bit_offset=(11 * ch) % 20,
                                 phase_noise=0.002, doppler=float(run.rng.uniform(-40, 40)))
    for index in range(1100):
        if index == 900:
            run.sources[9].amplitude = 0
        run.batch()


class Phasor:
    """A prompt without noise that turns by a set rate a dump, for readings the test chooses."""

    def __init__(self, amplitude=20000, offset=0.125):
        self.amplitude = amplitude
        self.offset = offset
        self.phase = 0.0
        self.rate = 0.0
        self.bit = 1

    def feedback(self, offset):
        pass

    def next(self):
        self.phase += self.rate
        angle = 2 * np.pi * (self.phase + self.offset)
        i = self.bit * self.amplitude * np.cos(angle)
        q = self.bit * self.amplitude * np.sin(angle)
        return dict(ie=clip(i / 2), qe=clip(q / 2), ip=clip(i), qp=clip(q), il=clip(i / 2), ql=clip(q / 2))


# readings of a turning prompt, in cycles a dump: 0.5 is the alias 500 Hz away
ALIAS = 0.5
MODES_LOCK = (30 << 20) | (40 << 12) | (24 << 4) | 2
MODES_N_LOCK = 40


def expect(condition, text):
    if not condition:
        raise AssertionError(f"modes scenario: {text}")


def scenario_modes(run):
    """Returns to the wide mode from the narrow, trial and locked modes on prompts that turn at a chosen
    rate, with data transitions, a gap, a reseed and the rate integrator after each return."""
    run.set_config(lock=MODES_LOCK)
    phasors = {}
    for ch in range(NCH):
        run.restart(ch)
        phasors[ch] = Phasor()
        run.sources[ch] = phasors[ch]
    # a prompt 45 degrees off fails the ratio test, so such a channel stays narrow once settled
    for ch in (1, 2, 3, 5, 9):
        phasors[ch].offset = 0.0
    updates = {ch: [] for ch in range(NCH)}

    def dump(ch, rate=0.0, flip=False, gap=False):
        phasors[ch].rate = rate
        if flip:
            phasors[ch].bit = -phasors[ch].bit
        if gap:
            # one code period lost to an overrun
            phasors[ch].next()
            run.tx[ch] = (run.tx[ch] + 81840) & ((1 << 48) - 1)
        return ch

    def mode(ch):
        return run.states[ch].mode

    def settle(ch, target):
        for _ in range(200):
            if mode(ch) == target:
                return
            yield dump(ch)
        expect(False, f"channel {ch} never reached mode {target}")

    def narrow_alias(ch):
        yield from settle(ch, loop.NARROW)
        for _ in range(10):
            yield dump(ch)
        for index in range(8):
            yield dump(ch, ALIAS)
            expect(mode(ch) == (loop.WIDE if index == 7 else loop.NARROW), f"channel {ch} alias run {index}")
            expect(updates[ch][-1][7] == 0, f"channel {ch} event at a silent return")
        # the wide mode ignores readings of the alias, then settles again
        for _ in range(20):
            yield dump(ch, ALIAS)
            expect(mode(ch) == loop.WIDE, f"channel {ch} settled on the alias")
        yield from settle(ch, loop.NARROW)
        # a data transition on the alias reads inside the limit and clears the count
        for index in range(7):
            yield dump(ch, ALIAS)
        yield dump(ch, ALIAS, flip=True)
        for index in range(7):
            yield dump(ch, ALIAS)
            expect(mode(ch) == loop.NARROW, f"channel {ch} counted across a data transition")
        yield dump(ch, ALIAS)
        expect(mode(ch) == loop.WIDE, f"channel {ch} did not return after a transition")

    def trial_alias(ch):
        yield from settle(ch, loop.TRIAL)
        for index in range(8):
            yield dump(ch, ALIAS)
            expect(mode(ch) == (loop.WIDE if index == 7 else loop.TRIAL), f"channel {ch} trial run {index}")
        expect(updates[ch][-1][7] == 0 and updates[ch][-1][4] == 1, f"channel {ch} return from a trial")
        expect(run.states[ch].a == 0, f"channel {ch} rate kept at the return")

    def locked_alias(ch):
        yield from settle(ch, loop.LOCKED)
        # data transitions alone, one reading each, never lose the lock
        for index in range(100):
            yield dump(ch, flip=index % 20 == 0)
            expect(mode(ch) == loop.LOCKED, f"channel {ch} lost lock at a transition")
        for index in range(7):
            yield dump(ch, ALIAS)
        yield dump(ch, ALIAS, flip=True)
        for index in range(8):
            yield dump(ch, ALIAS)
            expect(mode(ch) == (loop.WIDE if index == 7 else loop.LOCKED), f"channel {ch} locked run {index}")
            expect(updates[ch][-1][7] == int(index == 7), f"channel {ch} lock-lost event")

    def held_after(ch, dumps):
        # with readings of zero and a first-order FLL, only the rate integrator moves the word
        words = []
        for _ in range(dumps):
            yield dump(ch)
            expect(mode(ch) == loop.WIDE, f"channel {ch} settled early")
            words.append(updates[ch][-1][1])
        expect(len(set(words)) == 1, f"channel {ch} carrier word moved after the return: {words}")

    def lock_loss_rate(ch):
        yield from settle(ch, loop.LOCKED)
        # 30 degrees of phase error still pass the ratio test and build up the rate integrator
        phasors[ch].offset = 30 / 360
        for _ in range(40):
            yield dump(ch)
        expect(run.states[ch].a != 0, f"channel {ch} has no rate to clear")
        phasors[ch].offset = 0.125
        for _ in range(200):
            yield dump(ch)
            if mode(ch) == loop.WIDE:
                break
        expect(updates[ch][-1][7] == 1 and run.states[ch].a == 0, f"channel {ch} lock loss")
        yield from held_after(ch, 7)

    def gap_alias(ch):
        yield from settle(ch, loop.NARROW)
        for _ in range(5):
            yield dump(ch)
        for _ in range(4):
            yield dump(ch, ALIAS)
        # the dump after a gap has no reading and keeps the count
        yield dump(ch, ALIAS, gap=True)
        for index in range(4):
            yield dump(ch, ALIAS)
            expect(mode(ch) == (loop.WIDE if index == 3 else loop.NARROW), f"channel {ch} gap run {index}")

    def declared_alias(ch):
        yield from settle(ch, loop.TRIAL)
        while run.states[ch].lcount < MODES_N_LOCK - 8:
            yield dump(ch)
        # the eighth reading falls on the dump whose ratio test would declare lock
        for index in range(8):
            yield dump(ch, ALIAS)
            expect(updates[ch][-1][3] == 0, f"channel {ch} showed lock")
        expect(mode(ch) == loop.WIDE and updates[ch][-1][7] == 0, f"channel {ch} declared on the alias")

    def limit_alias(ch):
        yield from settle(ch, loop.NARROW)
        # 0.24 cycle (240 Hz) lies inside the quarter cycle, 0.26 outside
        for _ in range(30):
            yield dump(ch, 0.24)
            expect(mode(ch) == loop.NARROW, f"channel {ch} left inside the limit")
        for _ in range(30):
            yield dump(ch, -0.24)
            expect(mode(ch) == loop.NARROW, f"channel {ch} left inside the limit")
        for _ in range(8):
            yield dump(ch, -0.26)
        expect(mode(ch) == loop.WIDE, f"channel {ch} stayed outside the limit")

    def transitions_alias(ch):
        yield from settle(ch, loop.NARROW)
        for index in range(100):
            yield dump(ch, flip=index % 20 == 3)
            expect(mode(ch) == loop.NARROW, f"channel {ch} left at a transition")
        for _ in range(8):
            yield dump(ch, -0.48)
        expect(mode(ch) == loop.WIDE, f"channel {ch} stayed near the alias")

    def reseed_alias(ch):
        yield from settle(ch, loop.NARROW)
        for _ in range(5):
            yield dump(ch, ALIAS)
        # a new generation seeds the state, count included
        run.restart(ch, carr=run.init[ch][0], code=run.init[ch][1])
        yield dump(ch)
        yield from settle(ch, loop.NARROW)
        for _ in range(3):
            yield dump(ch, ALIAS)
        expect(mode(ch) == loop.NARROW, f"channel {ch} kept the count across a seeding")
        for _ in range(5):
            yield dump(ch, ALIAS)
        expect(mode(ch) == loop.WIDE, f"channel {ch} did not return after the seeding")

    def trial_fail_alias(ch):
        yield from settle(ch, loop.TRIAL)
        for _ in range(4):
            yield dump(ch, ALIAS)
        # the trial fails on the alias turned by a quarter cycle, and the count goes on in the narrow mode
        phasors[ch].offset = 0.25
        seen_narrow = False
        for index in range(4):
            yield dump(ch, ALIAS)
            seen_narrow = seen_narrow or mode(ch) == loop.NARROW
            expect(mode(ch) != loop.WIDE or index == 3, f"channel {ch} left early")
        expect(seen_narrow and mode(ch) == loop.WIDE, f"channel {ch} after the failed trial")

    def narrow_rate(ch):
        yield from settle(ch, loop.NARROW)
        # 45 degrees of phase error build the rate integrator in the narrow mode
        for _ in range(40):
            yield dump(ch)
        expect(run.states[ch].a != 0, f"channel {ch} has no rate to clear")
        for _ in range(8):
            yield dump(ch, ALIAS)
        expect(mode(ch) == loop.WIDE and run.states[ch].a == 0, f"channel {ch} return from narrow")
        yield from held_after(ch, 7)

    programs = {0: narrow_alias, 1: trial_alias, 2: locked_alias, 3: lock_loss_rate, 4: gap_alias,
                5: declared_alias, 6: limit_alias, 7: transitions_alias, 8: reseed_alias,
                9: trial_fail_alias, 10: narrow_rate}
    scripts = {ch: program(ch) for ch, program in programs.items()}
    finished = set()
    while len(finished) < len(scripts):
        channels = []
        for ch, script in scripts.items():
            if ch in finished:
                continue
            try:
                channels.append(next(script))
            except StopIteration:
                finished.add(ch)
        # channel 11 turns slowly all along
        channels.append(dump(11, 0.01))
        before = len(run.expected)
        run.batch(channels=channels)
        for kind, ch, values in run.expected[before:]:
            if kind == 0:
                updates[ch].append(values)


def load_channel_model(directory):
    """The C channel-and-signal model, built as a shared library for the closed loop."""
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    library = os.path.join(directory, "mw_chan_model.so")
    subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-o", library,
                    os.path.join(root, "dv/c/mw_chan_model.c"), "-lm"], check=True)
    model = ctypes.CDLL(library)
    c_long = ctypes.c_longlong
    model.mw_bank_start.argtypes = [ctypes.c_int] * 5 + [c_long, c_long, ctypes.c_int]
    model.mw_bank_clock.argtypes = [ctypes.c_int, ctypes.c_int, c_long, ctypes.c_int]
    model.mw_bank_run.argtypes = [c_long, ctypes.c_int, c_long]
    model.mw_sig_noise.argtypes = [c_long, ctypes.c_double, ctypes.c_double]
    model.mw_sig_config.argtypes = [ctypes.c_int, ctypes.c_int] + [ctypes.c_double] * 7
    model.mw_sig_data.argtypes = [ctypes.c_int, c_long]
    model.mw_bank_dump.argtypes = [ctypes.c_int] + [ctypes.POINTER(c_long)] * 11
    model.mw_bank_event.argtypes = [ctypes.c_int, ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int)] + \
        [ctypes.POINTER(c_long)] * 8
    model.mw_bank_code_phase.restype = c_long
    model.mw_sig_value.argtypes = [c_long]
    model.mw_sig_value.restype = ctypes.c_double
    model.mw_sig_filter.argtypes = [ctypes.c_double]
    return model


def check_front_end(model, bandwidth):
    """The C and Python front ends agree to the bit on a band-limited code without noise, data or carrier."""
    trajectory = signal.Trajectory(7, chip0=100.3, code_doppler=0.37, if_freq=0.0, cn0_dbhz=50.0)
    model.mw_sig_clear()
    model.mw_sig_noise(1, 1.0, 1.0)
    model.mw_sig_config(0, 7, trajectory.chip0, signal.CHIP_RATE + trajectory.code_doppler, 0.0, 0.0, 0.0, 0.0, 50.0)
    # the amplitude is set by the noise sigma in force at the configuration
    model.mw_sig_noise(1, 0.0, 1.0)
    model.mw_sig_filter(bandwidth)
    values = np.array([model.mw_sig_value(n) for n in range(20000)])
    if not np.array_equal(values, trajectory.signal(0, 20000, 1.0, bandwidth)):
        raise AssertionError("C and Python front ends differ")


def closed_loop(run, directory, channels, dumps_per_channel, tick0):
    """The loop model closed around the C channel model; the testbench closes the engine RTL around it."""
    model = load_channel_model(directory)
    c = run.config
    with open(os.path.join(directory, "closed.txt"), "w") as handle:
        handle.write(f"{tick0:x} {len(channels)} {dumps_per_channel}\n")
        handle.write(" ".join(f"{v:x}" for v in (c.pll_k1, c.pll_k2, c.pll_k3, c.fll_k1, c.fll_k2, c.dll_k,
                                                  c.lock, c.cn0, c.nav_raw)) + "\n")
        handle.write(f"{run.noise_seed} 1.0 {run.threshold:.17g}\n")
        handle.write(" ".join(str(v) for v in run.checks) + f" {run.hold_lock}\n")
        handle.write(f"{run.bandwidth:.17g} {run.bias_from} {run.bias_limit_ns:.17g}\n")
        for spec in channels:
            handle.write(" ".join(str(v) for v in (spec["ch"], spec["prn"])) + " " +
                         " ".join(f"{v:.17g}" for v in spec["signal"]) + " " +
                         " ".join(f"{v:x}" for v in (spec["carr"], spec["code"], spec["chip"], spec["frac"],
                                                     spec["tx"], spec["data"])) + "\n")
    # the C code generator against the Python one
    for spec in channels:
        words = signal.code_words(signal.ca_code(spec["prn"]))
        if [model.mw_ca_word(spec["prn"], w) & loop.M32 for w in range(32)] != words:
            raise AssertionError(f"C and Python C/A codes of PRN {spec['prn']} differ")
    if run.bandwidth > 0:
        check_front_end(model, run.bandwidth)
    model.mw_bank_reset()
    model.mw_sig_clear()
    model.mw_sig_noise(run.noise_seed, 1.0, run.threshold)
    model.mw_sig_filter(run.bandwidth)
    tick = tick0
    for spec in channels:
        model.mw_sig_config(spec["ch"], spec["prn"], *spec["signal"])
        model.mw_sig_data(spec["ch"], spec["data"])
        for word in range(32):
            model.mw_bank_code_write(32 * spec["ch"] + word, model.mw_ca_word(spec["prn"], word))
            model.mw_bank_clock(0, 0, tick, 0)
            tick += 1
    model.mw_bank_enable(sum(1 << spec["ch"] for spec in channels))
    model.mw_bank_clock(0, 0, tick, 0)
    tick += 1
    for spec in channels:
        model.mw_bank_start(spec["ch"], spec["carr"], spec["code"], spec["chip"], spec["frac"], spec["tx"],
                            tick0 + 1000, 0)
        model.mw_bank_clock(0, 0, tick, 0)
        tick += 1
    # idle clocks up to the first sample, so that the start condition sees a steady tick and every
    # channel starts on sample 0
    while tick < tick0 + 1000:
        model.mw_bank_clock(0, 0, tick, 0)
        tick += 1

    # samples from tick0 + 1000 on, one every five ticks
    sample = 0
    served = {spec["ch"]: 0 for spec in channels}
    values = [ctypes.c_longlong() for _ in range(11)]
    kind = ctypes.c_int()
    channel = ctypes.c_int()
    event_values = [ctypes.c_longlong() for _ in range(8)]
    errors = []
    truth = {spec["ch"]: spec["signal"][:3] for spec in channels}
    signals = {spec["ch"]: (spec["prn"], spec["data"], list(spec["signal"])) for spec in channels}
    changes = []
    run.signals = signals
    code_errors = {spec["ch"]: [] for spec in channels}
    while min(served.values()) < dumps_per_channel:
        used = model.mw_bank_run(sample, 100000, tick0 + 1000 + 5 * sample)
        sample += used
        idle = False
        for index in range(model.mw_bank_event_count()):
            model.mw_bank_event(index, ctypes.byref(kind), ctypes.byref(channel),
                                *[ctypes.byref(v) for v in event_values])
            if kind.value != 0:
                continue
            ch = channel.value
            model.mw_bank_dump(ch, *[ctypes.byref(v) for v in values])
            gen, first, ie, qe, ip, qp, il, ql, tx, init_carr, init_code = [v.value for v in values]
            dump = dict(gen=gen, first=first, tx=tx & ((1 << 48) - 1), init_carr=init_carr & loop.M32,
                        init_code=init_code & loop.M32)
            for name, value in zip(("ie", "qe", "ip", "qp", "il", "ql"), (ie, qe, ip, qp, il, ql)):
                dump[name] = loop.signed(value, 18)
            model.mw_bank_ack(ch)
            if served[ch] >= dumps_per_channel:
                continue
            served[ch] += 1
            for change in run.signal_plan.pop((ch, served[ch]), []):
                apply_signal_change(model, run, ch, served[ch], sample, change, changes)
            if run.bias_from and served[ch] > run.bias_from:
                code_errors[ch].append(code_error_ns(model.mw_bank_code_phase(ch), truth[ch], sample))
            carr, code, lost, record = loop.step(run.states[ch], dump, ch, run.config)
            lock, fll, bitsync, cn0 = loop.status(run.states[ch])
            run.expected.append((0, ch, [gen, carr, code, lock, fll, bitsync, cn0, lost]))
            if record is not None:
                run.expected.append((1, ch, [len(record)] + record))
            run.trace.append((ch, sample, ip, qp, carr, code))
            if run.signal_hook is not None:
                run.signal_hook(run, ch, served[ch])
            model.mw_bank_update(ch, gen, carr, code)
            model.mw_bank_clock(0, 0, tick0 + 1000 + 5 * sample - 1, 0)
            idle = True
        # the bank drops a sample in the clock after a used one, so the frame gets an idle clock
        if not idle:
            model.mw_bank_clock(0, 0, tick0 + 1000 + 5 * sample - 1, 0)
    if run.signal_plan:
        raise AssertionError(f"signal changes never applied: {sorted(run.signal_plan)}")
    with open(os.path.join(directory, "signal_changes.txt"), "w") as handle:
        handle.write(f"{len(changes)}\n")
        for ch, dump, kind, prn, data, values, lock_after, range_hz in changes:
            handle.write(f"{ch} {dump} {kind} {prn} {data:x} " + " ".join(f"{v:.17g}" for v in values) +
                         f" {lock_after} {range_hz:.17g}\n")
    if run.bias_from:
        means = []
        for spec in channels:
            values = np.array(code_errors[spec["ch"]])
            means.append(float(values.mean()))
            print(f"model: channel {spec['ch']} offset {sample_offset(spec['signal'][0]):.4f} sample, "
                  f"code error {values.mean():+.3f} ns mean, {values.std():.3f} ns rms about it")
        print(f"model: rms of the mean code errors {np.sqrt(np.mean(np.square(means))):.3f} ns, "
              f"bound {run.bias_limit_ns:.3f} ns")
    return errors


BLANK, SIGNAL = 0, 1


def apply_signal_change(model, run, ch, dump, sample, change, changes):
    """Blank a channel's signal, or restore it with its carrier moved by a step, phase continuous.

    The step is given in Hz, or as the offset that the channel's last carrier word is to have from the
    moved carrier. A restored signal may carry a pull-in check: if the channel's carrier word lies within
    the range of the new carrier when it returns, it must hold phase lock from the given number of dumps
    later.
    """
    kind, step_hz, target_hz, lock_after, range_hz = change
    prn, data, values = run.signals[ch]
    if kind == BLANK:
        model.mw_sig_config(ch, 0, *values)
        changes.append((ch, dump, BLANK, 0, 0, values, 0, 0.0))
        return
    if target_hz is not None:
        carr = [entry[4] for entry in run.trace if entry[0] == ch][-1]
        step_hz = carr * 16.368e6 / 2 ** 32 - values[4] - target_hz
    t = sample / signal.SAMPLE_RATE
    values[3] -= step_hz * t
    values[4] += step_hz
    model.mw_sig_config(ch, prn, *values)
    model.mw_sig_data(ch, data)
    changes.append((ch, dump, SIGNAL, prn, data, list(values), lock_after, range_hz))


def code_error_ns(phase, truth, sample):
    """Replica code phase of the next sample against the signal's, in ns."""
    chip0, rate, accel = truth
    t = sample / signal.SAMPLE_RATE
    error = (phase >> 32) + (phase & loop.M32) / 2 ** 32 - (chip0 + rate * t + 0.5 * accel * t * t)
    error -= 1023.0 * np.floor((error + 511.5) / 1023.0)
    return error * 1e9 / signal.CHIP_RATE


def sample_offset(chip0):
    """Where the samples lie after the chip edges, in samples, at zero code Doppler."""
    return float((chip0 * signal.SAMPLES_PER_CHIP) % 1.0)


def closed_channel(run, ch, prn, doppler, cn0, carrier_error, code_error, bit_offset):
    """A channel started like a handover: its init words carry a carrier error and its code phase an error."""
    chip0 = float(run.rng.uniform(0, 1023))
    carr = int(round((4.092e6 + doppler + carrier_error) / 16.368e6 * 2 ** 32))
    code = int(round((1.023e6 + (doppler + carrier_error) / 1540.0) / 16.368e6 * 2 ** 32))
    chip_start = chip0 + code_error
    chip = int(np.floor(chip_start)) % 1023
    frac = int((chip_start - np.floor(chip_start)) * 2 ** 32)
    # whole code periods added to the signal's phase move its bit edges off the first dump
    run.restart(ch, carr=carr, code=code)
    return dict(ch=ch, prn=prn, carr=carr, code=code, chip=chip, frac=frac,
                tx=int(run.rng.integers(0, 1 << 40)), data=int(run.rng.integers(1, 1 << 40)),
                signal=(chip0 + 1023.0 * bit_offset, 1.023e6 + doppler / 1540.0, 0.0, float(run.rng.random()),
                        4.092e6 + doppler, 0.0, cn0))


def scenario_closed(run, directory=None, dumps=600):
    """The engine closed around the C channel model at low Doppler: lock, bit sync and C/N0."""
    run.set_config(cn0=(8 << 8) | 1, nav_raw=1 << 5)
    run.noise_seed = int(run.rng.integers(1, 1 << 31))
    run.threshold = 1.0
    run.trace = []
    channels = []
    for ch, prn, doppler, cn0 in ((0, 4, 120.0, 45.0), (5, 21, -60.0, 42.0), (11, 30, 0.0, 48.0)):
        channels.append(closed_channel(run, ch, prn, doppler, cn0, float(run.rng.uniform(-15, 15)),
                                       float(run.rng.uniform(-0.1, 0.1)), 0))
    run.closed = (channels, dumps)
    run.checks = (0, 0.0, 0, 0.0, 0.0, 0.0)


# pull-in and C/N0 bounds of the loop engine chapter, recommended settings
LOCK_BY = 700
FREQUENCY_TOLERANCE_HZ = 2.0
CN0_LOW_DB = -3.0
CN0_HIGH_DB = 1.0
PULL_IN_HZ = 400.0
# a locked channel is never nearer the alias 500 Hz away than the signal
FALSE_LOCK_HZ = 250.0


def start_closed(run):
    """Configuration, noise seed, sampler threshold and trace of a closed-loop scenario."""
    run.set_config()
    run.noise_seed = int(run.rng.integers(1, 1 << 31))
    run.threshold = 1.0
    run.trace = []


def scenario_handover(run, dumps=1200):
    """Handover starts within the guaranteed pull-in range at 38 and 50 dB-Hz: lock by 700 ms, held."""
    start_closed(run)
    channels = []
    starts = ((0, 4, 37.0, 50.0), (2, 9, -37.0, 38.0), (4, 13, 200.0, 38.0), (6, 17, -200.0, 38.0),
              (8, 21, 200.0, 50.0), (10, 25, -100.0, 38.0))
    for index, (ch, prn, error, cn0) in enumerate(starts):
        doppler = float(run.rng.uniform(-3000, 3000))
        channels.append(closed_channel(run, ch, prn, doppler, cn0, error, 0.126 if index % 2 == 0 else -0.126,
                                       (3 + 5 * index) % 20))
    run.closed = (channels, dumps)
    run.checks = (LOCK_BY, FREQUENCY_TOLERANCE_HZ, 800, CN0_LOW_DB, CN0_HIGH_DB, FALSE_LOCK_HZ)


def scenario_handover_edge(run, dumps=2000):
    """Handover starts at the edge of a bin, 250 Hz off, where the FLL discriminator folds."""
    start_closed(run)
    channels = []
    for index, (ch, prn, error, cn0) in enumerate(((1, 5, 250.0, 50.0), (3, 11, -250.0, 50.0),
                                                   (5, 15, 250.0, 38.0), (7, 19, -250.0, 38.0))):
        doppler = float(run.rng.uniform(-3000, 3000))
        channels.append(closed_channel(run, ch, prn, doppler, cn0, error, 0.126, (7 * index) % 20))
    run.closed = (channels, dumps)
    run.checks = (LOCK_BY, FREQUENCY_TOLERANCE_HZ, 800, CN0_LOW_DB, CN0_HIGH_DB, FALSE_LOCK_HZ)


def scenario_pullin(run, dumps=2000):
    """Starts at the edge of the pull-in range and inside it, both signs, at 38 and 50 dB-Hz."""
    start_closed(run)
    channels = []
    starts = ((0, 3, PULL_IN_HZ, 38.0), (2, 8, -PULL_IN_HZ, 38.0), (4, 14, PULL_IN_HZ, 50.0),
              (6, 20, -PULL_IN_HZ, 50.0), (8, 26, float(run.rng.uniform(250, PULL_IN_HZ)), 38.0),
              (10, 31, -float(run.rng.uniform(250, PULL_IN_HZ)), 38.0))
    for index, (ch, prn, error, cn0) in enumerate(starts):
        doppler = float(run.rng.uniform(-3000, 3000))
        channels.append(closed_channel(run, ch, prn, doppler, cn0, error, 0.126 if index % 2 == 0 else -0.126,
                                       (5 + 3 * index) % 20))
    run.closed = (channels, dumps)
    run.checks = (LOCK_BY, FREQUENCY_TOLERANCE_HZ, 800, CN0_LOW_DB, CN0_HIGH_DB, FALSE_LOCK_HZ)


def scenario_false_lock(run, dumps=1000):
    """Starts on the alias 500 Hz away and just inside it: no lock is ever declared off the signal."""
    start_closed(run)
    channels = []
    starts = ((1, 6, 500.0, 50.0), (3, 10, -500.0, 50.0), (5, 16, 480.0, 50.0), (7, 22, -480.0, 50.0),
              (9, 28, 500.0, 38.0), (11, 2, -480.0, 38.0))
    for index, (ch, prn, error, cn0) in enumerate(starts):
        doppler = float(run.rng.uniform(-3000, 3000))
        channels.append(closed_channel(run, ch, prn, doppler, cn0, error, 0.126, (2 + 7 * index) % 20))
    run.closed = (channels, dumps)
    run.checks = (0, 0.0, 0, 0.0, 0.0, FALSE_LOCK_HZ)


def scenario_cn0(run, dumps=2000):
    """C/N0 from 35 to 50 dB-Hz with bit edges away from the first dump, before and after bit sync."""
    start_closed(run)
    channels = []
    for index, (ch, prn, cn0) in enumerate(((1, 7, 35.0), (3, 12, 40.0), (7, 18, 45.0), (9, 27, 50.0))):
        doppler = float(run.rng.uniform(-3000, 3000))
        channels.append(closed_channel(run, ch, prn, doppler, cn0, float(run.rng.uniform(-10, 10)),
                                       float(run.rng.uniform(-0.1, 0.1)), 4 + 4 * index))
    run.closed = (channels, dumps)
    run.checks = (1000, FREQUENCY_TOLERANCE_HZ, 600, CN0_LOW_DB, CN0_HIGH_DB, FALSE_LOCK_HZ)


# blanked and stepped signals
BLANK_CN0_DBHZ = 40.0
BLANK_DUMPS = 400
STEP_CN0_DBHZ = 45.0


def first_narrow(run, ch, served, plan):
    """Plan a channel's signal changes from the dump after it first enters the narrow mode."""
    state = run.states[ch]
    if state.mode == loop.NARROW and ch not in run.narrow_at:
        run.narrow_at[ch] = served
        for offset, change in plan(ch):
            run.signal_plan.setdefault((ch, served + offset), []).append(change)


def scenario_blank(run, dumps=1400):
    """Signals blanked for 0.4 s once their channel is narrow. Six return on their carrier, two 480 to
    520 Hz away, as if the channel had drifted onto the alias: no lock off the signal, and lock on it
    whenever the channel is within the pull-in range at the return."""
    start_closed(run)
    run.narrow_at = {}
    channels = []
    steps = {}
    for index in range(8):
        ch = 1 + index
        error = float(run.rng.uniform(20, 40)) * (1 if index % 2 == 0 else -1)
        steps[ch] = 0.0 if index < 6 else float(run.rng.uniform(480, 520)) * (1 if index == 6 else -1)
        doppler = float(run.rng.uniform(-3000, 3000))
        channels.append(closed_channel(run, ch, 2 + 3 * index, doppler, BLANK_CN0_DBHZ, error, 0.05,
                                       (3 + 7 * index) % 20))

    def plan(ch):
        return [(2, (BLANK, 0.0, None, 0, 0.0)),
                (2 + BLANK_DUMPS, (SIGNAL, steps[ch], None, LOCK_BY, PULL_IN_HZ))]

    run.signal_hook = lambda run, ch, served: first_narrow(run, ch, served, plan)
    run.closed = (channels, dumps)
    run.checks = (0, FREQUENCY_TOLERANCE_HZ, -1, 0.0, 0.0, FALSE_LOCK_HZ)


def scenario_alias_step(run, dumps=1000):
    """Carriers stepped once their channel is narrow, so that its carrier word lies 480 to 520 Hz off,
    both signs, at 45 dB-Hz: no lock nearer the alias than the signal."""
    start_closed(run)
    run.narrow_at = {}
    channels = []
    offsets = {}
    for index in range(8):
        ch = 2 + index
        offsets[ch] = float(run.rng.uniform(480, 520)) * (1 if index % 2 == 0 else -1)
        error = float(run.rng.uniform(20, 40)) * (1 if index % 4 < 2 else -1)
        doppler = float(run.rng.uniform(-3000, 3000))
        channels.append(closed_channel(run, ch, 4 + 3 * index, doppler, STEP_CN0_DBHZ, error, 0.05,
                                       (5 + 7 * index) % 20))

    def plan(ch):
        return [(1, (SIGNAL, 0.0, offsets[ch], LOCK_BY, PULL_IN_HZ))]

    run.signal_hook = lambda run, ch, served: first_narrow(run, ch, served, plan)
    run.closed = (channels, dumps)
    run.checks = (0, FREQUENCY_TOLERANCE_HZ, -1, 0.0, 0.0, FALSE_LOCK_HZ)


# lock bound at 35 to 37 dB-Hz for starts within WEAK_START_HZ, and the time a lock is then held
WEAK_LOCK_BY = 1000
WEAK_START_HZ = 150.0
WEAK_HOLD_DUMPS = 2000


def scenario_weak(run):
    """Weak signals after a handover: lock by dump 1,000 and no declared lock lost for 2 s after it."""
    start_closed(run)
    run.hold_lock = 1
    channels = []
    for index, (ch, prn, cn0) in enumerate(((0, 2, 35.0), (2, 7, 35.0), (4, 13, 36.0), (6, 19, 36.0),
                                            (8, 24, 37.0), (10, 30, 37.0))):
        doppler = float(run.rng.uniform(-3000, 3000))
        error = float(run.rng.uniform(10.0, WEAK_START_HZ)) * (1 if index % 2 == 0 else -1)
        channels.append(closed_channel(run, ch, prn, doppler, cn0, error, float(run.rng.uniform(-0.1, 0.1)),
                                       (3 + 7 * index) % 20))
    run.closed = (channels, WEAK_LOCK_BY + WEAK_HOLD_DUMPS)
    run.checks = (WEAK_LOCK_BY, FREQUENCY_TOLERANCE_HZ, WEAK_LOCK_BY + 200, CN0_LOW_DB, CN0_HIGH_DB, FALSE_LOCK_HZ)


# The requirements allow pseudorange noise 20% above the thermal-noise formula. A code bias b that
# changes with the code phase against the sample grid adds to that noise, so its rms over a sample
# may reach sqrt(1.2^2 - 1) of the formula, and each offset is held to that. It is taken at 50 dB-Hz,
# the strongest signal in the specification's runs, where the bound is tightest.
BIAS_BOUND_CN0_DBHZ = 50.0
# two-sided -3 dB bandwidth of the front end
FRONT_END_HZ = 2.0e6
BIAS_CN0_DBHZ = 65.0
BIAS_DUMPS = 1200
# the first-order DLL settles in 0.25 s, so the mean starts after 0.4 s
BIAS_FROM = 400


def bias_limit_ns():
    return math.sqrt(NOISE_MARGIN ** 2 - 1.0) * dll_sigma_ns(BIAS_BOUND_CN0_DBHZ)


def bias_channel(run, ch, prn, doppler, cn0, offset):
    """A start on the truth at zero code Doppler, 16 samples a chip, every sample offset after a chip edge."""
    chip0 = float(run.rng.integers(0, 1023)) + (int(run.rng.integers(0, 16)) + offset) / 16.0
    carr = int(round((4.092e6 + doppler) / 16.368e6 * 2 ** 32))
    chip = int(np.floor(chip0)) % 1023
    frac = int((chip0 - np.floor(chip0)) * 2 ** 32)
    run.restart(ch, carr=carr, code=1 << 28)
    return dict(ch=ch, prn=prn, carr=carr, code=1 << 28, chip=chip, frac=frac,
                tx=int(run.rng.integers(0, 1 << 40)), data=int(run.rng.integers(1, 1 << 40)),
                signal=(chip0, 1.023e6, 0.0, float(run.rng.random()), 4.092e6 + doppler, 0.0, cn0))


def scenario_bias(run, bandwidth, offset):
    """One signal at zero code Doppler, through the front end or with sharp chip edges.

    The signal is alone, because signals that all sit still on the sample grid keep their
    cross-correlations and quantizer products still as well. It is strong so that the mean of the
    code error over 0.8 s resolves a small fraction of the bound.
    The code words carry no Doppler, so the DLL holds no lag, and the carrier Doppler keeps away
    from the carrier table's dead zone near zero.
    """
    start_closed(run)
    run.bandwidth = bandwidth
    run.bias_from = BIAS_FROM
    run.bias_limit_ns = bias_limit_ns() if bandwidth > 0 else 0.0
    doppler = float(run.rng.uniform(300.0, 3000.0)) * (1 if run.rng.random() < 0.5 else -1)
    channel = bias_channel(run, int(run.rng.integers(0, NCH)), int(run.rng.integers(1, 33)), doppler,
                           BIAS_CN0_DBHZ, offset)
    run.closed = ([channel], BIAS_DUMPS)
    run.checks = (0, 0.0, 0, 0.0, 0.0, FALSE_LOCK_HZ)


def bias_scenario(name):
    """bias_band_K or bias_sharp_K: offset (K + 0.5) / 8 of a sample, with or without the front end."""
    match = re.fullmatch(r"bias_(band|sharp)_([0-7])", name)
    if match is None:
        return None
    bandwidth = FRONT_END_HZ if match.group(1) == "band" else 0.0
    offset = (int(match.group(2)) + 0.5) / 8.0
    return lambda run: scenario_bias(run, bandwidth, offset)


SCENARIOS = dict(closed=scenario_closed, random=scenario_random, track=scenario_track, restart=scenario_restart,
                 recommended=scenario_recommended, gap=scenario_gap, handover=scenario_handover, handover_edge=scenario_handover_edge,
                 pullin=scenario_pullin, false_lock=scenario_false_lock, cn0=scenario_cn0, modes=scenario_modes,
                 blank=scenario_blank, alias_step=scenario_alias_step, weak=scenario_weak)
CLOSED = ("closed", "handover", "handover_edge", "pullin", "false_lock", "cn0", "blank", "alias_step", "weak")


def scenario_name(args):
    """Scenario named by --scenario, or by the test folder without its loop_ prefix and seed suffix."""
    name = args.scenario or os.path.basename(os.path.normpath(args.out))
    if name.startswith("loop_"):
        name = name[len("loop_"):]
    return name.split("_seed")[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--scenario")
    args = parser.parse_args()
    name = scenario_name(args)
    scenario = SCENARIOS.get(name) or bias_scenario(name)
    if scenario is None:
        sys.exit(f"unknown scenario {name}")
    run = Run(np.random.default_rng(args.seed))
    scenario(run)
    if name in CLOSED or name.startswith("bias_"):
        os.makedirs(args.out, exist_ok=True)
        channels, dumps = run.closed
        closed_loop(run, args.out, channels, dumps, int(run.rng.integers(1 << 20, 1 << 40)))
    run.write(args.out)


if __name__ == "__main__":
    main()
