#!/usr/bin/env python3
"""Stimulus and expected results for the acquisition testbench.

The scenario is the test name (the last part of --out without the acq_
prefix) unless --scenario is given. The sizes must match the file list of
the test, which sets them by defines.
"""
import argparse
import os
import sys

import numpy as np

from mwmodel import acq
from mwmodel import signal
from mwmodel.fixed import signed

M32 = acq.M32
M48 = acq.M48

# plan operations
OP_CFG, OP_SEND, OP_CADENCE, OP_START, OP_CAPTURE, OP_DWELL_END, OP_DONE = 1, 2, 3, 4, 5, 6, 7
OP_ABORT, OP_WAIT, OP_WAIT_DUMPS, OP_RESET, OP_IDLE_CHECK, OP_START_ABORT, OP_AT_DONE = (
    8, 9, 10, 11, 12, 13, 14)

OP_TOUCH = 15
OP_STEP = 16

# time steps: in the clock of the plan step, with the handover sample, or clocks after it
STEP_NOW, STEP_WITH_SAMPLE, STEP_AFTER_SAMPLE = 0, 1, 2

# the handover record comes this many clocks after the handover sample
HO_CLOCKS = 29

# OP_CAPTURE and OP_DWELL_END: wait for the engine, or go on at once with the stream running
WAIT, ON_TIME = 0, 1
# OP_DWELL_END on time: the outcome of the handover sample
HANDOVER_PASSES, HANDOVER_FAILS = 1, 2

# a strict stream keeps five clocks a sample across the plan steps; a step that waits for the
# engine starts a new timeline, and the sample after it has no known spacing
STRICT_CLOCKS = acq.CLOCKS_PER_SAMPLE
TIMELINE_GAP = 1 << 40

# commands in or before the clock of done_evt, and touches of the target channel
AT_START, AT_ABORT, TOUCH_START, TOUCH_ENABLE, TOUCH_CODE = 1, 2, 4, 8, 16

# expected records
REC_CAPTURE, REC_WORD, REC_DUMP, REC_MAX, REC_PEAK, REC_HANDOVER, REC_RESULT = 1, 2, 3, 4, 5, 6, 7

# result check mask
CHECK_MAIN, CHECK_DWELL, CHECK_REFUSED = 1, 2, 4

SIZES = dict(small=(2, 3, 1), bins=(2, 5, 1), wide=(16, 1, 1), medium=(2, 3, 2), full=(16, 21, 4))
SETTLE = 600


def doppler_hz(word):
    return signed(word, 32) * signal.SAMPLE_RATE / 2 ** 32


