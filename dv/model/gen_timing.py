#!/usr/bin/env python3
"""Writes the stimulus and expected results of the time base, PPS, SPI and FIFO tests."""
import argparse
import os
import random

from collections import Counter
from fractions import Fraction
import math

from mwmodel import timing


def spi_trace(rng, path, clocks):
    model = timing.SpiModel()
    div = 2
    cmd = 1
    rst_n = 1
    reset_left = 0
    rate = 0.01
    lines = []
    c = 0
    while c < clocks:
        # reconfigure now and then, also in mid-frame
        if rng.random() < 0.0005:
            div = rng.choice([0, 1, 1, 2, 3, 4, 7, 255, rng.randint(0, 16)])
            cmd = rng.getrandbits(4)
        if rng.random() < 0.001:
            rate = rng.choice([0.0005, 0.002, 0.01, 0.1, 0.5])
        if reset_left == 0 and rng.random() < 0.0002:
            reset_left = rng.randint(1, 4)
        rst_n = 0 if reset_left else 1

        # words at the clocks where frames meet
        state = model.frame_start_clock
        h = model.half
        valid = rng.random() < rate
        if state is not None and rng.random() < 0.3:
            offset = c - state
            if offset in (0, 49 * h, 50 * h - 1, 1 + 49 * h):
                valid = True
        if reset_left == 0 and lines and lines[-1][0] == 0:
            # a word in the first clock after reset
            valid = rng.random() < 0.5
        word = rng.getrandbits(20)
        out = model.step(rst_n, valid, word, div, cmd)
        lines.append((rst_n, int(valid), word, div, cmd, out.sclk, out.mosi, out.cs_n,
                       out.frame_start, out.frame_word, out.frame_word_known, out.frame_done,
                       out.busy))
        if reset_left:
            reset_left -= 1
        c += 1
    with open(path, "w") as handle:
        for fields in lines:
            handle.write(" ".join(f"{value:x}" for value in fields) + "\n")


def fifo_trace(rng, path, clocks, long_records=False):
    """long_records: some records run past the 8-word limit, so that a word can meet the full
    FIFO. Such a word is pushed when the clock pops one, and is otherwise discarded and ends
    its record, because the later words of that record are left open by the specification."""
    model = timing.FifoModel()
    lines = []
    record_left = 0
    thresh = 1
    pop_rate = 0.5
    push_rate = 0.3
    reset_left = 0
    started = False
    meets = 0
    discards = 0
    for c in range(clocks):
        if rng.random() < 0.002:
            pop_rate = rng.choice([0.0, 0.0, 0.05, 0.3, 0.5, 0.9, 1.0])
            push_rate = rng.choice([0.1, 0.5, 0.9, 1.0])
            if long_records:
                # fill, then pop at about the push rate
                pop_rate = rng.choice([0.0, 0.2, 0.5, 0.5, 0.8])
                push_rate = rng.choice([0.5, 0.9, 1.0])
        if reset_left == 0 and rng.random() < 0.0003:
            reset_left = rng.randint(1, 3)
        rst_n = 0 if reset_left else 1
        if reset_left:
            # the threshold changes only in reset
            thresh = rng.choice([0, 1, 2, 8, 100, 249, 256, 300, rng.randrange(512)])
        pop = int(rng.random() < pop_rate) if long_records else None
        full = len(model.words) == timing.FIFO_DEPTH
        valid = 0
        first = 0
        if rst_n and rng.random() < push_rate:
            valid = 1
            if record_left > 0 and long_records and full and not pop and model.accepting:
                # at most one discarded word, which ends the record
                if rng.random() < 0.2:
                    record_left = 0
                    discards += 1
                else:
                    valid = 0
            elif record_left > 0:
                record_left -= 1
            elif started or rng.random() < 0.7:
                # words without a first word are legal only before the first record
                first = 1
                started = True
                record_left = rng.randint(1, timing.REC_MAX_WORDS) - 1
                if long_records and rng.random() < 0.5:
                    record_left = rng.randint(timing.REC_MAX_WORDS, 100)
        elif not rst_n:
            record_left = 0
            started = False
        if not long_records:
            pop = int(rng.random() < pop_rate)
        data = rng.getrandbits(32)
        if rst_n and valid and not first and model.accepting and full and pop:
            meets += 1
        out = model.step(rst_n, valid, first, data, pop, thresh)
        lines.append((rst_n, valid, first, data, pop, thresh, out.empty, out.data, out.level,
                      out.drop_count, out.drop_evt, out.avail_evt))
        if reset_left:
            reset_left -= 1
    if long_records and (meets < 50 or discards == 0):
        raise SystemExit(f"fifo trace: {meets} pushes at full with a pop and {discards} "
                         "discarded words, too few")
    with open(path, "w") as handle:
        for fields in lines:
            handle.write(" ".join(f"{value:x}" for value in fields) + "\n")


# time base and PPS scenarios

ST_RESET = 1
ST_SAMPLES = 2
ST_RUN = 3
ST_SHADOW = 4
ST_DISC = 5
ST_END = 9