class Bench:
    def __init__(self, sizes, rng, tick0=None):
        self.sizes = sizes
        self.rng = rng
        self.tick0 = int(rng.integers(1 << 20, 1 << 47)) if tick0 is None else tick0 & M48
        self.stream = []
        self.n = 0
        self.plan = []
        self.aids = []
        self.records = []
        self.captures = 0
        self.search_id = 0
        self.code_ram = [int(v) for v in rng.integers(0, 1 << 32, 384, dtype=np.uint64)]
        self.chips = {}
        self.background = []
        self.cadence = 5
        self.aid_words = (0, 0)
        self.outcomes = []
        self.shift = 0
        self.timeline = acq.Stream()
        self.strict = False
        self.steps_since_sample = 0
        self.waited = True

    def nonzero(self):
        return int(self.rng.integers(1, 1 << 32, dtype=np.uint64))

    # code of a channel, random chips; bit 31 of word 31 is set, as no chip uses it
    def load_code(self, ch):
        chips = signal.random_code(self.rng)
        words = signal.code_words(chips)
        words[31] |= 1 << 31
        for w in range(32):
            self.code_ram[32 * ch + w] = words[w]
        self.chips[ch] = chips
        return chips

    def code_of(self, ch):
        return self.code_ram[32 * ch: 32 * ch + 32]

    def tick_of(self, n):
        return (self.tick0 + acq.TICKS_PER_SAMPLE * n + self.shift) & M48

    def op(self, code, *args):
        args = list(args) + [0] * (8 - len(args))
        self.plan.append([code] + [int(a) for a in args])
        if code == OP_SEND:
            return
        one_clock = code in (OP_CFG, OP_CADENCE, OP_START, OP_TOUCH, OP_ABORT, OP_START_ABORT) or \
            (code in (OP_CAPTURE, OP_DWELL_END) and args[0] == ON_TIME) or \
            (code == OP_STEP and args[0] in (STEP_NOW, STEP_WITH_SAMPLE))
        if one_clock:
            self.steps_since_sample += 1
        else:
            self.waited = True

    def set_cadence(self, clocks, strict=False):
        """clocks 0 is a random spacing of one to four clocks."""
        self.cadence = clocks
        self.strict = strict
        if strict and clocks != STRICT_CLOCKS:
            raise ValueError("a strict stream runs at five clocks a sample")
        self.op(OP_CADENCE, clocks, int(strict))

    def place(self, count, spacing):
        """Clock and spacing of count samples sent in one plan step, the first spacing clocks
        after the sample before (0 for the cadence)."""
        for k in range(count):
            gap = spacing if (k == 0 and spacing) else self.cadence
            previous = self.timeline.clocks[-1] if self.timeline.clocks else None
            if not self.strict:
                # the testbench sends the first sample of a step at once
                if k == 0:
                    self.timeline.add(None, None)
                else:
                    self.timeline.add(None, self.cadence or acq.OFF_CADENCE)
            elif self.waited or previous is None:
                anchor = (previous or 0) + TIMELINE_GAP
                self.timeline.add(anchor, None)
            else:
                if k == 0 and self.steps_since_sample > gap - 1:
                    raise ValueError(f"{self.steps_since_sample} plan steps between samples "
                                     f"{gap} clocks apart")
                self.timeline.add(previous + gap, gap)
            self.waited = False
            self.steps_since_sample = 0

    def clock_of(self, n):
        return self.timeline.clock(n)

    def set_cfg(self, cfg):
        self.op(OP_CFG, cfg.ch, cfg.scale, cfg.attempts, cfg.handover, cfg.if_word, cfg.dopp & M32,
                cfg.ratio, cfg.dwell)

    def garbage_cfg(self):
        cfg = acq.Config(ch=int(self.rng.integers(0, 16)), scale=int(self.rng.integers(0, 8)),
                         attempts=int(self.rng.integers(0, 8)), handover=int(self.rng.integers(0, 2)),
                         if_word=self.nonzero(), dopp=self.nonzero(),
                         ratio=int(self.rng.integers(0, 1 << 16)), dwell=int(self.rng.integers(0, 1 << 16)))
        self.set_cfg(cfg)

    # aid words loaded in the clock of sample n (with=1, the sample still uses the old words) or
    # in a clock of their own before it
    def aid(self, with_sample=0, index=None):
        index = self.n if index is None else index
        words = (self.nonzero(), self.nonzero())
        self.aids.append((index, with_sample, words[0], words[1]))
        return words

    def aid_at(self, n):
        words = self.aid_words
        for index, with_sample, carr, code in sorted(self.aids, key=lambda a: (a[0], a[1])):
            if index < n or (index == n and not with_sample):
                words = (carr, code)
        return words

    def take(self, count, signals=(), spacing=0):
        """count samples of noise and the given trajectories, or of signals(count) for a callable,
        sent as a plan step, the first one spacing clocks after the sample before (0 for the
        cadence)."""
        if callable(signals):
            samples = signals(count)
        else:
            samples = signal.synthesize(list(self.background) + list(signals), self.n, count, self.rng)
        return self.take_samples(samples, spacing), self.n - count

    def take_samples(self, samples, spacing=0):
        if spacing and not self.strict:
            raise ValueError("a spacing of its own needs a strict stream")
        samples = np.asarray(samples, dtype=np.uint8)
        if len(samples) == 0:
            return samples
        self.stream.append(samples)
        self.n += len(samples)
        self.op(OP_SEND, len(samples), spacing, int(self.strict and not self.waited))
        self.place(len(samples), spacing)
        return samples

    def send(self, count, signals=(), slips=None, hooks=None):
        """count samples with the spacings in slips and the plan steps of hooks, both keyed by
        the offset of the sample they come before."""
        slips = slips or {}
        hooks = hooks or {}
        marks = sorted({k for k in list(slips) + list(hooks) if 0 <= k < count} | {0, count})
        parts = []
        for begin, end in zip(marks[:-1], marks[1:]):
            if begin in hooks:
                hooks[begin]()
            samples, _ = self.take(end - begin, signals, slips.get(begin, 0))
            parts.append(samples)
        return np.concatenate(parts) if parts else np.zeros(0, dtype=np.uint8)

    def count_until(self, clock, slips=None):
        """Samples of a strict stream whose clocks are at or before clock, with the spacings in
        slips."""
        slips = slips or {}
        at = self.timeline.clocks[-1]
        count = 0
        while at + slips.get(count, STRICT_CLOCKS) <= clock:
            at += slips.get(count, STRICT_CLOCKS)
            count += 1
        return count

    def trajectory(self, ch, half_chip, doppler_word, at_sample, cn0, offset=1.0 / 32):
        """A signal whose code phase is half_chip / 2 chips at sample at_sample."""
        traj = signal.Trajectory(1, 0.0, doppler=doppler_hz(doppler_word), cn0_dbhz=cn0)
        traj.code = self.chips[ch]
        rate = (signal.CHIP_RATE + traj.code_doppler) / signal.SAMPLE_RATE
        traj.chip0 = half_chip / 2.0 + offset - rate * at_sample
        traj.carrier_phase0 = float(self.rng.uniform(0, 1))
        return traj

    def new_search(self, cfg):
        self.search_id += 1
        search = acq.Search(self.sizes, cfg, self.code_of(cfg.ch))
        search.id = self.search_id
        search.refused = 0
        search.check = CHECK_MAIN | CHECK_DWELL | CHECK_REFUSED
        search.aborted = 0
        search.capture_ids = []
        return search

    def start(self, cfg, garbage=True):
        self.set_cfg(cfg)
        search = self.new_search(cfg)
        self.op(OP_START, 1, search.id)
        if garbage:
            self.garbage_cfg()
        return search

    def refused_start(self, search=None):
        self.op(OP_START, 0, 0)
        if search is not None:
            search.refused = 1

    def capture(self, search, kind, signals, before=None, decide=True, slips=None, hooks=None,
                gap_signals=()):
        """A capture and its decision. In a strict stream the samples go on after the capture,
        with gap_signals, up to the clock of the capture request that follows a peak decision, or
        up to the dwell decision, unless decide is False. slips and hooks are keyed by the offset
        from the first sample of the capture."""
        slips = slips or {}
        hooks = hooks or {}
        length = 8 * self.sizes.samples
        if self.strict and kind == "dwell":
            self.capture_ahead()
        else:
            self.op(OP_CAPTURE, WAIT)
        if before is not None:
            before()
        start = self.n
        aids = self.aid_at(start)
        tick = self.tick_of(start)
        codes = self.send(length, signals, slips, hooks)
        if self.strict and decide:
            if kind == "main":
                end = self.clock_of(self.n - 1) + acq.peak_decision_clocks(self.sizes) + 1
            else:
                end = self.clock_of(self.n - 1) + acq.dwell_decision_clocks(self.sizes)
            later_slips = {k - length: v for k, v in slips.items() if k >= length}
            later_hooks = {k - length: v for k, v in hooks.items() if k >= length}
            count = self.count_until(end, later_slips)
            if any(k >= count for k in list(later_slips) + list(later_hooks)):
                raise ValueError(f"{kind}: a slip or a step past the {count} samples before the decision")
            self.send(count, gap_signals, later_slips, later_hooks)
        elif any(k >= length for k in list(slips) + list(hooks)):
            raise ValueError(f"{kind}: a slip or a step past the capture")
        if kind == "main":
            outcome = search.main(start, codes, tick, aids, self.timeline)
        else:
            outcome = search.dwell(start, codes, tick, aids, self.timeline)
        search.capture_ids.append((self.captures, search.captures[-1], kind == "dwell"))
        self.captures += 1
        return outcome

    def capture_ahead(self):
        """The capture step of a dwell in a strict stream, placed before the last sample that
        precedes the capture, so the first sample of the capture may follow that one by a single
        clock."""
        last = self.plan.pop()
        if last[0] != OP_SEND:
            raise ValueError("a dwell capture follows the samples up to its request")
        count, spacing, known = last[1:4]
        if count > 1:
            self.plan.append([OP_SEND, count - 1, spacing, known, 0, 0, 0, 0, 0])
            spacing, known = 0, 1
        self.plan.append([OP_CAPTURE, ON_TIME, 1, 0, 0, 0, 0, 0, 0])
        self.plan.append([OP_SEND, 1, spacing, known, 0, 0, 0, 0, 0])
        if count == 1 and self.timeline.spacings[-1] not in (None, acq.OFF_CADENCE) and \
                self.timeline.spacings[-1] < 2:
            raise ValueError("no clock for the capture step before the last sample")

    def run(self, search, signals, gap=600, dwell_gap=300, after=400, aid_plan=None, at_done=None,
            steps=(), slips=None, hooks=None):
        """Plan a search to its end. signals(kind, attempt) gives the trajectories of a capture.
        steps: time steps (k, ticks) k clocks after the handover sample, before it for k < 0.
        slips(kind, attempt) and hooks(kind, attempt) give the spacings and the plan steps of a
        capture and the samples after it, keyed by the offset from its first sample; for kind
        "handover" the spacing of the handover sample is keyed 0. gap and dwell_gap are the
        samples after a capture in a stream that is not strict."""
        outcomes = []

        def slip(kind, attempt):
            return slips(kind, attempt) if slips else None

        def hook(kind, attempt):
            return hooks(kind, attempt) if hooks else None

        while not search.done:
            attempt = search.attempts
            if search.next == "main":
                before = aid_plan("main", attempt) if aid_plan else None
                outcomes.append(("peak", self.capture(search, "main", signals("main", attempt), before,
                                                      slips=slip("main", attempt),
                                                      hooks=hook("main", attempt),
                                                      gap_signals=signals("gap", attempt))))
                if not self.strict:
                    self.take(gap, signals("gap", attempt))
            elif search.next == "dwell":
                before = aid_plan("dwell", attempt) if aid_plan else None
                outcomes.append(("dwell", self.capture(search, "dwell", signals("dwell", attempt - 1),
                                                       before, slips=slip("dwell", attempt - 1),
                                                       hooks=hook("dwell", attempt - 1),
                                                       gap_signals=signals("gap", attempt - 1))))
                if not self.strict:
                    self.take(dwell_gap, signals("gap", attempt - 1))
            else:
                attempt -= 1
                dwell_end = len(self.plan)
                self.op(OP_DWELL_END, ON_TIME if self.strict else WAIT)
                for k, ticks in steps:
                    if k < 0:
                        self.op(OP_STEP, STEP_NOW, ticks & M32)
                        self.shift += ticks
                    elif k == 0:
                        self.op(OP_STEP, STEP_WITH_SAMPLE, ticks & M32)
                index = self.n
                tick = self.tick_of(index)
                window = sum(ticks for k, ticks in steps if 0 <= k < HO_CLOCKS)
                spacing = (slip("handover", attempt) or {}).get(0, 0)
                if spacing and self.strict and self.timeline.clocks[-1] + spacing <= search.decision:
                    raise ValueError("the handover sample must come after the dwell decision")
                self.take(1, signals("gap", attempt), spacing)
                record = search.handover(index, tick, window, self.timeline)
                outcomes.append(("handover", record is not None))
                if self.strict:
                    self.plan[dwell_end][2:4] = [HANDOVER_FAILS if record is None else HANDOVER_PASSES,
                                                 search.attempts + int(record is None and not search.done)]
                later = sorted((k, ticks) for k, ticks in steps if k > 0)
                self.shift += sum(ticks for k, ticks in steps if k >= 0)
                if record is None:
                    continue
                if later:
                    # no sample between the handover sample and the last step
                    for k, ticks in later:
                        self.op(OP_STEP, STEP_AFTER_SAMPLE, ticks & M32, k)
                    self.take(after, signals("gap", attempt))
                elif at_done is None:
                    self.take(after, signals("gap", attempt))
                else:
                    # a command in the clock of done_evt; after a start no sample may follow
                    self.op(OP_AT_DONE, *at_done)
                    if not at_done[0] & AT_START:
                        self.take(after, signals("gap", attempt))
        self.op(OP_DONE, search.id)
        self.finish(search)
        self.outcomes.append(outcomes)
        return outcomes

    def finish(self, search, result=True):
        """Expected records of a search."""
        sid = search.id
        for index, capture, dwell in search.capture_ids:
            count = search.dwell_centre["count"] if dwell else 0
            self.records.append([REC_CAPTURE, index, sid, capture["tick"], capture["carr_aid"],
                                 capture["code_aid"], count, int(dwell), capture["attempt"]])
            for address, word in enumerate(capture["words"]):
                self.records.append([REC_WORD, index, address, word])
        for item in search.passes:
            for dump in item.dumps():
                self.records.append([REC_DUMP, sid, dump["k0"], dump["tag"], dump["first"], dump["last"],
                                     dump["main"], dump["ms_first"], dump["ms_last"]])
                for a, b in zip(dump["a"], dump["b"]):
                    self.records.append([a & 0x3FFFF, b & 0x3FFFF])
        for entry in search.maxima:
            self.records.append([REC_MAX, sid, entry["tap"], entry["phase"], entry["value"], entry["tag"],
                                 entry["main"], entry["end"]])
        for peak in search.peaks:
            self.records.append([REC_PEAK, sid, peak["value"], peak["phase"], peak["bin"], peak["second"],
                                 peak["noise"]])
        for record in search.handovers:
            self.records.append([REC_HANDOVER, sid, record["ch"], record["carr"], record["code"],
                                 record["chip"], record["frac"], record["tx_tick"], record["tick"],
                                 record["dropped"]])
        if not result:
            return
        result = search.result
        status = search.status()
        self.records.append([REC_RESULT, sid, search.check, result["peak"], result["second"],
                             result["peak_phase"], result["peak_bin"], result["noise"],
                             result["dwell_peak"], result["dwell_phase"], result["dwell_bin"] & 0x3F,
                             result["capt_tick"], status["detected"], status["handover"], search.aborted,
                             search.refused, status["attempts"], status["ho_drop"], status["ho_failed"]])

    def write(self, directory):
        os.makedirs(directory, exist_ok=True)
        samples = np.concatenate(self.stream) if self.stream else np.zeros(0, dtype=np.uint8)
        with open(os.path.join(directory, "samples.hex"), "w") as handle:
            handle.write(f"{len(samples)} {self.tick0:x}\n")
            handle.write("\n".join(f"{int(v):x}" for v in samples))
            handle.write("\n")
        with open(os.path.join(directory, "sizes.txt"), "w") as handle:
            handle.write(f"{self.sizes.groups} {self.sizes.bins} {self.sizes.ms}\n")
        with open(os.path.join(directory, "code.hex"), "w") as handle:
            handle.write("\n".join(f"{w:08x}" for w in self.code_ram) + "\n")
        with open(os.path.join(directory, "aids.txt"), "w") as handle:
            for index, with_sample, carr, code in sorted(self.aids, key=lambda a: (a[0], a[1])):
                handle.write(f"{index} {with_sample} {carr:x} {code:x}\n")
        with open(os.path.join(directory, "plan.txt"), "w") as handle:
            for step in self.plan:
                handle.write(" ".join(f"{v & ((1 << 64) - 1):x}" for v in step) + "\n")
        with open(os.path.join(directory, "expected.txt"), "w") as handle:
            for record in self.records:
                handle.write(" ".join(f"{v & ((1 << 64) - 1):x}" for v in record) + "\n")