FIELD_INDEX = {name: index for index, name in enumerate(timing.SHADOW_FIELDS)}
MS = timing.TICKS_PER_MS
SAMPLE_END = 1 << 40


def ticks_to_bias(ticks):
    """32.32 two's complement bias of a tick value."""
    return round(Fraction(ticks) * (1 << 32)) & ((1 << 64) - 1)


def ps_to_bias(ps):
    return ticks_to_bias(Fraction(ps) / timing.TICK_PS)


class Scenario:
    """Drives the model as the testbench will drive the harness, recording both."""

    def __init__(self, rng, period_ms=10, width=8184):
        self.rng = rng
        self.model = timing.TimingModel()
        self.stimulus = []
        self.pulses = 0
        self.edges = []
        self.posts = []
        self.epochs = []
        self.steps = []
        self.disc_delay = lambda epoch: rng.randint(20, 4000)
        self.disc_value = lambda epoch: (0, 0, 0)
        self.before_edge = None
        self.at_edge = None
        self.reset(0, 4)
        self.shadow(0, "period", period_ms)
        self.shadow(0, "width", width)
        self.samples(6)
        # settle the initial reset, so tick() is right for later clocks
        while self.model.clock <= 5:
            self.model.advance(5)

    def reset(self, clock, length):
        self.model.add_reset(clock, length)
        self.stimulus.append((clock, ST_RESET, length))

    def samples(self, start, end=SAMPLE_END):
        self.model.add_samples(start, end)
        self.stimulus.append((start, ST_SAMPLES, start, end))

    def end_samples(self, clock):
        # cuts the open segment at clock
        start, _ = self.model.segments[-1]
        self.model.segments[-1] = (start, clock)
        self.stimulus.append((clock, ST_SAMPLES, start, clock))

    def run(self, clock, start_tick):
        self.model.add_run(clock, start_tick)
        self.stimulus.append((clock, ST_RUN, start_tick & timing.TICK_MASK))

    def shadow(self, clock, name, value):
        if self.model.shadow_at(name, clock) == value and name != "step_arm":
            return
        self.model.set_shadow(clock, name, value)
        self.stimulus.append((clock, ST_SHADOW, FIELD_INDEX[name], value & 0xFFFF_FFFF))

    def disc(self, clock, bias, rate, holdover):
        self.model.add_disc(clock, bias, rate, holdover)
        self.stimulus.append((clock, ST_DISC, bias & ((1 << 64) - 1), rate & ((1 << 64) - 1),
                              int(holdover)))

    def start(self, clock=20, ahead=MS + 3000):
        self.run(clock, self.model.tick(clock) + ahead)

    def arm_step(self, edge_clock, ticks):
        self.shadow(edge_clock - 1, "step", ticks & 0xFFFF_FFFF)
        self.shadow(edge_clock - 1, "step_arm", 1)
        self.shadow(edge_clock + 1, "step_arm", 0)

    def go(self, pulses, limit=1 << 34):
        """Runs until the given number of further edges, reacting to each event."""
        target = self.pulses + pulses
        while self.pulses < target:
            events = self.model.advance(limit)
            if not events:
                raise RuntimeError(f"schedule stopped at clock {self.model.clock}")
            for event in events:
                self.react(event)
        return self

    def react(self, event):
        model = self.model
        if event.kind == timing.EV_EPOCH:
            self.epochs.append(event.clock)
            number = len(self.epochs)
            bias, rate, holdover = self.disc_value(number)
            self.disc(event.clock + self.disc_delay(number), bias, rate, holdover)
        elif event.kind == timing.EV_POST:
            self.posts.append(event)
            if self.before_edge is not None:
                self.before_edge(self, model.edge_due)
        elif event.kind == timing.EV_EDGE:
            self.pulses += 1
            self.edges.append(event)
            if self.at_edge is not None:
                self.at_edge(self, event.clock)
        elif event.kind == timing.EV_STEP:
            self.steps.append(event)

    def finish(self, tail=20):
        end = self.model.clock + tail
        # drain events up to the end
        while self.model.clock <= end:
            events = self.model.advance(end)
            for event in events:
                if event.kind == timing.EV_EPOCH:
                    self.epochs.append(event.clock)
        self.stimulus.append((end, ST_END))
        self.end = end
        return self


def exact_fields(info):
    exact = Fraction(info["exact"])
    whole = math.floor(exact)
    frac = round((exact - whole) * (1 << 64))
    if frac == 1 << 64:
        whole, frac = whole + 1, 0
    return whole & timing.TICK_MASK, frac


def write_scenario(scenario, out, name):
    stimulus = sorted((item for item in scenario.stimulus if item[0] <= scenario.end),
                      key=lambda item: (item[0], item[1] == ST_END))
    with open(os.path.join(out, f"{name}.stim"), "w") as handle:
        for item in stimulus:
            fields = list(item) + [0] * (6 - len(item))
            handle.write(" ".join(f"{value:x}" for value in fields) + "\n")
    events = [event for event in scenario.model.events
              if event.clock <= scenario.end and not event.info.get("dropped")]
    events.sort(key=lambda event: (event.clock, event.kind))
    with open(os.path.join(out, f"{name}.exp"), "w") as handle:
        for event in events:
            values = list(event.values)
            if event.kind == timing.EV_POST:
                whole, frac = exact_fields(event.info)
                values += [whole, frac, event.info["boundary"]]
            values += [0] * (6 - len(values))
            handle.write(" ".join(f"{value & ((1 << 64) - 1):x}"
                                  for value in [event.clock, event.kind] + values) + "\n")


def write_classes(classes, out, name):
    with open(os.path.join(out, f"{name}.classes"), "w") as handle:
        for item in RANDOM_EDGE_CLASSES:
            required = int(item in RANDOM_EDGE_REQUIRED)
            print(f"{name}: {item} {classes[item]}")
            handle.write(f"{item} {classes[item]} {required}\n")


def random_bias(rng, ticks=20_000):
    return ticks_to_bias(Fraction(rng.randint(-ticks << 32, ticks << 32), 1 << 32))


def random_rate(rng, ticks_per_ms=50):
    return rng.randint(-ticks_per_ms << 48, ticks_per_ms << 48) & ((1 << 64) - 1)


def random_disc(rng):
    def value(epoch):
        pick = rng.random()
        if pick < 0.08:
            # far outside a quarter period, either sign
            return random_bias(rng, 2_000_000), random_rate(rng), 0
        if pick < 0.2:
            return random_bias(rng), random_rate(rng), 1
        return random_bias(rng), random_rate(rng), 0
    return value


def random_ps(rng):
    if rng.random() < 0.1:
        return rng.choice([-(1 << 31), (1 << 31) - 1, 0, 1, -1])
    return rng.randint(-2_000_000, 2_000_000)


def offsets(rng):
    sc = Scenario(rng)
    sc.disc_value = random_disc(rng)
    sc.disc_delay = lambda epoch: rng.choice([1, 2, rng.randint(3, 300), rng.randint(300, 100_000)])

    def before_edge(sc, edge):
        for name in ("cable", "user", "width"):
            if rng.random() < 0.5:
                value = random_ps(rng) if name != "width" else rng.randint(0, 100_000)
                sc.shadow(rng.randint(sc.model.clock, edge + 1000), name, value)
    sc.before_edge = before_edge
    sc.start()
    return sc.go(16).finish()


def late_writes(rng):
    sc = Scenario(rng)
    sc.disc_value = random_disc(rng)
    sc.disc_delay = lambda epoch: rng.randint(20, 20_000)
    distances = [1, 2, MS, MS - 1, 0, -1]

    def before_edge(sc, edge):
        # writes in the last millisecond, and in the edge clock and the one after
        distance = distances.pop(0) if distances else rng.randint(1, MS)
        name = rng.choice(["period", "cable", "user", "period", "width"])
        if name == "period":
            value = rng.choice([10, 11, 12, 17, 23, 10, 10])
        elif name == "width":
            value = rng.randint(0, 50_000)
        else:
            value = random_ps(rng)
        clock = edge - distance
        if clock >= sc.model.clock:
            sc.shadow(clock, name, value)
    sc.before_edge = before_edge
    sc.start()
    return sc.go(18).finish()


def cable_sign(rng):
    # a bias equal to the cable delay puts the pulse on the true boundary
    sc = Scenario(rng)
    cable = 200_000
    sc.shadow(sc.model.clock, "cable", cable)
    values = [cable, cable, 50_000, 50_000, 1_234_567, 1_234_567, 200_000, 200_000]
    state = dict(cable=cable)

    def before_edge(sc, edge):
        if values:
            state["next"] = values.pop(0)
            sc.shadow(edge - rng.randint(1, MS), "cable", state["next"])
    sc.before_edge = before_edge

    def disc_value(epoch):
        # the bias of epoch k goes with the cable delay copied at edge k
        return ps_to_bias(state.get("next", cable)), 0, 0
    sc.disc_value = disc_value
    sc.disc_delay = lambda epoch: rng.randint(20, 3_000)
    sc.start()
    sc.go(10).finish()
    return sc


def step_plan(sc, rng, plan):
    steps = list(plan)

    def before_edge(sc, edge):
        if steps:
            ticks = steps.pop(0)
            if ticks is not None:
                sc.arm_step(edge, ticks)
    sc.before_edge = before_edge


def steps_10ms(rng):
    sc = Scenario(rng)
    period = 10 * MS
    sc.disc_value = lambda epoch: (random_bias(rng, 3_000), random_rate(rng, 5), 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 10_000)
    step_plan(sc, rng, [None, 1, -1, 5_000, -5_000, int(0.6 * period), -int(0.6 * period),
                        int(2.5 * period), -int(3.3 * period), 29 * period + 7, None,
                        -(7 * period + 3), rng.randint(-period, period), None])
    sc.start()
    return sc.go(17).finish()