def default_cfg(bench, ch=None, **fields):
    cfg = acq.Config(ch=int(bench.rng.integers(0, 12)) if ch is None else ch)
    for name, value in fields.items():
        setattr(cfg, name, value)
    if cfg.ch not in bench.chips:
        bench.load_code(cfg.ch)
    return cfg


def bin_word(cfg, b, sizes):
    return acq.bin_doppler(cfg.dopp, b, sizes.bins)


def nominal(bench):
    bench.set_cadence(STRICT_CLOCKS, strict=True)


def prologue(bench):
    bench.op(OP_RESET, 4, 0)
    bench.op(OP_WAIT, 3)
    bench.aid()
    bench.take(20)


def planted(bench, cfg, half_chip, b, cn0=47.0, dwell=True, second=()):
    """Signals of a satellite at half-chip phase half_chip at the next sample and bin b. A later
    attempt finds the satellite at the same phase at the first sample of its main capture, so
    the phase stays inside a small search however long the attempts take."""
    word = bin_word(cfg, b, bench.sizes)

    def place():
        found = [bench.trajectory(cfg.ch, half_chip, word, bench.n, cn0)]
        for phase, level in second:
            found.append(bench.trajectory(cfg.ch, phase, word, bench.n, level))
        return found
    attempts = {0: place()}

    def signals(kind, attempt):
        if attempt not in attempts:
            attempts[attempt] = place()
        if kind == "dwell" and not (dwell(attempt) if callable(dwell) else dwell):
            return []
        return attempts[attempt]
    return signals


def expect(outcomes, wanted, name):
    """The decisions of a search; a handover sample that passes is listed only where wanted
    lists the handover samples."""
    got = [(kind, bool(value)) for kind, value in outcomes]
    if not any(kind == "handover" for kind, _ in wanted):
        got = [item for item in got if item != ("handover", True)]
    if got != wanted:
        sys.exit(f"{name}: the model gives {got}, the scenario needs {wanted}")


# scenarios

def scenario_basic(bench):
    prologue(bench)
    sizes = bench.sizes
    for _ in range(2):
        nominal(bench)
        cfg = default_cfg(bench)
        cfg.dopp = int(bench.rng.integers(-20, 21)) * 13000
        b = int(bench.rng.integers(0, sizes.bins))
        phase = int(bench.rng.integers(0, sizes.phases))
        signals = planted(bench, cfg, phase, b)
        search = bench.start(cfg)
        bench.aid()
        outcomes = bench.run(search, signals)
        expect(outcomes, [("peak", True), ("dwell", True)], "basic")
        bench.take(50)