def early_edge_step(rng):
    # a negative offset puts edge k before its boundary, then a step skips that boundary
    sc = Scenario(rng)
    sc.shadow(sc.model.clock, "cable", 50_000)
    sc.disc_value = lambda epoch: (0, 0, 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 3_000)
    thr = timing.thr_ticks(10)
    step_plan(sc, rng, [None, 100, None, -100, None, -(thr + 1_000), None, thr // 2, None])
    sc.start()
    return sc.go(12).finish()


def steps_1s(rng):
    sc = Scenario(rng)
    second = 1000 * MS
    bias = dict(value=ticks_to_bias(37))
    sc.disc_value = lambda epoch: (bias["value"], random_rate(rng, 1) if epoch < 2 else 0, 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 5_000)
    plan = [None, "long", "over"]

    def before_edge(sc, edge):
        if not plan:
            return
        item = plan.pop(0)
        if item == "long":
            # a 1 s period from this edge with a negative step, and pulses early by 0.24 s
            sc.shadow(edge - rng.randint(1, MS), "period", 1000)
            sc.arm_step(edge, -int(0.01 * second))
            bias["value"] = ticks_to_bias(-int(0.24 * second))
        elif item == "over":
            # a step larger than the period: two boundaries skipped, the third 0.27 s ahead.
            # the bias kept at the edge is set so that it is -0.24 s once the step is added.
            step = int(1.97 * second)
            sc.disc(edge - 3, ticks_to_bias(-int(0.24 * second) - step), 0, 0)
            sc.arm_step(edge, step)
    sc.before_edge = before_edge
    sc.start()
    return sc.go(4).finish()


def periods(rng):
    sc = Scenario(rng)
    plan = [25, 40, 10, 37, 10, 23, 10, 10, 13, 10]
    sc.disc_delay = lambda epoch: rng.randint(20, 5_000)

    def disc_value(epoch):
        # large offsets, so a change to a shorter period skips boundaries
        if rng.random() < 0.85:
            return ticks_to_bias(rng.randint(1_400_000, 1_600_000)), random_rate(rng), 0
        return random_bias(rng), random_rate(rng), 0
    sc.disc_value = disc_value

    def before_edge(sc, edge):
        if plan:
            sc.shadow(edge - rng.randint(1, 2 * MS), "period", plan.pop(0))
    sc.before_edge = before_edge
    sc.start()
    return sc.go(13).finish()


def widths(rng):
    sc = Scenario(rng, width=1)
    plan = [0, 1, 2, 8184, (1 << 24) - 1, 409_200, 409_199, 409_201, rng.randint(3, 400_000),
            0]
    sc.disc_value = lambda epoch: (random_bias(rng, 5_000), 0, 0)

    def before_edge(sc, edge):
        if plan:
            sc.shadow(edge - rng.choice([0, 1, 5, 1000]), "width", plan.pop(0))
    sc.before_edge = before_edge
    sc.start()
    return sc.go(12).finish()


def resets(rng):
    sc = Scenario(rng, width=20_000)
    sc.disc_value = lambda epoch: (random_bias(rng, 5_000), random_rate(rng, 2), 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 3_000)
    plan = ["pulse", None, "forming", None, None]

    def at_edge(sc, edge):
        if not plan:
            return
        item = plan.pop(0)
        if item == "pulse":
            # reset while the pin is high, then a run request, a sample and a
            # disciplining result in the first clock after it
            clock = edge + rng.randint(2, 10_000)
            length = rng.randint(1, 4)
            sc.reset(clock, length)
            first = clock + length
            sc.run(first, MS + 500)
            sc.disc(first, random_bias(rng), 0, 0)
    sc.at_edge = at_edge

    def before_edge(sc, edge):
        if plan and plan[0] == "forming":
            plan.pop(0)
            # reset after the posting, before the edge, with samples cut in it
            clock = sc.model.clock + rng.randint(1, 100)
            sc.reset(clock, 2)
            sc.run(clock + 2 + 40, 2 * MS)
    sc.before_edge = before_edge
    sc.start()
    return sc.go(8).finish()


def cadence(rng):
    sc = Scenario(rng)
    sc.disc_value = lambda epoch: (random_bias(rng, 5_000), 0, 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 3_000)
    gaps = [4, 6, 1, 2, 9, 100, 5, 3]

    def before_edge(sc, edge):
        # a few odd sample gaps between posting and edge
        clock = sc.model.clock + 50
        for _ in range(2):
            if not gaps:
                return
            start, _ = sc.model.segments[-1]
            last = clock - (clock - start) % timing.SAMPLE_SPACING
            sc.end_samples(last)
            clock = last + gaps.pop(0)
            sc.samples(clock)
            clock += rng.randint(100, 1_000)
    sc.before_edge = before_edge
    sc.start()
    return sc.go(5).finish()


def run_requests(rng):
    sc = Scenario(rng)
    sc.disc_value = lambda epoch: (random_bias(rng, 5_000), 0, 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 3_000)
    # too close, in the past, exactly 1 ms ahead; a late sample just before a run
    sc.run(20, sc.model.tick(20) + MS - 1)
    sc.run(40, sc.model.tick(40) - 5)
    sc.end_samples(96)
    sc.samples(99)
    sc.run(100, sc.model.tick(100) + MS)
    # ignored while running
    sc.run(300, sc.model.tick(300) + 5 * MS)
    return sc.go(3).finish()


def late_posting(rng):
    sc = Scenario(rng)
    period = 10 * MS
    delays = [100, 100, int(0.95 * period), 100, int(0.93 * period), 200, 300]
    sc.disc_value = lambda epoch: (random_bias(rng, 1_000), 0, 0)
    sc.disc_delay = lambda epoch: delays.pop(0) if delays else 100
    sc.start()
    return sc.go(7).finish()


def dropped_targets(rng):
    # a result that comes too late for its edge: the target is dropped and the train goes on
    sc = Scenario(rng)
    period = 10 * MS
    delays = [100, 100, period - 200, 100, 300, period + 40, 100, 100]
    sc.disc_value = lambda epoch: (random_bias(rng, 20), 0, 0)
    sc.disc_delay = lambda epoch: delays.pop(0) if delays else 100
    sc.start()
    return sc.go(5).finish()


def half_ticks(rng):
    # targets exactly half a tick from two edges go to the later tick; also one LSB either side
    sc = Scenario(rng)
    half = 1 << 31
    values = []
    for whole in [0, 3, -3, 1000, -1000]:
        for delta in [0, 1, -1]:
            values.append(((whole << 32) + half + delta) & ((1 << 64) - 1))
    values += [((-5 << 32) - half) & ((1 << 64) - 1)]
    sc.disc_value = lambda epoch: (values[(epoch - 1) % len(values)], 0, 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 2_000)
    sc.start()
    return sc.go(len(values) + 1).finish()


def no_samples(rng):
    # samples stop before the start, for several periods, and around a boundary
    sc = Scenario(rng)
    period = 10 * MS
    wait = timing.EMPTY_WAIT
    sc.disc_value = lambda epoch: (random_bias(rng, 3_000), random_rate(rng, 2), epoch % 3 == 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 3_000)
    sc.end_samples(10)
    sc.start()
    sc.samples(sc.model.clock + 20 + int(1.6 * period))
    # gaps that end this far after the next boundary, in ticks of the first sample
    plan = [None, 3 * period + 77, None, wait - 1, wait, wait + 1, None, 4, None, 2 * wait]

    def before_edge(sc, edge):
        # the next gap waits until the samples of the last one have resumed
        if not plan or sc.model.segments[-1][0] > sc.model.clock:
            return
        item = plan.pop(0)
        boundary = sc.model.clock + timing.diff48(sc.model.boundary, sc.model.tick(sc.model.clock))
        if item is None or boundary - 300 < sc.model.clock:
            return
        sc.end_samples(boundary - 300)
        sc.samples(boundary + item - 1)
    sc.before_edge = before_edge
    return sc.go(14).finish()


def negative_steps(rng):
    # steps back by more than a period, after edges late (+Q) and early (-Q) on their boundary
    sc = Scenario(rng)
    period = 10 * MS
    big = ticks_to_bias(400_000)
    sc.disc_value = lambda epoch: (big if epoch < 12 else (-big) & ((1 << 64) - 1),
                                   random_rate(rng, 2), 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 3_000)
    step_plan(sc, rng, [None, -572_880, None, -int(1.5 * period), None, -int(3.3 * period),
                        None, -(7 * period + 3), None, None, None, None, -int(2.2 * period),
                        None, -int(0.8 * period), None, -int(5.6 * period), None])
    sc.start()
    return sc.go(18).finish()


def width_period(rng):
    # a long width at a long period, then a short period copied at the same edge
    sc = Scenario(rng, period_ms=40, width=15 * MS)
    sc.disc_value = lambda epoch: (random_bias(rng, 2_000), 0, 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 3_000)
    plan = [None, ("period", 10), ("period", 40), ("width", (1 << 24) - 1), ("period", 13),
            ("period", 10), ("width", 409_201), ("period", 40), ("period", 10)]

    def before_edge(sc, edge):
        if plan:
            item = plan.pop(0)
            if item is not None:
                sc.shadow(edge - rng.randint(1, MS), item[0], item[1])
    sc.before_edge = before_edge
    sc.start()
    return sc.go(10).finish()


def clamped_ticks(ticks, period_ms):
    quarter = timing.QUARTER_PER_MS * period_ms
    return max(-quarter, min(quarter, ticks)), abs(ticks) > quarter


def armed_moves(ahead, period_ms):
    """Times an armed epoch this far ahead after the step at its edge is moved back by a
    period of period_ms."""
    moves = 0
    while ahead >= timing.thr_ticks(period_ms) + period_ms * MS:
        ahead -= period_ms * MS
        moves += 1
    return moves


def run_plan(sc, rng, plan):
    """Runs a plan of (period, offset, step), one item an edge. Edge k copies the period of
    item k and arms its step, and the result of epoch k gives pulse k+1 the offset of item k
    in ticks. Item 0 holds the period copied at the run request."""
    sc.disc_value = lambda epoch: (ticks_to_bias(plan[epoch - 1][1]), 0, 0)
    sc.disc_delay = lambda epoch: rng.randint(20, 3_000)
    edge_plan = list(plan[1:])

    def before_edge(sc, edge):
        if edge_plan:
            period, _, step = edge_plan.pop(0)
            sc.shadow(max(sc.model.clock, edge - rng.randint(1, MS)), "period", period)
            if step is not None:
                sc.arm_step(edge, step)
    sc.before_edge = before_edge
    sc.start()
    start = sc.model.runs[20]
    sc.go(len(plan)).finish()
    return start


def check_plan(sc, plan, start, name):
    """Epochs and targets of the model against boundaries worked out from the plan. The period
    copied at edge k sets T(k+1). A step is planned only at an edge before its boundary, and
    the armed epoch is then moved back by its own period while it is THR + P of that period
    ahead."""
    placed = [start]
    boundaries = [start]
    moves = 0
    for k in range(1, len(plan)):
        own = plan[k - 1][0]
        placed.append(boundaries[-1] + own * MS)
        offset, _ = clamped_ticks(plan[k - 1][1], own)
        count = 0
        if plan[k][2] is not None:
            ahead = -offset - 1 - plan[k][2]
            if offset >= 0 or ahead < timing.thr_ticks(plan[k][0]):
                raise SystemExit(f"{name}: the step at edge {k} does not leave its epoch armed")
            count = armed_moves(ahead, own)
        moves += count
        boundaries.append(placed[-1] - count * own * MS)
    events = sc.model.events
    epochs = [event.values[0] for event in events if event.kind == timing.EV_EPOCH]
    targets = [event for event in events if event.kind == timing.EV_TARGET]
    for k, boundary in enumerate(boundaries):
        if not 0 <= epochs[k] - boundary < timing.SAMPLE_SPACING:
            raise SystemExit(f"{name}: model strobes epoch {k} at tick {epochs[k]}, "
                             f"boundary {boundary}")
        if k == 0:
            continue
        offset, clamped = clamped_ticks(plan[k - 1][1], plan[k - 1][0])
        target = targets[k - 1]
        if target.info.get("dropped") or target.info["boundary"] != placed[k] or \
                target.values[0] != placed[k] + offset or target.values[2] != int(clamped):
            raise SystemExit(f"{name}: model places pulse {k} at {target.values}, "
                             f"expected {placed[k] + offset} for boundary {placed[k]}")
    if sc.model.moves_back["armed"] != moves:
        raise SystemExit(f"{name}: {sc.model.moves_back['armed']} armed epochs moved back, "
                         f"expected {moves}")


def period_cut(rng):
    # shorter periods copied at edges that fire THR + P or more before their own boundary
    # (the step at edge 7 leaves epoch 7 20 ms ahead, under THR + P of its own 75 ms period)
    thr_plus_period = timing.thr_ticks(10) + 10 * MS
    plan = [
        (60, -15 * MS, None),
        (10, -14 * MS, None),
        (100, -20 * MS, None),
        (10, -17 * MS, None),
        (60, -(thr_plus_period + 4), None),
        (10, MS, None),
        (75, -15 * MS, None),
        (10, -3 * MS, -5 * MS),
        (10, -MS // 2, None),
    ]
    sc = Scenario(rng, period_ms=plan[0][0])
    start = run_plan(sc, rng, plan)
    check_plan(sc, plan, start, "period_cut")
    return sc


# edge, period of its armed epoch, period copied at it, that epoch ahead before and after the
# step (ms), and its moves back
PERIOD_CUT_STEPS = [
    (1, 60, 10, 15.0, 15.0, 0),
    (3, 60, 10, 15.0, 15.0, 0),
    (5, 60, 10, 14.25, 14.2, 0),
    (7, 12, 10, 3.0, 13.6, 0),
    (8, 10, 13, 0.5, 33.1, 2),
]


def period_cut_step(rng):
    # a period copied together with a time step at an edge before the boundary of its own
    # epoch: cuts from 60 to 10 ms with steps of 0, +852 and +1,584 ticks, 12 to 10 ms with
    # -871,402 ticks, and 10 to 13 ms with -2,670,010 ticks
    plan = [
        (60, -15 * MS - MS // 2, None),
        (10, -14 * MS, 0),
        (60, -15 * MS, None),
        (10, -14 * MS, 852),
        (60, -1_166_220, None),
        (10, -14 * MS, 1_584),
        (12, -4 * MS, None),
        (10, -MS // 2, -871_402),
        (13, MS, -2_670_010),
        (10, -MS // 2, None),
    ]
    sc = Scenario(rng, period_ms=plan[0][0])
    reached = {}

    def at_edge(sc, edge):
        ahead = timing.diff48(sc.model.boundary, sc.model.tick(edge + 1))
        before = timing.diff48(sc.model.boundary, sc.edges[-1].values[0])
        reached[len(sc.edges)] = (before, ahead, sc.model.armed_pending(edge + 1))
    sc.at_edge = at_edge
    start = run_plan(sc, rng, plan)

    # each case must keep its distances, and the period copied at the edge would move it
    # otherwise
    for edge, own, new, before_ms, after_ms, moves in PERIOD_CUT_STEPS:
        before, ahead, armed = reached[edge]
        if plan[edge - 1][0] != own or plan[edge][0] != new or not armed or \
                abs(before - before_ms * MS) >= MS // 20 or abs(ahead - after_ms * MS) >= MS // 20:
            raise SystemExit(f"period_cut_step: edge {edge} leaves its epoch {before} ticks "
                             f"ahead before the step and {ahead} after it, armed {armed}")
        if armed_moves(ahead, own) != moves or ahead < timing.thr_ticks(new) or \
                armed_moves(ahead, new) * new == moves * own:
            raise SystemExit(f"period_cut_step: edge {edge} does not tell the two periods apart")
    check_plan(sc, plan, start, "period_cut_step")
    return sc


RANDOM_EDGE_CLASSES = ("cut_kept", "cut_near", "longer_early", "change_late", "early_skipped",
                       "armed_back_negative", "checked_back", "checked_ahead", "moved_armed",
                       "moved_checked", "step_cut_kept", "step_cut_back", "step_longer_back",
                       "step_change_small_back", "step_change_small_ahead",
                       "step_change_large_back", "step_change_large_ahead")
RANDOM_EDGE_REQUIRED = ("cut_kept", "longer_early", "change_late", "early_skipped",
                        "armed_back_negative", "checked_back", "checked_ahead", "moved_armed",
                        "moved_checked", "step_cut_kept", "step_cut_back", "step_longer_back",
                        "step_change_small_back", "step_change_small_ahead",
                        "step_change_large_back", "step_change_large_ahead")
SMALL_STEP = 5_000


def edge_aims(rng, ahead, current, period):
    """(class, step) pairs for an edge whose boundary lies ahead ticks away when it fires, at
    which period is copied in place of current. A step of None arms no step."""
    ticks = period * MS
    new = timing.thr_ticks(period) + ticks
    own = timing.thr_ticks(current) + current * MS
    aims = []
    if ahead <= 0:
        # late: the boundary under check moved back after the step, or skipped ahead
        aims.append(("moved_checked", ahead - 1 - rng.randint(new, new + 2 * ticks)))
        aims.append(("checked_ahead", rng.randint(1, 3 * ticks)))
        if period != current:
            aims.append(("change_late", None))
        return aims
    aims.append(("early_skipped", ahead - 1 - rng.randint(0, timing.thr_ticks(period) - 1)))
    if period == current:
        return aims
    if period < current and ahead - 1 >= new:
        aims.append(("cut_kept", None))
    if period > current:
        aims.append(("longer_early", None))
    # armed epochs left between THR + P of the new period and of their own, or moved back by
    # their own period once to three times
    if new < own:
        aims.append(("step_cut_kept", ahead - 1 - rng.randint(new, own - 1)))
    moved = ahead - 1 - rng.randint(own, own + 3 * current * MS - 1)
    aims.append(("step_cut_back" if period < current else "step_longer_back", moved))
    aims.append(("step_change_small_back", -rng.randint(1, SMALL_STEP)))
    aims.append(("step_change_small_ahead", rng.randint(0, SMALL_STEP)))
    aims.append(("step_change_large_back", -rng.randint(SMALL_STEP + 1, 3 * ticks)))
    aims.append(("step_change_large_ahead", rng.randint(SMALL_STEP + 1, 3 * ticks)))
    return aims


def random_edges(rng):
    # edges early and late on their boundary, period changes either way, steps of either sign
    short = [10, 10, 11, 12, 13]
    long = [40, 55, 60, 75, 100]
    sc = Scenario(rng, period_ms=rng.choice(long))
    sc.disc_delay = lambda epoch: rng.choice([rng.randint(20, 500), rng.randint(500, 20_000)])
    classes = Counter()
    pending_change = {}
    chosen = dict(period=sc.model.act_period)

    def reached(name):
        if name == "moved_checked":
            return sc.model.moves_back["checked"]
        return classes[name]

    def disc_value(epoch):
        # the result of epoch k sets pulse k+1, whose period is the one chosen for edge k
        period = chosen["period"]
        quarter = timing.QUARTER_PER_MS * period
        pick = rng.random()
        if period >= 55 and pick < 0.6:
            # early enough for a cut to 10 ms to leave the epoch THR + P ahead
            ticks = -rng.randint(quarter * 9 // 10, quarter * 5 // 4)
        elif pick < 0.55:
            ticks = -rng.randint(quarter // 2, quarter * 5 // 4)
        elif pick < 0.75:
            ticks = rng.randint(-quarter // 2, quarter // 2)
        else:
            ticks = rng.randint(quarter // 4, quarter * 5 // 4)
        ticks += Fraction(rng.getrandbits(32), 1 << 32)
        rate = random_rate(rng, 2) if rng.random() < 0.3 else 0
        return ticks_to_bias(ticks), rate, int(rng.random() < 0.1)
    sc.disc_value = disc_value

    def before_edge(sc, edge):
        model = sc.model
        current = model.act_period
        if current >= 55 and rng.random() < 0.7:
            period = rng.choice([10, 10, 10, 11, 12])
        elif current >= 40 and rng.random() < 0.6:
            period = rng.choice(short)
        else:
            period = rng.choice(long if rng.random() < 0.5 else short)
        sc.shadow(max(model.clock, edge - rng.randint(1, MS)), "period", period)
        pending_change[edge] = (current, period)
        chosen["period"] = period
        # half of the edges aim at the class reached least so far among those this edge can
        # reach, and the rest draw a step, or none, at random
        ahead = timing.diff48(model.boundary, model.tick(edge))
        aims = edge_aims(rng, ahead, current, period)
        if aims and rng.random() < 0.5:
            counts = [(reached(name), step) for name, step in aims]
            fewest = min(count for count, _ in counts)
            step = rng.choice([step for count, step in counts if count == fewest])
        elif rng.random() < 0.4:
            ticks = period * MS
            pick = rng.random()
            if pick < 0.4:
                step = -rng.randint(ticks // 2, 3 * ticks)
            elif pick < 0.5:
                step = -rng.randint(1, SMALL_STEP)
            elif pick < 0.85:
                step = rng.randint(ticks // 4, 3 * ticks)
            else:
                step = rng.randint(1, SMALL_STEP)
        else:
            step = None
        if step is not None:
            sc.arm_step(edge, step)
    sc.before_edge = before_edge

    def at_edge(sc, edge):
        # the state just after the edge, in the new time scale
        model = sc.model
        old, new = pending_change.pop(edge, (model.act_period, model.act_period))
        step = None
        if model.step_clock == edge:
            step = timing.signed(model.shadow_at("step", edge), 32)
        ahead = timing.diff48(model.boundary, model.tick(edge + 1))
        far = ahead >= model.thr() + model.period_ticks()
        if model.armed_pending(edge + 1):
            far_own = ahead >= model.armed_thr() + model.armed_period_ticks()
            if step is None:
                if new < old:
                    classes["cut_kept" if far else "cut_near"] += 1
                elif new > old:
                    classes["longer_early"] += 1
                return
            if new != old:
                size = "small" if abs(step) <= SMALL_STEP else "large"
                classes[f"step_change_{size}_{'back' if step < 0 else 'ahead'}"] += 1
            if ahead < model.thr():
                classes["early_skipped"] += 1
                return
            if far_own:
                classes["armed_back_negative"] += 1
            if new < old and far_own:
                classes["step_cut_back"] += 1
            elif new < old and far:
                # the copied period would move it, its own does not
                classes["step_cut_kept"] += 1
            elif new > old and far_own:
                classes["step_longer_back"] += 1
        else:
            if new != old:
                classes["change_late"] += 1
            if step is not None:
                classes["checked_back" if step < 0 else "checked_ahead"] += 1
    sc.at_edge = at_edge
    sc.start()
    sc.go(45).finish()
    classes["moved_armed"] = sc.model.moves_back["armed"]
    classes["moved_checked"] = sc.model.moves_back["checked"]
    sc.classes = classes
    return sc


SCENARIOS = {
    "offsets": offsets,
    "late_writes": late_writes,
    "cable_sign": cable_sign,
    "steps_10ms": steps_10ms,
    "early_edge_step": early_edge_step,
    "steps_1s": steps_1s,
    "periods": periods,
    "widths": widths,
    "resets": resets,
    "cadence": cadence,
    "run_requests": run_requests,
    "late_posting": late_posting,
    "dropped_targets": dropped_targets,
    "half_ticks": half_ticks,
}

SCENARIO_ORDER = sorted(SCENARIOS) + ["width_period", "no_samples", "negative_steps",
                                       "period_cut", "random_edges", "period_cut_step"]

SCENARIOS.update({
    "no_samples": no_samples,
    "negative_steps": negative_steps,
    "width_period": width_period,
    "period_cut": period_cut,
    "random_edges": random_edges,
    "period_cut_step": period_cut_step,
})


def listed_test(out):
    """The +test= of the tests.list line named after the output folder, if any."""
    name = os.path.basename(os.path.normpath(out))
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb", "timing",
                        "tests.list")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and words[0] == name:
                tests = [word[len("+test="):] for word in words[5:] if word.startswith("+test=")]
                return tests[0] if tests else "fifo"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--only", action="append", default=[])
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    # a test of the list gets only its own files
    only = args.only or ([listed_test(args.out)] if listed_test(args.out) else [])
    wanted = lambda name: not only or name in only
    if wanted("spi"):
        spi_trace(random.Random(args.seed), os.path.join(args.out, "spi.trace"), 200_000)
    if wanted("fifo"):
        fifo_trace(random.Random(args.seed + 1), os.path.join(args.out, "fifo.trace"), 100_000)
    if only and "fifo_long" in only:
        fifo_trace(random.Random(args.seed + 1), os.path.join(args.out, "fifo.trace"), 30_000,
                   long_records=True)
    # seeds follow this order, so a scenario added at the end leaves the others unchanged
    for number, name in enumerate(SCENARIO_ORDER):
        if wanted(name):
            scenario = SCENARIOS[name](random.Random(args.seed * 100 + number))
            write_scenario(scenario, args.out, name)
            if hasattr(scenario, "classes"):
                write_classes(scenario.classes, args.out, name)


if __name__ == "__main__":
    main()