def scenario_cells_signal(bench):
    prologue(bench)
    nominal(bench)
    cfg = default_cfg(bench, handover=0)
    cfg.dopp = int(bench.rng.integers(-1000, 1000)) * 97
    cfg.scale = 2
    cfg.if_word = 0x40000000 + int(bench.rng.integers(-5000, 5000))
    signals = planted(bench, cfg, int(bench.rng.integers(0, bench.sizes.phases)),
                      int(bench.rng.integers(0, bench.sizes.bins)), cn0=44.0)
    search = bench.start(cfg)
    outcomes = bench.run(search, signals)
    expect(outcomes, [("peak", True), ("dwell", True)], "cells_signal")


def scenario_cells_noise(bench):
    prologue(bench)
    nominal(bench)
    cfg = default_cfg(bench, attempts=2, ratio=0x0180, scale=4)
    cfg.if_word = bench.nonzero()
    search = bench.start(cfg)
    outcomes = bench.run(search, lambda kind, attempt: [])
    expect(outcomes, [("peak", False), ("peak", False)], "cells_noise")


def scenario_fail_peak(bench):
    """cfg_attempts 0 acts as 1: one main search, a peak test that fails, no detection."""
    prologue(bench)
    nominal(bench)
    cfg = default_cfg(bench, attempts=0, ratio=0xFFFF, scale=0)
    signals = planted(bench, cfg, 40, 1, cn0=40.0)
    search = bench.start(cfg)
    outcomes = bench.run(search, signals)
    expect(outcomes, [("peak", False)], "fail_peak")


def scenario_fail_all(bench):
    """Every dwell fails: the signal is in the main captures only."""
    prologue(bench)
    nominal(bench)
    cfg = default_cfg(bench, attempts=3, dwell=0x0600, ratio=0x0100)
    signals = planted(bench, cfg, int(bench.rng.integers(0, bench.sizes.phases)),
                      int(bench.rng.integers(0, bench.sizes.bins)), cn0=50.0, dwell=False)
    search = bench.start(cfg)
    outcomes = bench.run(search, signals)
    expect(outcomes, [("peak", True), ("dwell", False)] * 3, "fail_all")


def scenario_retry(bench):
    """The first dwell capture has no signal and fails; the second attempt passes."""
    prologue(bench)
    nominal(bench)
    cfg = default_cfg(bench, attempts=3, dwell=0x0600, ratio=0x0100)
    signals = planted(bench, cfg, int(bench.rng.integers(0, bench.sizes.phases)),
                      int(bench.rng.integers(0, bench.sizes.bins)), cn0=50.0,
                      dwell=lambda attempt: attempt >= 1)
    search = bench.start(cfg)
    outcomes = bench.run(search, signals)
    expect(outcomes, [("peak", True), ("dwell", False), ("peak", True), ("dwell", True)], "retry")


def scenario_fail_mixed(bench):
    """A dwell that fails, then a main search that fails its peak test: the dwell results of the
    first attempt are cleared by the second."""
    prologue(bench)
    nominal(bench)
    cfg = default_cfg(bench, attempts=2, dwell=0x0600, ratio=0x0180)
    planted_signals = planted(bench, cfg, int(bench.rng.integers(0, bench.sizes.phases)),
                              int(bench.rng.integers(0, bench.sizes.bins)), cn0=50.0, dwell=False)

    def signals(kind, attempt):
        return planted_signals(kind, attempt) if attempt == 0 else []
    search = bench.start(cfg)
    outcomes = bench.run(search, signals)
    expect(outcomes, [("peak", True), ("dwell", False), ("peak", False)], "fail_mixed")
    if search.result["dwell_peak"] != 0:
        sys.exit("fail_mixed: dwell results not cleared")


def scenario_edge_bins(bench):
    """Peaks in bin 0 and in bin BINS - 1, so the dwells use bins -1 and BINS."""
    prologue(bench)
    nominal(bench)
    for b in (0, bench.sizes.bins - 1):
        cfg = default_cfg(bench, dopp=int(bench.rng.integers(-3000, 3000)) * 100)
        signals = planted(bench, cfg, int(bench.rng.integers(0, bench.sizes.phases)), b, cn0=50.0)
        search = bench.start(cfg)
        bench.aid()
        outcomes = bench.run(search, signals)
        expect(outcomes, [("peak", True), ("dwell", True)], "edge_bins")
        if search.result["peak_bin"] != b or search.result["dwell_bin"] not in (b - 1, b, b + 1):
            sys.exit(f"edge_bins: peak in bin {search.result['peak_bin']}, wanted {b}")
        if not any(p.doppler == acq.bin_doppler(cfg.dopp, b - 1 if b == 0 else b + 1, bench.sizes.bins)
                   for p in search.passes if not p.main):
            sys.exit("edge_bins: the dwell does not reach past the outer bin")
        bench.take(30)


def wrap_scenario(bench, primary, secondary, neighbour, handover=0):
    """A main peak next to the wrap of the search, with its second peak across the wrap."""
    prologue(bench)
    nominal(bench)
    cfg = default_cfg(bench, ratio=0x0100, handover=handover)
    k = bench.sizes.phases
    signals = planted(bench, cfg, primary, 0, cn0=53.0, second=[(secondary, 50.0)])
    search = bench.start(cfg)
    outcomes = bench.run(search, signals)
    expect(outcomes, [("peak", True), ("dwell", True)], "wrap")
    peak = search.peaks[0]
    values = [e["value"] for e in search.maxima if e["main"] and e["phase"] < k]
    if peak["phase"] != primary:
        sys.exit(f"wrap: peak at {peak['phase']}, wanted {primary}")
    # the second peak is the neighbour across the wrap, and the excluded phase is larger
    if peak["second"] != values[neighbour]:
        sys.exit(f"wrap: second peak {peak['second']} is not phase {neighbour} ({values[neighbour]})")
    if values[secondary % k] <= values[neighbour]:
        sys.exit("wrap: the excluded phase is not larger than the second peak")
    return search


def main_phase_for(bench, cfg, wanted):
    """The main peak phase whose propagation to the dwell capture satisfies wanted(ph, doppler),
    at the nominal cadence, the satellite in bin 0."""
    count = acq.nominal_offsets(bench.sizes)[0]
    doppler = acq.bin_doppler(cfg.dopp, 0, bench.sizes.bins)
    for phase in range(bench.sizes.phases):
        if wanted(acq.propagate(phase, count, doppler), doppler):
            return phase
    sys.exit("wrap: no main phase gives the wanted dwell")


def dwell_wrap(bench, centre, handover=0, wanted=None):
    """A search whose dwell centre is the given half-chip. Samples come five clocks apart from
    the main capture to the handover sample, so the dwell centre cannot be the main peak phase:
    the main peak is placed where the propagation ends on the centre."""
    cfg = default_cfg(bench, ratio=0x0100, handover=handover)
    phase = main_phase_for(bench, cfg, wanted or (lambda ph, doppler: acq.nearest_half(ph) == centre))
    search = bench.start(cfg)
    expect(bench.run(search, planted(bench, cfg, phase, 0, cn0=53.0)), [("peak", True), ("dwell", True)],
           "wrap")
    if search.peaks[0]["phase"] != phase or (centre is not None and search.dwell_centre["centre"] != centre):
        sys.exit(f"wrap: peak {search.peaks[0]['phase']} and dwell centre {search.dwell_centre['centre']}, "
                 f"wanted {phase} and {centre}")
    return search


def scenario_wrap_low(bench):
    # peak at 1; phase K-1 at distance 2 is excluded, K-2 at distance 3 is the second peak; a
    # dwell centred on 1 has the phase k0 + 64 = 2047, reported as 1
    k = bench.sizes.phases
    wrap_scenario(bench, 1, k - 1, k - 2)
    search = dwell_wrap(bench, 1)
    if search.dwell_centre["k0"] + 64 < acq.HALF_CHIPS or search.result["dwell_phase"] != 1:
        sys.exit("wrap_low: the dwell phase does not wrap")


def scenario_wrap_high(bench):
    # peak at K-1, a propagation from half-chip 2,045; phase 1 at distance 2 is excluded, phase 2
    # at distance 3 is the second peak. Then a propagation that ends on chip 1,022, and a
    # handover whose propagation passes 1,023 chips to start near chip 1
    k = bench.sizes.phases
    wrap_scenario(bench, k - 1, 1, 2)
    dwell_wrap(bench, 2045)
    count = acq.nominal_offsets(bench.sizes)[1] + acq.HO_LEAD

    def wraps(ph, doppler):
        start = acq.propagate(acq.nearest_half(ph), count, doppler)
        return (start >> 32) >= acq.CHIPS and (start >> 32) % acq.CHIPS < 3
    search = dwell_wrap(bench, None, handover=1, wanted=wraps)
    record = search.handovers[0]
    if (record["ph"] >> 32) < acq.CHIPS or record["chip"] > 3:
        sys.exit(f"wrap_high: chip {record['chip']} of {record['ph'] >> 32} does not wrap")


def scenario_wrap_zero(bench):
    # peak at 0, a propagation from half-chip 0; phase K-2 at distance 2 is excluded, K-3 at
    # distance 3 is the second peak. A dwell centred on 0 has the phase k0 + 64 = 2046, reported
    # as 0, and the handover propagates from it
    k = bench.sizes.phases
    wrap_scenario(bench, 0, k - 2, k - 3, handover=1)
    search = dwell_wrap(bench, 0, handover=1)
    if search.dwell_centre["k0"] + 64 != acq.HALF_CHIPS or search.result["dwell_phase"] != 0:
        sys.exit("wrap_zero: the dwell phase does not wrap to 0")
    if len(search.handovers) != 1:
        sys.exit("wrap_zero: no handover")


def designed(bench, ch, phases, base, count):
    """Samples whose captured values are exactly the sum of replicas at the given half-chip
    phases (at IF word 0 and shift 6, eight +1 give 1, eight +3 give 2, +1 -1 pairs give 0)."""
    rep = acq.replica(bench.chips[ch])
    index = np.arange(bench.n, bench.n + count)
    group = (index - base) // 8
    value = sum(rep[(h + group) % acq.HALF_CHIPS] for h in phases)
    codes = np.select([value == 2, value == 1, value == -1, value == -2],
                      [0b01, 0b00, 0b10, 0b11], (index & 1) << 1)
    return codes.astype(np.uint8)


def ratio_scenario(bench, offset):
    """Two equal peaks, so P * 256 == cfg_ratio * Q at cfg_ratio 0x0100 (offset 0); one LSB
    above it (offset 1) the test fails."""
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes
    cfg = default_cfg(bench, attempts=1, ratio=0x0100 + offset, if_word=0, scale=6, dopp=0, handover=0)
    phases = (int(bench.rng.integers(3, sizes.phases // 2)), int(bench.rng.integers(sizes.phases // 2 + 3,
                                                                                       sizes.phases)))
    search = bench.start(cfg)
    base = bench.n

    def source(count):
        return designed(bench, cfg.ch, phases, base, count)
    outcomes = bench.run(search, lambda kind, attempt: source, after=296)
    peak = search.peaks[0]
    if peak["value"] != peak["second"] or peak["phase"] != phases[0]:
        sys.exit(f"ratio: peaks {peak} are not equal at {phases}")
    expect(outcomes, [("peak", True), ("dwell", True)] if offset == 0 else [("peak", False)], "ratio")


def scenario_ratio_equal(bench):
    ratio_scenario(bench, 0)


def scenario_ratio_over(bench):
    ratio_scenario(bench, 1)


def scenario_handover(bench):
    """Nonzero aids that change around and inside the captures, latched at the first sample; the
    start tick wraps at the handover. At the nominal cadence the handover phase is the main peak's
    phase plus a fixed amount, which from a search of 128 chips does not reach the code wrap, so
    the code wrap at the handover is left to acq_wrap_high."""
    sizes = bench.sizes
    prologue(bench)
    nominal(bench)
    cfg = default_cfg(bench, ch=11, handover=1, ratio=0x0100)
    cfg.dopp = -1050000 & M32
    word = bin_word(cfg, 2, sizes)
    main_start = bench.n
    dwell_offset, handover_offset = acq.nominal_offsets(sizes)
    dwell_start = main_start + dwell_offset
    handover = dwell_start + handover_offset
    traj = bench.trajectory(cfg.ch, 2 * 60.0, word, main_start, 50.0)
    # the start tick passes 2^48 between the handover sample and the start
    bench.tick0 = (-(acq.TICKS_PER_SAMPLE * handover) - 5100) & M48

    def aids(kind, attempt):
        def before():
            if kind == "main":
                bench.aid(with_sample=0)
                bench.aid(with_sample=1)
            else:
                # new words in the clock of the first sample: the sample keeps the old ones
                bench.aid(with_sample=1)
                bench.aid(with_sample=0, index=bench.n + 5)
                bench.aid(with_sample=1, index=bench.n + 9000)
        return before

    search = bench.start(cfg)
    expect(bench.run(search, lambda kind, attempt: [traj], aid_plan=aids), [("peak", True), ("dwell", True)],
           "handover")
    record = search.handovers[0]
    dwell_capture = search.captures[1]
    if dwell_capture["start"] != dwell_start or search.handovers[0]["count"] != handover_offset + acq.HO_LEAD:
        sys.exit("handover: the captures are not where the timing puts them")
    if record["tick"] > bench.tick_of(handover):
        sys.exit("handover: the start tick does not wrap")
    if dwell_capture["carr_aid"] == bench.aid_at(dwell_start + 1)[0]:
        sys.exit("handover: the dwell aid is not the one before the first sample")
    print(f"handover: chip {record['chip']} frac {record['frac']:#010x} "
          f"M {search.dwell_centre['count']} start tick {record['tick']:#x} tx {record['tx_tick']:#x}")


def scenario_abort_capture(bench):
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes
    cfg = default_cfg(bench)
    search = bench.start(cfg)
    bench.op(OP_CAPTURE)
    start = bench.n
    codes, _ = bench.take(8 * 40 + 3)
    # abort in mid-capture; the rest of the stream reaches an idle engine
    bench.op(OP_ABORT)
    rest, _ = bench.take(8 * sizes.samples)
    smp = acq.front_end(np.concatenate([codes, rest])[:8 * sizes.samples], cfg.if_word, cfg.scale)
    capture = dict(start=start, tick=bench.tick_of(start), carr_aid=bench.aid_at(start)[0],
                   code_aid=bench.aid_at(start)[1], words=acq.capture_words(*smp), attempt=1)
    search.captures.append(capture)
    search.capture_ids.append((bench.captures, capture, False))
    bench.captures += 1
    search.result["capt_tick"] = capture["tick"]
    search.attempts = 1
    search.aborted = 1
    bench.op(OP_DONE, search.id)
    bench.finish(search)
    # an abort while idle does nothing
    bench.op(OP_ABORT)
    bench.op(OP_IDLE_CHECK, 300)
    # the engine works after the abort
    cfg = default_cfg(bench)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 1, cn0=50.0)
    search = bench.start(cfg)
    expect(bench.run(search, signals), [("peak", True), ("dwell", True)], "abort_capture")


def scenario_abort_search(bench):
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes
    # abort after the second dump of the main search
    cfg = default_cfg(bench)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 1, cn0=50.0)
    search = bench.start(cfg)
    bench.capture(search, "main", signals("main", 0), decide=False)
    bench.take(200)
    bench.op(OP_WAIT_DUMPS, 2)
    bench.op(OP_ABORT)
    search.result.update(peak=0, second=0, peak_phase=0, peak_bin=0, noise=0)
    search.peaks = []
    search.aborted = 1
    search.detected = 0
    bench.op(OP_DONE, search.id)
    bench.take(100)
    bench.finish(search)
    # abort in the dwell, with a start in the same clock: an abort, and the start is not taken
    cfg = default_cfg(bench)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 2, cn0=50.0)
    search = bench.start(cfg)
    bench.capture(search, "main", signals("main", 0), gap_signals=signals("gap", 0))
    bench.capture(search, "dwell", signals("dwell", 0), decide=False)
    bench.op(OP_WAIT_DUMPS, sizes.groups * sizes.bins * sizes.ms + 1)
    bench.op(OP_START_ABORT)
    search.result.update(dwell_peak=0, dwell_phase=0, dwell_bin=0)
    search.aborted = 1
    search.detected = 0
    bench.op(OP_DONE, search.id)
    bench.take(100)
    bench.finish(search)
    bench.op(OP_IDLE_CHECK, 200)
    # abort after a passing dwell, before the handover sample: no handover follows
    cfg = default_cfg(bench)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 1, cn0=50.0)
    search = bench.start(cfg)
    bench.capture(search, "main", signals("main", 0), gap_signals=signals("gap", 0))
    if not bench.capture(search, "dwell", signals("dwell", 0), gap_signals=signals("gap", 0)):
        sys.exit("abort_search: the dwell fails")
    # no sample after the dwell decision, so the abort comes before the handover sample
    bench.op(OP_DWELL_END, WAIT)
    bench.op(OP_ABORT)
    bench.op(OP_DONE, search.id)
    bench.take(300)
    search.aborted = 1
    bench.finish(search)
    bench.op(OP_IDLE_CHECK, 200)
    cfg = default_cfg(bench)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 0, cn0=50.0)
    search = bench.start(cfg)
    expect(bench.run(search, signals), [("peak", True), ("dwell", True)], "abort_search")


def scenario_abort_load(bench):
    """An abort while a code read is in flight, and a start in the done_evt clock for another
    channel: the discarded reply is never taken as code."""
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes
    cfg = default_cfg(bench, ch=3)
    search = bench.start(cfg, garbage=False)
    bench.op(OP_CAPTURE)
    capture = dict(start=bench.n, tick=0, carr_aid=0, code_aid=0, words=[], attempt=1)
    search.captures.append(capture)
    search.capture_ids.append((bench.captures, capture, False))
    bench.captures += 1
    search.attempts = 1
    search.aborted = 1
    following_cfg = default_cfg(bench, ch=8)
    following = bench.new_search(following_cfg)
    bench.set_cfg(following_cfg)
    bench.op(OP_WAIT, 30)
    bench.op(OP_ABORT)
    bench.op(OP_START, 1, following.id)
    bench.finish(search)
    bench.garbage_cfg()
    bench.aid()
    signals = planted(bench, following_cfg, int(bench.rng.integers(0, sizes.phases)), 1, cn0=50.0)
    expect(bench.run(following, signals), [("peak", True), ("dwell", True)], "abort_load")


def scenario_reset_search(bench):
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes
    cfg = default_cfg(bench)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 1, cn0=50.0)
    search = bench.start(cfg)
    bench.capture(search, "main", signals("main", 0), decide=False)
    bench.take(100)
    bench.op(OP_WAIT_DUMPS, 3)
    bench.finish(search, result=False)
    # reset for three clocks; the next search starts in the first clock after it
    cfg = default_cfg(bench)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 2, cn0=50.0)
    following = bench.new_search(cfg)
    bench.set_cfg(cfg)
    bench.op(OP_RESET, 3, following.id)
    bench.garbage_cfg()
    bench.aid()
    expect(bench.run(following, signals), [("peak", True), ("dwell", True)], "reset_search")


def scenario_refused_busy(bench):
    """Starts while busy are refused and leave the search alone; the next start clears the flag.
    The starts come in the main capture, in the main search and in the dwell search, between
    samples of the running stream."""
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes
    length = 8 * sizes.samples
    cfg = default_cfg(bench)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 1, cn0=50.0)
    search = bench.start(cfg)

    def refuse(garbage=True):
        def steps():
            bench.refused_start(search)
            if garbage:
                bench.garbage_cfg()
        return steps

    def hooks(kind, attempt):
        if kind == "main":
            return {8 * 100: refuse(), length + 1000: refuse()}
        return {length + 600: refuse(False)}
    expect(bench.run(search, signals, hooks=hooks), [("peak", True), ("dwell", True)], "refused_busy")
    # the next accepted start clears the flag
    cfg = default_cfg(bench, handover=0)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 0, cn0=50.0)
    search = bench.start(cfg)
    expect(bench.run(search, signals), [("peak", True), ("dwell", True)], "refused_busy")


def scenario_refused_ch(bench):
    """A start with cfg_ch above 11 is refused while idle and while busy; channel 11 is taken."""
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes
    for ch in (12, 15):
        cfg = acq.Config(ch=ch)
        bench.set_cfg(cfg)
        bench.op(OP_START, 0, 0)
        bench.op(OP_IDLE_CHECK, 100)
    cfg = default_cfg(bench, ch=11)
    signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)), 2, cn0=50.0)
    search = bench.start(cfg, garbage=False)

    def refuse():
        bench.set_cfg(acq.Config(ch=13, attempts=1))
        bench.refused_start(search)

    def hooks(kind, attempt):
        return {8 * 64: refuse} if kind == "main" else {}
    bench.run(search, signals, hooks=hooks)
    if search.detected != 1:
        sys.exit("refused_ch: no detection")


def scenario_front_scales(bench):
    """Shifts 1, 5 and 7 and random IF words at a random cadence; a centre Doppler whose outer
    bins wrap past 2^31."""
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes
    for scale, dopp in ((1, 0x7FFF8000), (5, -0x7FFFA000), (7, int(bench.rng.integers(-50, 50)) * 4000)):
        cfg = default_cfg(bench, scale=scale, ratio=0, dwell=0x0200, attempts=1, handover=1)
        cfg.dopp = dopp & M32
        cfg.if_word = (0x40000000 + int(bench.rng.integers(-40000, 40000))) & M32
        signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)),
                          int(bench.rng.integers(0, sizes.bins)), cn0=48.0)
        search = bench.start(cfg)
        bench.aid()
        bench.run(search, signals)
        bench.take(40)


def scenario_done_meet(bench):
    """Commands in the clock of done_evt: an abort does nothing, a start is taken, and a start
    with an abort is neither taken nor refused."""
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes

    def launch(cfg):
        return planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)),
                       int(bench.rng.integers(0, sizes.bins)), cn0=50.0)
    cfg = default_cfg(bench)
    signals = launch(cfg)
    search = bench.start(cfg)
    bench.aid()
    expect(bench.run(search, signals, at_done=(AT_ABORT, 0)), [("peak", True), ("dwell", True)],
           "done_meet")
    bench.op(OP_IDLE_CHECK, 100)

    cfg = default_cfg(bench)
    signals = launch(cfg)
    search = bench.start(cfg)
    following_cfg = default_cfg(bench)
    following = bench.new_search(following_cfg)
    bench.aid(index=bench.n + 8 * sizes.samples + 700)
    outcomes = bench.run(search, signals, at_done=(AT_START, following.id), aid_plan=None)
    expect(outcomes, [("peak", True), ("dwell", True)], "done_meet")
    # the configuration of the following search is in place before its start clock
    at = max(i for i, step in enumerate(bench.plan) if step[0] == OP_AT_DONE)
    saved = bench.plan
    bench.plan = []
    bench.set_cfg(following_cfg)
    bench.plan = saved[:at - 2] + bench.plan + saved[at - 2:]
    bench.aid()
    signals = launch(following_cfg)
    expect(bench.run(following, signals, at_done=(AT_START | AT_ABORT, 0)),
           [("peak", True), ("dwell", True)], "done_meet")
    bench.op(OP_IDLE_CHECK, 100)


def scenario_touch(bench):
    """A host start, an enable bit low or a code write on the target channel from the clock after
    the start to the clock before the handover drop the handover; the same on other channels,
    before the start or in the handover clock do not."""
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes

    def search_with(touches=(), before=(), at_done=None, dropped=False):
        cfg = default_cfg(bench)
        other = (cfg.ch + 1 + int(bench.rng.integers(0, 11))) % 12
        signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)),
                          int(bench.rng.integers(0, sizes.bins)), cn0=50.0)
        bench.set_cfg(cfg)
        for kind in before:
            bench.op(OP_TOUCH, kind, touch_arg(kind, cfg.ch))
        search = bench.new_search(cfg)
        bench.op(OP_START, 1, search.id)
        bench.garbage_cfg()
        bench.aid()
        for kind, own in touches:
            bench.op(OP_TOUCH, kind, touch_arg(kind, cfg.ch if own else other))
        if at_done is not None:
            kind, early = at_done
            at_done = (kind, 0, early, touch_arg(kind, cfg.ch))
        search.touched = dropped
        expect(bench.run(search, signals, at_done=at_done), [("peak", True), ("dwell", True)], "touch")
        bench.take(20)

    def touch_arg(kind, ch):
        return 32 * ch + int(bench.rng.integers(0, 32)) if kind == TOUCH_CODE else ch

    search_with(touches=[(TOUCH_START, True)], dropped=True)
    search_with(touches=[(TOUCH_ENABLE, True)], dropped=True)
    search_with(touches=[(TOUCH_CODE, True)], dropped=True)
    search_with(touches=[(TOUCH_START, False), (TOUCH_ENABLE, False), (TOUCH_CODE, False)],
                before=[TOUCH_START, TOUCH_ENABLE, TOUCH_CODE])
    search_with(at_done=(TOUCH_CODE, 1), dropped=True)
    search_with(at_done=(TOUCH_START | TOUCH_ENABLE | TOUCH_CODE, 0))


def scenario_step(bench):
    """Time steps from the handover sample to the clock before the record move its start tick and
    not its transmit-epoch tick; a step before the sample or in the record's clock moves neither."""
    prologue(bench)
    nominal(bench)
    sizes = bench.sizes
    for steps in ([(0, 4000)], [(1, -2500), (28, 1234)], [(HO_CLOCKS, 777)], [(-1, 5000)],
                  [(14, -(1 << 31)), (HO_CLOCKS + 1, 99)]):
        cfg = default_cfg(bench)
        signals = planted(bench, cfg, int(bench.rng.integers(0, sizes.phases)),
                          int(bench.rng.integers(0, sizes.bins)), cn0=50.0)
        search = bench.start(cfg)
        bench.aid()
        expect(bench.run(search, signals, steps=steps), [("peak", True), ("dwell", True)], "step")
        bench.take(20)


def slip_search(bench, plan, wanted, name, **fields):
    """A search on a strong satellite with one attempt per entry of plan, each a map from a kind
    of run() spacings to the spacings of that attempt. Every decision that fails must fail by a
    slip alone, and every planned slip must fail its attempt."""
    cfg = default_cfg(bench, attempts=len(plan), ratio=0x0100, **fields)
    signals = planted(bench, cfg, int(bench.rng.integers(0, bench.sizes.phases)),
                      int(bench.rng.integers(0, bench.sizes.bins)), cn0=50.0)
    search = bench.start(cfg)
    bench.aid()
    outcomes = bench.run(search, signals, slips=lambda kind, attempt: plan[attempt].get(kind))
    expect(outcomes, wanted, name)
    slips = [(kind, slipped) for kind, test, slipped in search.decisions if not test or slipped]
    if any(not test for _, test, _ in search.decisions):
        sys.exit(f"{name}: a test fails without a slip: {search.decisions}")
    failed = [kind for kind, passed in outcomes if not passed]
    if [kind for kind, _ in slips] != failed:
        sys.exit(f"{name}: the slips {slips} are not the failed decisions {failed}")
    bench.take(20)
    return search


def slip_clocks(bench):
    """Offsets and spacings that put a sample in the very clock of a decision: the last regular
    sample before the capture request that follows the peak decision and the first after the
    dwell decision, counted from the first sample of the capture, and the spacing that moves
    that sample onto the decision clock (five where it is there already)."""
    length = 8 * bench.sizes.samples
    peak = acq.peak_decision_clocks(bench.sizes)
    dwell = acq.dwell_decision_clocks(bench.sizes)
    peak_samples = (peak + 1) // STRICT_CLOCKS
    dwell_samples = dwell // STRICT_CLOCKS
    on_peak = peak - STRICT_CLOCKS * (peak_samples - 1)
    on_dwell = dwell - STRICT_CLOCKS * dwell_samples
    return dict(length=length, peak_last=length + peak_samples - 1, on_peak=on_peak,
                dwell_next=length + dwell_samples, on_dwell=on_dwell)


PEAK_SLIP = [("peak", False)]
DWELL_SLIP = [("peak", True), ("dwell", False)]
HANDOVER_SLIP = [("peak", True), ("dwell", True), ("handover", False)]
DETECTED = [("peak", True), ("dwell", True), ("handover", True)]


def scenario_slip_capture(bench):
    """A gap of twelve clocks and a sample one clock after the one before inside the main
    capture fail the peak decision; a clean attempt then hands over. A gap of ten clocks in the
    only attempt ends the search without a detection."""
    prologue(bench)
    nominal(bench)
    length = 8 * bench.sizes.samples
    slip_search(bench, [{"main": {5000: 12}}, {"main": {length - 7: 1}}, {}],
                PEAK_SLIP * 2 + DETECTED, "slip_capture")
    slip_search(bench, [{"main": {1: 10}}], PEAK_SLIP, "slip_capture")


def scenario_slip_search(bench):
    """Off-cadence samples after the main capture, up to and including the clock of the peak
    decision, fail it: a gap in the main search, a close sample right after the capture, and a
    sample moved onto the decision clock. A close first sample of the dwell capture, in the
    clock after the capture request, passes the peak decision and fails the dwell. An abort in
    the clock of a failing peak decision wins: no new attempt begins."""
    prologue(bench)
    nominal(bench)
    at = slip_clocks(bench)
    if at["on_peak"] in (STRICT_CLOCKS, 1):
        sys.exit("slip_search: the peak decision falls on the sample grid of this size")
    slip_search(bench, [{"main": {at["length"] + 1000: 15}}, {"main": {at["length"] + 1: 1}},
                        {"main": {at["peak_last"]: at["on_peak"]}}, {"dwell": {0: 1}}, {}],
                PEAK_SLIP * 3 + DWELL_SLIP + DETECTED, "slip_search")

    # the sample before the decision clock is off cadence, and the abort comes in that clock
    cfg = default_cfg(bench, attempts=3, ratio=0x0100)
    signals = planted(bench, cfg, int(bench.rng.integers(0, bench.sizes.phases)), 1, cn0=50.0)
    search = bench.start(cfg)
    if bench.capture(search, "main", signals("main", 0), slips={at["peak_last"]: at["on_peak"] - 1},
                     gap_signals=signals("gap", 0)):
        sys.exit("slip_search: the peak decision passes")
    bench.op(OP_ABORT)
    search.aborted = 1
    search.check = CHECK_DWELL | CHECK_REFUSED
    bench.op(OP_DONE, search.id)
    bench.take(100)
    bench.finish(search)
    if search.attempts != 1 or search.decisions != [("peak", True, True)]:
        sys.exit(f"slip_search: decisions {search.decisions}")


def scenario_slip_dwell(bench):
    """Off-cadence samples in the dwell capture fail the dwell decision: a gap and a close
    sample inside it, and its first sample late by a gap or one clock after the sample before."""
    prologue(bench)
    nominal(bench)
    slip_search(bench, [{"dwell": {3000: 12}}, {"dwell": {9001: 1}}, {"dwell": {0: 14}}, {"dwell": {0: 6}},
                        {"dwell": {0: 1}}, {}],
                DWELL_SLIP * 5 + DETECTED, "slip_dwell")


def scenario_slip_decision(bench):
    """Off-cadence samples after the dwell capture, up to and including the clock of the dwell
    decision, fail it: a gap in the dwell search, a close sample right after the capture and a
    sample moved onto the decision clock. Samples after the handover sample are not checked."""
    prologue(bench)
    nominal(bench)
    at = slip_clocks(bench)
    if at["on_dwell"] == STRICT_CLOCKS:
        sys.exit("slip_decision: the dwell decision falls on the sample grid of this size")
    slip_search(bench, [{"dwell": {at["length"] + 500: 10}}, {"dwell": {at["length"] + 1: 1}},
                        {"dwell": {at["dwell_next"]: at["on_dwell"]}}, {}],
                DWELL_SLIP * 3 + DETECTED, "slip_decision")


def scenario_slip_handover(bench):
    """A handover sample late by a gap or by a single clock fails the attempt after a passing
    dwell: stat_detected clears in the clock after it, and a later attempt hands over. In the
    only attempt the search ends in the clock after the handover sample, with no record."""
    prologue(bench)
    nominal(bench)
    slip_search(bench, [{"handover": {0: 12}}, {"handover": {0: 6}}, {}],
                HANDOVER_SLIP * 2 + DETECTED, "slip_handover")
    slip_search(bench, [{"handover": {0: 10}}], HANDOVER_SLIP, "slip_handover")


def scenario_slip_close(bench):
    """A handover sample that comes early, three or four clocks after the one before, fails the
    attempt; two clocks after it, in the clock of the dwell decision, it fails the dwell."""
    prologue(bench)
    nominal(bench)
    at = slip_clocks(bench)
    early = [spacing for spacing in range(1, STRICT_CLOCKS) if spacing > at["on_dwell"]]
    if not early or at["on_dwell"] == STRICT_CLOCKS:
        sys.exit("slip_close: no early handover sample at this size")
    plan = [{"handover": {0: spacing}} for spacing in early]
    plan += [{"dwell": {at["dwell_next"]: at["on_dwell"]}}, {}]
    slip_search(bench, plan, HANDOVER_SLIP * len(early) + DWELL_SLIP + DETECTED, "slip_close")


def scenario_slip_cadence(bench):
    """Samples at a random spacing of one to four clocks, and samples in every clock, slip every
    attempt in its main capture; the next search at the nominal cadence hands over."""
    prologue(bench)
    for cadence, attempts in ((0, 2), (1, 1)):
        bench.set_cadence(cadence)
        cfg = default_cfg(bench, attempts=attempts, ratio=0x0100)
        signals = planted(bench, cfg, int(bench.rng.integers(0, bench.sizes.phases)),
                          int(bench.rng.integers(0, bench.sizes.bins)), cn0=50.0)
        search = bench.start(cfg)
        expect(bench.run(search, signals), PEAK_SLIP * attempts, "slip_cadence")
        if search.decisions != [("peak", True, True)] * attempts:
            sys.exit(f"slip_cadence: decisions {search.decisions}")
        bench.take(20)
    nominal(bench)
    slip_search(bench, [{}], DETECTED, "slip_cadence")


def scenario_reset_samples(bench):
    """The first sample after a reset in each of the first nine clocks out of it, then a search
    at the nominal cadence. Reset clears the count of clocks since the last sample, and none of
    these samples belongs to an attempt, so nothing may be flagged and the search hands over."""
    prologue(bench)
    nominal(bench)
    for wait in range(-1, 8):
        bench.op(OP_RESET, 2, 0)
        if wait >= 0:
            bench.op(OP_WAIT, wait)
        bench.take(40)
    slip_search(bench, [{}], DETECTED, "reset_samples")


def scenario_random_init(bench):
    scenario_basic(bench)


def scenario_full(bench):
    prologue(bench)
    nominal(bench)
    cfg = default_cfg(bench)
    b = int(bench.rng.integers(0, bench.sizes.bins))
    signals = planted(bench, cfg, int(bench.rng.integers(0, bench.sizes.phases)), b, cn0=44.0)
    search = bench.start(cfg)
    expect(bench.run(search, signals), [("peak", True), ("dwell", True)], "full")


SCENARIOS = dict(basic=(scenario_basic, "small"), cells_signal=(scenario_cells_signal, "small"),
                 cells_noise=(scenario_cells_noise, "small"), fail_peak=(scenario_fail_peak, "small"),
                 fail_all=(scenario_fail_all, "small"), fail_mixed=(scenario_fail_mixed, "small"), retry=(scenario_retry, "small"),
                 edge_bins=(scenario_edge_bins, "bins"), wrap_low=(scenario_wrap_low, "wide"),
                 wrap_high=(scenario_wrap_high, "wide"), wrap_zero=(scenario_wrap_zero, "wide"),
                 ratio_equal=(scenario_ratio_equal, "small"),
                 ratio_over=(scenario_ratio_over, "small"), handover=(scenario_handover, "medium"),
                 abort_capture=(scenario_abort_capture, "small"),
                 abort_search=(scenario_abort_search, "small"),
                 reset_search=(scenario_reset_search, "small"),
                 refused_busy=(scenario_refused_busy, "small"), refused_ch=(scenario_refused_ch, "small"),
                 random_init=(scenario_random_init, "small"),
                 random_handover=(scenario_handover, "medium"), touch=(scenario_touch, "small"),
                 step=(scenario_step, "small"),
                 front_scales=(scenario_front_scales, "small"),
                 done_meet=(scenario_done_meet, "small"), abort_load=(scenario_abort_load, "small"),
                 full=(scenario_full, "full"),
                 slip_capture=(scenario_slip_capture, "small"), slip_search=(scenario_slip_search, "small"),
                 slip_dwell=(scenario_slip_dwell, "small"), slip_decision=(scenario_slip_decision, "small"),
                 slip_handover=(scenario_slip_handover, "small"), slip_close=(scenario_slip_close, "medium"),
                 slip_cadence=(scenario_slip_cadence, "small"),
                 reset_samples=(scenario_reset_samples, "small"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--scenario")
    args = parser.parse_args()
    name = args.scenario or os.path.basename(os.path.normpath(args.out))
    if name.startswith("acq_"):
        name = name[len("acq_"):]
    if name not in SCENARIOS:
        sys.exit(f"unknown scenario {name}")
    builder, size_name = SCENARIOS[name]
    rng = np.random.default_rng(args.seed)
    bench = Bench(acq.Sizes(*SIZES[size_name]), rng)
    builder(bench)
    bench.write(args.out)


if __name__ == "__main__":
    main()
