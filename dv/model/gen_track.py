#!/usr/bin/env python3
"""Stimulus and expected results for the tracking bank testbench.

The scenario is the test name (the last part of --out, without the
track_, cmodel_ and csignal_ prefixes) unless --scenario is given.
"""
import argparse
import os
import sys

import numpy as np

from mwmodel import channel as bank_model
from mwmodel import signal

FRAME_BASE = 8

EV_START, EV_HO, EV_TXC, EV_AID, EV_ENABLE, EV_EPOCH = 1, 2, 3, 4, 5, 6
EV_CODE_WR, EV_CODE_RD, EV_UPD, EV_RESET, EV_HOLD, EV_ACQ_RD, EV_TICK_STEP = 7, 8, 9, 10, 11, 12, 13
EV_EXTRA = 14
EV_FORCE_ACK = 15
EV_SKIP = 16

OUT_KIND = dict(dump=0, start_err=1, deadline=2, overrun=3, ho_drop=4, latch=5, gen=6, running=7,
                txc_refuse=8, lagged=9)
M32 = (1 << 32) - 1
M48 = (1 << 48) - 1


class Run:
    def __init__(self, rng, samples_total, tick0):
        self.rng = rng
        self.count = samples_total
        self.tick0 = tick0
        self.events = {}
        self.trajectories = {}
        self.carr_words = {}
        self.code_words = {}
        self.skip_updates = set()
        self.update_delay = (40, 12000)
        self.update_jitter = 40
        self.samples = None
        self.dynamic = {}
        self.answer_seed = int(rng.integers(0, 1 << 31))
        self.code_plan = False
        self.second_pass = None
        self.steps = []

    def after(self, n, offset, clocks):
        n2, offset2 = divmod(offset + clocks, 5)
        return (n + n2, offset2)

    def clock_of(self, n, offset=0):
        return FRAME_BASE + 5 * n + offset

    def tick_at(self, clock):
        return (self.tick0 + clock + sum(d for c, d in self.steps if c <= clock)) & M48

    def tick_of(self, n, offset=0):
        return self.tick_at(self.clock_of(n, offset))

    def tick_step(self, n, offset, ticks):
        # the tick in this clock is the previous tick plus 1 + ticks
        self.steps.append((self.clock_of(n, offset), ticks))
        self.add(n, offset, EV_TICK_STEP, ticks & M48)

    def busy(self, n, offset, kind):
        # code writes and host reads share the address
        port = (EV_CODE_WR, EV_CODE_RD) if kind in (EV_CODE_WR, EV_CODE_RD) else (kind,)
        return any(k in port for table in (self.events, self.dynamic)
                   for k, _ in table.get((n, offset), []))

    def add(self, n, offset, kind, *args, dynamic=False, slide=False):
        # one transfer per port and clock
        while self.busy(n, offset, kind):
            if not slide:
                sys.exit(f"two events of kind {kind} in clock {n}.{offset}")
            n, offset = (n, offset + 1) if offset < 4 else (n + 1, 0)
        args = list(args) + [0] * (7 - len(args))
        table = self.dynamic if dynamic else self.events
        table.setdefault((n, offset), []).append((kind, [a & ((1 << 64) - 1) for a in args]))

    def start(self, n, offset, ch, carr, code, chip, frac, tx, start_tick, handover=False):
        self.add(n, offset, EV_HO if handover else EV_START, ch, carr, code, chip, frac, tx, start_tick)

    def code_write(self, n, offset, ch, words):
        for index, word in enumerate(words):
            slot, phase = divmod(offset + index, 5)
            self.add(n + slot, phase, EV_CODE_WR, 32 * ch + index, word, slide=True)

    def synthesize(self, trajectories, cn0_noise=True, threshold=1.0):
        self.noise_seed = int(self.rng.integers(1, 1 << 31))
        self.noise_sigma = 1.0 if cn0_noise else 0.0
        self.threshold = threshold
        if cn0_noise:
            self.samples = signal.synthesize(trajectories, 0, self.count, self.rng, 1.0, threshold)
        else:
            self.samples = signal.synthesize(trajectories, 0, self.count, self.rng, 0.0, threshold)

    # the model with a loop stand-in that answers every dump
    def execute(self):
        bank = bank_model.TrackBank()
        self.bank = bank
        self.dynamic = {}
        self.answer_rng = np.random.default_rng(self.answer_seed)
        out = []
        gens = [0] * bank_model.NCH
        running = [False] * bank_model.NCH
        lagged = [False] * bank_model.NCH
        reset_left = 0
        after_reset = False
        dump_counts = {}
        hold = 0
        held = {}
        deferred = {}
        last_used = None
        dumped_at = {}
        for n in range(self.count):
            if self.code_plan and n % 1500 == 700:
                self.plan_code_writes(n, bank)
            for offset in range(5):
                key = (n, offset)
                events = self.events.get(key, []) + self.dynamic.get(key, [])
                starts_now = deferred.pop(key, [])
                if reset_left > 0:
                    reset_left -= 1
                    if events:
                        sys.exit(f"event inside reset at {key}")
                    if reset_left == 0:
                        after_reset = True
                    continue
                if not events and not starts_now and offset != 0:
                    continue
                position = (n, offset)
                following = (n, offset + 1) if offset < 4 else (n + 1, 0)
                second = self.after(n, offset, 2)
                bank.clock = self.clock_of(n, offset)
                if after_reset:
                    gens = [ch.G for ch in bank.channels]
                    running = [ch.mode == bank_model.RUNNING for ch in bank.channels]
                    lagged = [ch.lagged for ch in bank.channels]
                    after_reset = False
                cleared = 0
                for kind, args in events:
                    if kind == EV_ENABLE:
                        cleared |= bank.set_enable(args[0], out, position)
                epoch = any(kind == EV_EPOCH for kind, _ in events)
                extra = [args[0] for kind, args in events if kind == EV_EXTRA]
                skip = any(kind == EV_SKIP for kind, _ in events)
                if extra and offset == 0:
                    sys.exit("extra sample in a sample clock")
                if skip and offset != 0:
                    sys.exit("sample left out outside a sample clock")
                if epoch and ((offset != 0 and not extra) or skip):
                    sys.exit("epoch strobe outside a sample clock")
                tick = self.tick_of(n, offset)

                # loop words and corrections of this clock count at a code epoch in it
                for kind, args in events:
                    if kind == EV_UPD:
                        bank.update(args[0], args[1], args[2], args[3])
                    elif kind == EV_TXC:
                        if not bank.txc(args[0], args[1], args[2]):
                            out.append(("txc_refuse", args[0], following))

                # records of clock c - 2 are checked and take effect now; no sample for the channel
                gens_before = [ch.G for ch in bank.channels]
                hosts = {record["ch"] for record in starts_now if record["source"] == "host"}
                decisions = []
                for record in starts_now:
                    ch = record["ch"]
                    # a record for a disabled channel, or above channel 11, is ignored before anything else
                    if ch >= bank_model.NCH or not (bank.enable >> ch) & 1:
                        continue
                    if record["source"] == "handover":
                        waiting_host = (ch < bank_model.NCH and
                                        bank.channels[ch].mode == bank_model.WAITING and
                                        bank.channels[ch].waiting_source == "host")
                        if ch in hosts or waiting_host:
                            out.append(("ho_drop", ch, following))
                            continue
                    decisions.append(record)
                for record in decisions:
                    # a host record that replaces a waiting handover drops it
                    channel = bank.channels[record["ch"]]
                    replacing = (record["source"] == "host" and channel.mode == bank_model.WAITING and
                                 channel.waiting_source == "handover")
                    taken = bank.start(record["ch"], record, record["tick"], out, following, record["source"])
                    if taken and replacing:
                        out.append(("ho_drop", record["ch"], following))
                bank.enable_clear(cleared)
                # an accepted start or an enable clear drops the pending dump, a held one included;
                # a dump whose sample was in the clock before never becomes pending and raises no
                # overrun
                for ch in [c.index for c in bank.channels if c.G != gens_before[c.index]]:
                    held.pop(ch, None)
                    if dumped_at.get(ch) == self.clock_of(n, offset) - 1:
                        out[:] = [item for item in out if not (item[0] in ("dump", "overrun") and
                                                               item[1] == ch and item[2] == following)]

                clock = self.clock_of(n, offset)
                if (offset == 0 and not skip) or extra:
                    data = int(self.samples[n]) if offset == 0 else extra[0]
                    produced = []
                    if last_used is not None and clock == last_used + 1:
                        # a sample right after a used sample is not used at all
                        bank.unused_sample(tick, epoch)
                    else:
                        # an acknowledge in the next clock meets a new dump of its channel
                        following_events = self.events.get(following, [])
                        acked = {args[0] for kind, args in following_events if kind == EV_FORCE_ACK}
                        off_cadence = last_used is not None and clock - last_used != 5
                        bank.sample(data, tick, epoch, produced, second, acked, off_cadence)
                        last_used = clock
                    for item in produced:
                        if item[0] != "dump":
                            out.append(item)
                            continue
                        ch = item[1]
                        channel = bank.channels[ch]
                        item[3]["init"] = (channel.init_carr, channel.init_code)
                        self.answer(n, ch, item[3]["gen"], dump_counts)
                        dumped_at[ch] = clock
                        if (hold >> ch) & 1:
                            # a held dump is replaced by the next; the pending bit rose with the first
                            if ch in held:
                                item = (item[0], ch, held[ch][2], item[3])
                            held[ch] = item
                        else:
                            out.append(item)
                            bank.ack(ch)
                    if epoch:
                        for ch in bank.channels:
                            out.append(("latch", ch.index, (n, offset), ch.latch + (bank.meas_tick,)))

                for kind, args in events:
                    if kind in (EV_START, EV_HO):
                        record = dict(ch=args[0], carr=args[1], code=args[2], chip=args[3], frac=args[4],
                                      tx=args[5], start_tick=args[6], tick=tick,
                                      source="handover" if kind == EV_HO else "host")
                        deferred.setdefault(second, []).append(record)
                for kind, args in events:
                    if kind == EV_AID:
                        bank.carr_aid = args[0] & M32
                        bank.code_aid = args[1] & M32
                        bank.aid_rem = args[2] & 0x7FF
                    elif kind == EV_CODE_WR:
                        bank.code_write(args[0], args[1] & M32)
                    elif kind in (EV_CODE_RD, EV_ACQ_RD):
                        args[1] = bank.read(args[0])
                    elif kind == EV_FORCE_ACK:
                        ch = args[0]
                        if dumped_at.get(ch) != self.clock_of(n, offset) - 1:
                            # the held dump is cleared unread
                            held.pop(ch, None)
                            bank.ack(ch)
                    elif kind == EV_HOLD:
                        for ch in list(held):
                            if not (args[0] >> ch) & 1:
                                out.append(held.pop(ch))
                                bank.ack(ch)
                        hold = args[0]
                    elif kind == EV_RESET:
                        bank.reset()
                        held = {}
                        deferred = {}
                        last_used = None
                        reset_left = args[0] - 1
                        if reset_left == 0:
                            after_reset = True
                bank.prev_enable = bank.enable
                if reset_left > 0 or after_reset:
                    continue
                for ch in bank.channels:
                    if ch.G != gens[ch.index]:
                        gens[ch.index] = ch.G
                        out.append(("gen", ch.index, following, (ch.G,)))
                    state = ch.mode == bank_model.RUNNING
                    if state != running[ch.index]:
                        running[ch.index] = state
                        out.append(("running", ch.index, following, (int(state),)))
                    if ch.lagged != lagged[ch.index]:
                        lagged[ch.index] = ch.lagged
                        out.append(("lagged", ch.index, following, (int(ch.lagged),)))
        return out

    def answer(self, n, ch, gen, dump_counts):
        count = dump_counts.get(ch, 0)
        dump_counts[ch] = count + 1
        if (ch, count) in self.skip_updates or ch not in self.carr_words:
            return
        rng = self.answer_rng
        low, high = self.update_delay
        delay = int(rng.integers(low, high))
        offset = int(rng.integers(0, 5))
        jitter = self.update_jitter
        carr = self.carr_words[ch] + int(rng.integers(-jitter, jitter + 1))
        code = self.code_words[ch] + int(rng.integers(-jitter // 4, jitter // 4 + 1))
        if n + delay < self.count:
            self.add(n + delay, offset, EV_UPD, ch, gen, carr, code, dynamic=True, slide=True)

    def plan_code_writes(self, n, bank):
        rng = self.answer_rng
        for ch in bank.channels:
            if ch.mode != bank_model.RUNNING or rng.random() < 0.5:
                continue
            word = bank_model.word_of(ch.K)
            for target in ((word + 3) % 32, (word - 3) % 32):
                value = int(rng.integers(0, 1 << 32))
                address = 32 * ch.index + target
                # a read of the same word close by would see either value
                if any(kind in (EV_CODE_RD, EV_ACQ_RD) and args[0] == address
                       for near in range(n - 10, n + 40) for offset in range(5)
                       for kind, args in self.events.get((near, offset), [])):
                    continue
                self.add(n + int(rng.integers(1, 20)), int(rng.integers(0, 5)), EV_CODE_WR,
                         32 * ch.index + target, value, dynamic=True, slide=True)

    def write(self, directory, out):
        os.makedirs(directory, exist_ok=True)
        with open(os.path.join(directory, "samples.hex"), "w") as handle:
            handle.write(f"{self.count} {self.tick0:x}\n")
            handle.write("\n".join(f"{int(v):x}" for v in self.samples))
            handle.write("\n")
        merged = {}
        for table in (self.events, self.dynamic):
            for key, items in table.items():
                merged.setdefault(key, []).extend(items)
        with open(os.path.join(directory, "events.txt"), "w") as handle:
            for key in sorted(merged):
                for kind, args in merged[key]:
                    handle.write(f"{key[0]} {key[1]} {kind} " + " ".join(f"{a:x}" for a in args) + "\n")
        with open(os.path.join(directory, "signal.txt"), "w") as handle:
            handle.write(f"{self.noise_seed} {self.noise_sigma:.17g} {self.threshold:.17g}\n")
            for index, trajectory in enumerate(self.trajectories.values()):
                values = [trajectory.chip0, signal.CHIP_RATE + trajectory.code_doppler,
                          trajectory.code_doppler_rate, trajectory.carrier_phase0,
                          trajectory.if_freq + trajectory.doppler, trajectory.doppler_rate,
                          trajectory.cn0_dbhz]
                handle.write(f"{index} {trajectory.prn} " + " ".join(f"{v:.17g}" for v in values) + "\n")
        with open(os.path.join(directory, "expected.txt"), "w") as handle:
            for item in out:
                name, ch, position = item[0], item[1], item[2]
                values = [0] * 14
                if name == "dump":
                    dump = item[3]
                    values[:11] = [dump["gen"], dump["first"]] + dump["sums"] + [dump["tx"]] + list(dump["init"])
                elif name == "latch":
                    latch = item[3]
                    if latch[0]:
                        values[:7] = list(latch[:7])
                        values[8] = latch[7]
                    values[7] = latch[-1]
                elif name in ("gen", "running", "lagged"):
                    values[0] = item[3][0]
                handle.write(f"{position[0]} {position[1]} {OUT_KIND[name]} {ch} " +
                             " ".join(f"{v:x}" for v in values) + "\n")
        kinds = {}
        for item in out:
            kinds[item[0]] = kinds.get(item[0], 0) + 1
        print("expected:", ", ".join(f"{k} {v}" for k, v in sorted(kinds.items())))


def truth_start(run, ch, prn, n_start, chip_at_start, doppler, cn0=45.0, tx=None, frac_bits=None):
    """A trajectory whose code phase is chip_at_start at sample n_start, and a matching start."""
    t_start = n_start / signal.SAMPLE_RATE
    code_doppler = doppler / 1540.0
    chip0 = chip_at_start - (signal.CHIP_RATE + code_doppler) * t_start
    trajectory = signal.Trajectory(prn, chip0=chip0, doppler=doppler, cn0_dbhz=cn0,
                                   carrier_phase0=float(run.rng.random()))
    run.trajectories[ch] = trajectory
    run.carr_words[ch] = signal.carrier_word(doppler)
    run.code_words[ch] = signal.code_word(code_doppler)
    index, fraction = signal.chip_state(chip_at_start)
    if frac_bits is not None:
        fraction = frac_bits
    if tx is None:
        tx = int(run.rng.integers(0, 1 << 40))
    return dict(ch=ch, carr=run.carr_words[ch], code=run.code_words[ch], chip=index, frac=fraction,
                tx=tx, start_tick=run.tick_of(n_start), code_bits=signal.code_words(trajectory.code))


def random_channels(run, count, prn, n_start):
    """A trajectory and start of random chip and Doppler for each of channels 0 to count - 1, with
    its code written; prn and n_start give the first value and the step from channel to channel."""
    specs = []
    for ch in range(count):
        spec = truth_start(run, ch, prn[0] + prn[1] * ch, n_start[0] + n_start[1] * ch,
                           float(run.rng.uniform(0, 1023)), float(run.rng.uniform(-3000, 3000)))
        run.code_write(2 + 7 * ch, 0, ch, spec["code_bits"])
        specs.append(spec)
    return specs


def launch(run, spec, n_record, offset=0, handover=False):
    run.start(n_record, offset, spec["ch"], spec["carr"], spec["code"], spec["chip"], spec["frac"],
              spec["tx"], spec["start_tick"], handover)


def epochs(run, first, spacing, jitter=0):
    n = first
    while n < run.count - 10:
        run.add(n, 0, EV_EPOCH)
        n += spacing + (int(run.rng.integers(0, jitter)) if jitter else 0)


# scenarios
def scenario_basic(run):
    prns = [3, 11, 19, 24, 31]
    specs = []
    run.add(0, 1, EV_ENABLE, 0xFFF)
    for ch in range(5):
        spec = truth_start(run, ch, prns[ch], 300 + 37 * ch, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-4000, 4000)))
        run.code_write(1 + 8 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 100 + 8 * ch, 2)
        specs.append(spec)
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 2000, 6100, 400)
    return run


def scenario_wrap(run):
    """Starts around the code wrap and around word boundaries, with dither on every position."""
    chips = [1022, 1021, 1020, 0, 31, 32, 991, 992, 1019, 63, 95, 960]
    run.add(0, 1, EV_ENABLE, 0xFFF)
    run.add(2, 0, EV_AID, 0x12345, 0x7, 1234)
    for ch in range(12):
        frac = int(run.rng.integers(0, 1 << 32))
        doppler = float(run.rng.uniform(-3000, 3000))
        spec = truth_start(run, ch, ch + 1, 400 + 3 * ch, chips[ch] + frac / 2 ** 32, doppler)
        run.code_write(3 + 7 * ch, ch % 5, ch, spec["code_bits"])
        launch(run, spec, 250 + 2 * ch, ch % 5)
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 401, 997, 300)
    return run


def scenario_lowdop(run):
    """Doppler below 200 Hz, where the replica would sit on the sample grid without dither."""
    run.add(0, 1, EV_ENABLE, 0x7)
    for ch, doppler in enumerate([0.0, 37.5, -180.0]):
        spec = truth_start(run, ch, 7 + ch, 500, float(run.rng.uniform(0, 1023)), doppler, cn0=48.0)
        if ch == 0:
            spec["frac"] = 0
            spec["code"] = 0x10000000
            spec["carr"] = 0x40000000
            run.carr_words[ch] = spec["carr"]
            run.code_words[ch] = spec["code"]
        run.code_write(3 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 200 + ch, 1 + ch)
    run.update_jitter = 3
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 500, 4001, 50)
    return run


def scenario_aid(run):
    """Aid changes at the first sample after aid_valid, and together with a word load."""
    run.add(0, 1, EV_ENABLE, 0x3)
    specs = []
    for ch in range(2):
        spec = truth_start(run, ch, 5 + ch, 300, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-2000, 2000)))
        run.code_write(3 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 150 + ch, 3)
        specs.append(spec)
    run.synthesize(list(run.trajectories.values()))
    # steps before, in and after sample clocks
    run.add(900, 4, EV_AID, 0x00001000, 0x00000002, 17)
    run.add(1800, 0, EV_AID, 0xFFFFF000, 0xFFFFFFFE, 1539)
    run.add(2700, 2, EV_AID, 0x7FFF, 0x0, 770)
    run.aid_at_load = True
    epochs(run, 901, 900)
    return run


def scenario_txc(run):
    """Transmit-epoch corrections: applied, replaced, stale, discarded by a restart."""
    run.add(0, 1, EV_ENABLE, 0x7)
    for ch in range(3):
        spec = truth_start(run, ch, 12 + ch, 300 + 5 * ch, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-1000, 1000)))
        run.code_write(3 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 150 + ch, 1)
    run.synthesize(list(run.trajectories.values()))
    # channel 0: one correction, then a replaced one; channel 1: wrong generation;
    # channel 2: a correction discarded by an enable clear
    run.add(700, 2, EV_TXC, 0, 1, 1234567)
    run.add(17500, 1, EV_TXC, 0, 1, (-5000) & M32)
    run.add(17600, 3, EV_TXC, 0, 1, (-81840 * 3 + 7) & M32)
    run.add(700, 4, EV_TXC, 1, 0, 999)
    run.add(800, 0, EV_TXC, 2, 1, 0x7FFFFFFF)
    run.add(900, 0, EV_ENABLE, 0x3)
    run.add(950, 0, EV_ENABLE, 0x7)
    epochs(run, 1000, 2500)
    return run


def scenario_txc_latch(run):
    """The latched correction flag: corrections taken between strobes, at the code epoch before a
    strobe and at the strobe's own code epoch, and a flag cleared by a restart, by an enable clear
    and by a strobe on a sample that is not used."""
    run.add(0, 1, EV_ENABLE, 0xF)
    specs = []
    for ch in range(4):
        spec = truth_start(run, ch, 4 + 6 * ch, 400 + 3 * ch, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-2500, 2500)))
        run.code_write(3 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 200 + 2 * ch, 1)
        specs.append(spec)
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 1500, 3001)

    windows = []

    def clear(low, high):
        # regular strobes leave the windows that must see none
        for key in [key for key in run.events if low <= key[0] <= high]:
            run.events[key] = [(kind, args) for kind, args in run.events[key] if kind != EV_EPOCH]

    def strobe(n, offset=0):
        if not run.busy(n, offset, EV_EPOCH):
            run.add(n, offset, EV_EPOCH)

    def pick(ends, reach, taken):
        for n in ends:
            if not any(n <= point <= n + reach for point in taken) and \
                    not any(low <= n + reach and n <= high for low, high in windows):
                return n
        sys.exit("txc_latch: no code epoch with a free window")

    def at_epochs(run, out):
        dumps = {}
        for item in out:
            if item[0] == "dump":
                dumps.setdefault(item[1], []).append(item[2][0])
        windows.clear()

        # channel 1: taken at the code epoch of a strobe, from a command in the strobe's own
        # clock; a command in the code epoch's clock waits for the next one, which a strobe also meets
        d = dumps[1]
        run.add(d[0] - 30, 3, EV_TXC, 1, 1, 12345)
        run.add(d[1], 0, EV_TXC, 1, 1, (-3) & M32)
        run.add(d[2], 1, EV_TXC, 1, 1, 77)
        fixed = [d[0], d[1], d[2], d[3]]
        for n in fixed:
            strobe(n)

        # channel 0: taken between strobes, taken at the code epoch one sample before a strobe, and
        # taken before a strobe on a sample that is not used
        d = dumps[0]
        run.add(d[0] - 40, 2, EV_TXC, 0, 1, 2500)
        run.add(d[1] - 40, 1, EV_TXC, 0, 1, (-700) & M32)
        strobe(d[1] + 1)
        fixed.append(d[1] + 1)
        n = pick(d[2:5], 31, fixed)
        run.add(n - 40, 3, EV_TXC, 0, 1, 81840 * 2)
        clear(n, n + 31)
        windows.append((n, n + 31))
        run.add(n + 30, 1, EV_EXTRA, 1)
        run.add(n + 30, 1, EV_EPOCH)

        # channel 2: a restart between the code epoch that took a correction and the next strobe
        d = dumps[2]
        spec = specs[2]
        run.add(d[0] - 40, 0, EV_TXC, 2, 1, (-9999) & M32)
        n = pick(d[1:4], 700, fixed)
        run.add(n - 40, 0, EV_TXC, 2, 1, 9999)
        clear(n, n + 700)
        windows.append((n, n + 700))
        run.start(n + 20, 1, 2, spec["carr"], spec["code"], spec["chip"], spec["frac"], spec["tx"],
                  run.tick_of(n + 600))
        strobe(n + 650)
        fixed.append(n + 650)

        # channel 3: an enable clear and a restart after a correction was taken
        d = dumps[3]
        spec = specs[3]
        run.add(d[0] - 40, 4, EV_TXC, 3, 1, 1)
        n = pick(d[1:4], 700, fixed)
        run.add(n - 40, 4, EV_TXC, 3, 1, 4242)
        clear(n, n + 700)
        windows.append((n, n + 700))
        run.add(n + 20, 2, EV_ENABLE, 0x7)
        run.add(n + 30, 2, EV_ENABLE, 0xF)
        run.start(n + 40, 3, 3, spec["carr"], spec["code"], spec["chip"], spec["frac"], spec["tx"],
                  run.tick_of(n + 600))
        strobe(n + 650)

    run.second_pass = at_epochs
    return run


def scenario_restart(run):
    """Restart on a new satellite without stale words, start errors and handover drops."""
    run.add(0, 1, EV_ENABLE, 0xFFF)
    a = truth_start(run, 0, 1, 300, 100.5, 2500.0)
    run.code_write(2, 0, 0, a["code_bits"])
    launch(run, a, 100, 0)
    b = truth_start(run, 1, 2, 400, 700.25, -1500.0)
    run.code_write(12, 0, 1, b["code_bits"])
    launch(run, b, 120, 0)
    # start tick in the past, and one 63 ticks ahead
    run.start(140, 2, 2, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(139, 0))
    run.start(141, 3, 3, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(141, 3) + 63)
    # start record to a channel whose enable is low: ignored without an event
    run.add(142, 0, EV_ENABLE, 0xFFF & ~(1 << 4))
    run.start(143, 1, 4, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(200, 0))
    # a handover beside that host record is still dropped; alone, or above channel 11, it is ignored
    run.start(143, 1, 4, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(210, 0), handover=True)
    run.start(142, 2, 4, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(220, 0), handover=True)
    run.start(145, 2, 14, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(230, 0), handover=True)
    # a host record rejected for its start tick still drops a handover of the same clock
    run.start(146, 0, 11, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(100, 0))
    run.start(146, 0, 11, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(5000, 0), handover=True)
    run.add(144, 0, EV_ENABLE, 0xFFF)
    # handover and host start in one clock, and a handover while a host start waits
    run.start(150, 0, 5, 0x40000000, 0x10000000, 9, 0, 1000, run.tick_of(900, 0))
    run.start(150, 0, 5, 0x40000100, 0x10000010, 9, 0, 2000, run.tick_of(901, 0), handover=True)
    run.start(160, 0, 5, 0x40000200, 0x10000020, 9, 0, 3000, run.tick_of(902, 0), handover=True)
    run.code_write(20, 0, 5, a["code_bits"])
    # a handover that is taken, then replaced by a later handover
    run.start(170, 0, 6, 0x40000300, 0x10000030, 1010, 5, 4000, run.tick_of(3000, 0), handover=True)
    run.start(175, 2, 6, 0x40000400, 0x10000040, 1011, 6, 5000, run.tick_of(3100, 0), handover=True)
    run.code_write(25, 0, 6, b["code_bits"])
    # channel numbers above 11 are ignored without an event
    run.start(180, 0, 13, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(900, 0))
    run.add(180, 1, EV_UPD, 14, 0, 0x1, 0x2)
    run.add(180, 2, EV_TXC, 15, 0, 5)
    # a host record replaces one still waiting; 64 ticks ahead is accepted
    run.start(182, 0, 7, 0x40000500, 0x10000050, 100, 0, 6000, run.tick_of(2000, 0))
    run.start(186, 1, 7, 0x40000600, 0x10000060, 101, 0, 7000, run.tick_of(2100, 0))
    run.start(188, 2, 8, 0x40000700, 0x10000070, 102, 0, 8000, run.tick_of(188, 2) + 64)
    run.code_write(30, 0, 7, a["code_bits"])
    run.code_write(40, 0, 8, b["code_bits"])
    # half the tick range ahead is in the past; one tick less waits
    run.start(190, 0, 9, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(190, 0) + (1 << 47))
    run.start(191, 0, 10, 0x40000000, 0x10000000, 5, 0, 1000, run.tick_of(191, 0) + (1 << 47) - 1)

    # channel 0 moves to a new satellite just after its second dump; the old update is in flight
    n_restart = 300 + 2 * 16368 + 3000
    new_prn = 17
    c = truth_start(run, 0, new_prn, n_restart + 600, 200.75, -3200.0)
    run.code_write(n_restart - 40, 0, 0, c["code_bits"])
    run.add(n_restart, 2, EV_UPD, 0, 1, 0x50000000, 0x10000100)
    launch(run, c, n_restart, 4)
    run.add(n_restart + 1, 0, EV_UPD, 0, 1, 0x50000000, 0x10000100)
    run.add(n_restart + 300, 3, EV_UPD, 0, 1, 0x50000000, 0x10000100)

    # channel 1: enable clear and a restart of the same satellite
    n_clear = 300 + 16368 + 9000
    run.add(n_clear, 2, EV_ENABLE, 0xFFF & ~2)
    run.add(n_clear + 2, 0, EV_UPD, 1, 1, 0x60000000, 0x10000200)
    run.add(n_clear + 20, 0, EV_ENABLE, 0xFFF)
    d = truth_start(run, 1, 2, n_clear + 400, 10.0, -1500.0)
    launch(run, d, n_clear + 30, 1)

    # one missed update on channel 1's first generation
    run.skip_updates.add((1, 0))
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 301, 3001, 500)
    return run


def scenario_coderam(run):
    """Host code writes while channels track, and host reads under arbiter load."""
    run.add(0, 1, EV_ENABLE, 0xFFF)
    specs = []
    for ch in range(12):
        spec = truth_start(run, ch, 20 + ch, 300 + ch, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-3000, 3000)))
        run.code_write(2 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 180 + ch, ch % 5)
        specs.append(spec)
    run.synthesize(list(run.trajectories.values()))
    # the model knows each channel's word position; write words far ahead of or behind it
    run.code_plan = True
    epochs(run, 1500, 4000)
    for n in range(400, run.count - 100, 733):
        offset = int(run.rng.integers(0, 5))
        run.add(n, offset, EV_CODE_RD, int(run.rng.integers(0, 384)), 0)
        run.add(n + int(run.rng.integers(0, 2)), offset, EV_ACQ_RD, int(run.rng.integers(0, 384)), 0)
    return run


def scenario_reset(run):
    """Reset in mid traffic, and a start and a code write in the first clock after it."""
    run.add(0, 1, EV_ENABLE, 0x3)
    a = truth_start(run, 0, 9, 300, 500.0, 1200.0)
    run.code_write(2, 0, 0, a["code_bits"])
    launch(run, a, 100, 0)
    b = truth_start(run, 1, 10, 320, 1000.0, -700.0)
    run.code_write(12, 0, 1, b["code_bits"])
    launch(run, b, 110, 0)
    run.add(2000, 0, EV_AID, 0x100, 0x1, 5)
    n_reset = 300 + 16368 + 5000
    run.add(n_reset, 2, EV_RESET, 7)
    # reset ends after clock (n_reset, 2) + 6, which is (n_reset + 1, 3); first clock is (n_reset + 1, 4)
    run.add(n_reset + 1, 4, EV_ENABLE, 0x3)
    c = truth_start(run, 0, 9, n_reset + 200, 77.0, 1200.0)
    run.code_write(n_reset + 1, 4, 0, a["code_bits"])
    run.start(n_reset + 12, 1, 0, c["carr"], c["code"], c["chip"], c["frac"], c["tx"], c["start_tick"])
    run.code_write(n_reset + 10, 0, 1, b["code_bits"])
    # channel 2's code was never written: it reads as zero and the channel tracks an all-zero code
    run.add(n_reset + 2, 3, EV_ENABLE, 0x7)
    run.start(n_reset + 20, 2, 2, 0x40000000, 0x10000000, 1000, 0x12345678, 777, run.tick_of(n_reset + 90))
    run.add(n_reset + 25, 1, EV_CODE_RD, 32 * 2 + 5, 0)
    run.add(n_reset + 25, 1, EV_ACQ_RD, 32 * 3 + 31, 0)
    # a host read held high until its data, then one in the clock after
    run.add(n_reset + 26, 1, EV_CODE_RD, 32 * 1 + 3, 0, 1)
    run.add(n_reset + 40, 2, EV_CODE_RD, 32 * 1 + 4, 0, 1)
    d = truth_start(run, 1, 10, n_reset + 400, 1000.0, -700.0)
    launch(run, d, n_reset + 30, 1)
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 301, 2999, 300)
    return run


def scenario_reset_sample(run):
    """A sample and a code aid remainder in the first clock after a reset, and a sample in the clock
    after it: the first sample is used and the second is not. The remainder is half the divisor, so
    a change of which sample is used moves every second code aid carry of the channels started
    later."""
    n_reset = 40
    run.add(n_reset, 2, EV_RESET, 7)
    # the reset ends with clock (n_reset + 1, 3), and the sample clock (n_reset + 2, 0) follows the
    # first clock after it
    run.add(n_reset + 1, 4, EV_EXTRA, 3)
    run.add(n_reset + 1, 4, EV_AID, 0x0, 0x0, 770)
    run.add(n_reset + 1, 4, EV_ENABLE, 0x3)
    for ch in range(2):
        spec = truth_start(run, ch, 21 + 4 * ch, 400 + ch, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-2000, 2000)))
        run.code_write(n_reset + 3 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 200 + 2 * ch, 1)
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 700, 1999)
    return run

def scenario_overrun(run):
    """A dump left pending is replaced by the next one, with an overrun event."""
    run.add(0, 1, EV_ENABLE, 0x3)
    for ch in range(2):
        spec = truth_start(run, ch, 25 + ch, 300 + ch, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-2000, 2000)))
        run.code_write(3 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 150 + ch, 2)
    run.add(200, 0, EV_HOLD, 0x2)
    run.add(300 + 2 * 16368 + 4000, 3, EV_HOLD, 0x0)
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 1000, 5000)
    return run


def scenario_meet(run):
    """Requests that meet on one channel in one clock or at one sample."""
    run.add(0, 1, EV_ENABLE, 0x3F)
    specs = []
    for ch in range(6):
        spec = truth_start(run, ch, 1 + 5 * ch, 300 + 2 * ch, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-2000, 2000)))
        run.code_write(3 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 150 + ch, 2)
        specs.append(spec)
    # an epoch strobe at channel 5's start sample latches the record's state
    run.add(310, 0, EV_EPOCH)
    run.add(900, 0, EV_EPOCH)

    def at_epochs(run, out):
        dumps = {}
        for item in out:
            if item[0] == "dump":
                dumps.setdefault(item[1], []).append(item[2][0])
        # channel 0: a loop update in the clock of its code epoch counts at it, one a clock later waits
        s = dumps[0][1]
        run.add(s, 0, EV_UPD, 0, 1, 0x40001234, 0x10000123)
        s = dumps[0][2]
        run.add(s, 1, EV_UPD, 0, 1, 0x40001434, 0x10000133)
        # channel 1: a correction in the clock of a code epoch's sample applies at it, and replaces
        # one of the clock before; one in the code epoch's own clock waits for the next
        s = dumps[1][0]
        run.add(s, 0, EV_TXC, 1, 1, 4321)
        s = dumps[1][1]
        run.add(s - 1, 4, EV_TXC, 1, 1, 98765)
        run.add(s, 0, EV_TXC, 1, 1, (-55) & M32)
        run.add(s, 1, EV_TXC, 1, 1, 321)
        # channel 2: an epoch strobe at its code epoch sample sees the state before the sample
        run.add(dumps[2][1], 0, EV_EPOCH)
        # channel 3: updates from the record's clock to the one where the new generation shows;
        # only the last, with the new generation, survives the restart
        s = dumps[3][1] + 100
        run.add(s, 1, EV_UPD, 3, 1, 0x45000000, 0x10100000)
        run.add(s, 3, EV_UPD, 3, 2, 0x45000100, 0x10100100)
        run.add(s, 3, EV_TXC, 3, 1, 1000)
        run.add(s, 4, EV_TXC, 3, 1, 2000)
        run.add(s, 4, EV_UPD, 3, 2, 0x40000100, 0x10000100)
        spec = specs[3]
        run.start(s, 1, 3, spec["carr"], spec["code"], spec["chip"], spec["frac"], spec["tx"],
                  run.tick_of(s + 400))
        # channel 4: a correction and a restart in one clock
        s = dumps[4][1] + 200
        run.add(s, 2, EV_TXC, 4, 1, 777777)
        spec = specs[4]
        run.start(s, 2, 4, spec["carr"], spec["code"], spec["chip"], spec["frac"], spec["tx"],
                  run.tick_of(s + 300))
        # channel 5: an enable clear in the clock of a start drops the start
        s = dumps[5][1] + 300
        run.add(s, 3, EV_ENABLE, 0x1F)
        spec = specs[5]
        run.start(s, 3, 5, spec["carr"], spec["code"], spec["chip"], spec["frac"], spec["tx"],
                  run.tick_of(s + 300))
        run.add(s + 10, 0, EV_ENABLE, 0x3F)

    run.second_pass = at_epochs
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 3000, 7001)
    return run


def scenario_hostmeet(run):
    """Host starts that meet a handover waiting for its start tick on the same channel."""
    run.add(0, 1, EV_ENABLE, 0xFFF)
    words = (0x40000000, 0x10000000)
    # channel 0: host start one clock after the handover replaces it at once, and drops it
    run.start(100, 0, 0, *words, 11, 0, 1000, run.tick_of(400, 0), handover=True)
    run.start(100, 1, 0, *words, 12, 0, 1100, run.tick_of(420, 0))
    # channel 1: host start two clocks after the handover, channel 2: well before its start tick
    run.start(110, 0, 1, *words, 21, 0, 2000, run.tick_of(430, 0), handover=True)
    run.start(110, 2, 1, *words, 22, 0, 2100, run.tick_of(440, 0))
    run.start(120, 0, 2, *words, 31, 0, 3000, run.tick_of(450, 0), handover=True)
    run.start(180, 0, 2, *words, 32, 0, 3100, run.tick_of(460, 0))
    # channel 3: a host start rejected for its start tick leaves the handover waiting
    run.start(130, 0, 3, *words, 41, 0, 4000, run.tick_of(470, 0), handover=True)
    run.start(130, 1, 3, *words, 42, 0, 4100, run.tick_of(129, 0))
    # channel 4: a host start after the handover runs restarts the channel without a drop
    run.start(140, 0, 4, *words, 51, 0, 5000, run.tick_of(300, 0), handover=True)
    run.start(600, 0, 4, *words, 52, 0, 5100, run.tick_of(900, 0))
    # channel 5: a handover lost to an enable clear is not dropped again by a later host start
    run.start(150, 0, 5, *words, 61, 0, 6000, run.tick_of(480, 0), handover=True)
    run.add(170, 0, EV_ENABLE, 0xFFF & ~(1 << 5))
    run.add(175, 0, EV_ENABLE, 0xFFF)
    run.start(180, 1, 5, *words, 62, 0, 6100, run.tick_of(490, 0))
    # channels 6 and 7: host records decided in the start sample clock and in the clock after it
    run.start(160, 0, 6, *words, 71, 0, 7000, run.tick_of(260, 0), handover=True)
    run.start(259, 3, 6, *words, 72, 0, 7100, run.tick_of(500, 0))
    run.start(165, 0, 7, *words, 81, 0, 8000, run.tick_of(270, 0), handover=True)
    run.start(269, 4, 7, *words, 82, 0, 8100, run.tick_of(510, 0))
    # channel 8: a handover that replaces a waiting handover, then a host start drops the second
    run.start(190, 0, 8, *words, 91, 0, 9000, run.tick_of(520, 0), handover=True)
    run.start(195, 0, 8, *words, 92, 0, 9100, run.tick_of(530, 0), handover=True)
    run.start(200, 3, 8, *words, 93, 0, 9200, run.tick_of(540, 0))
    # channel 9: a host start waiting, then a handover dropped, then the host start runs
    run.start(205, 0, 9, *words, 101, 0, 10000, run.tick_of(550, 0))
    run.start(206, 0, 9, *words, 102, 0, 10100, run.tick_of(560, 0), handover=True)
    run.synthesize([])
    epochs(run, 1000, 7001)
    return run


def scenario_step(run):
    """Time steps of the tick while records wait: a record keeps the start sample it was made for."""
    run.add(0, 1, EV_ENABLE, 0xFFF)
    specs = []
    for ch in range(6):
        spec = truth_start(run, ch, 2 + 5 * ch, 2000, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-1500, 1500)), cn0=55.0 if ch >= 4 else 45.0)
        run.code_write(3 + 7 * ch, 0, ch, spec["code_bits"])
        specs.append(spec)

    def record(n, offset, ch, start_tick, handover=False, spec=None):
        spec = spec or dict(carr=0x40000000 + 0x100 * ch, code=0x10000000 + 0x10 * ch, chip=37 * ch,
                            frac=0x1000 * ch, tx=1000 * ch)
        run.start(n, offset, ch, spec["carr"], spec["code"], spec["chip"], spec["frac"], spec["tx"],
                  start_tick, handover)

    # channels 0 to 3: records made before steps of either sign, with start ticks read
    # before or after them, and steps of one and two ticks while they wait
    record(300, 0, 0, run.tick_of(500, 0) + 7000, spec=specs[0])
    run.tick_step(400, 2, 6000)
    record(301, 0, 1, run.tick_of(420, 0), spec=specs[1])
    record(302, 0, 2, run.tick_of(470, 0), spec=specs[2])
    run.tick_step(450, 1, -2000)
    record(303, 0, 3, run.tick_of(700, 0) + 2, spec=specs[3])
    run.tick_step(700, 3, 1)
    run.tick_step(701, 1, 2)

    # a host record (channel 4) and a handover (channel 5) wait through a forward and a
    # backward step and start at sample 2000, where their signals are
    record(310, 0, 4, specs[4]["start_tick"], spec=specs[4])
    record(312, 0, 5, specs[5]["start_tick"], handover=True, spec=specs[5])
    run.tick_step(1000, 2, 4000)
    run.tick_step(1500, 4, -3000)

    # steps while a record is checked: strobe in the record's clock, one and two clocks
    # later, and one clock before (the record is then on the new scale)
    for ch, strobe, ticks in ((6, 0, 2500), (7, 1, -1500), (8, 2, 700), (9, -1, 900)):
        n = 600 + 20 * (ch - 6)
        event = run.after(n, 0, strobe + 1)
        run.tick_step(event[0], event[1], ticks)
        record(n, 0, ch, run.tick_of(n, 0) + 5 * 200 + 2, handover=ch % 2 == 1)

    # steps in the clocks just before the start sample
    record(700, 0, 10, run.tick_of(700, 0) + 5 * 150)
    run.tick_step(849, 3, 50)
    record(702, 0, 11, run.tick_of(702, 0) + 5 * 170, handover=True)
    run.tick_step(872, 0, -60)
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 402, 2001)
    run.step_starts = {4: 2000, 5: 2000, 6: 801, 7: 821, 8: 841, 9: 861, 10: 850, 11: 872}
    return run


def scenario_cadence(run):
    """Samples off the five-clock cadence: two clocks or more apart they count, one clock apart the
    second is not used, also with an epoch strobe."""
    run.add(0, 1, EV_ENABLE, 0x7)
    for ch in range(3):
        spec = truth_start(run, ch, 14 + ch, 400 + ch, float(run.rng.uniform(0, 1023)),
                           float(run.rng.uniform(-2000, 2000)))
        run.code_write(3 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 200 + 2 * ch, 1)
    run.synthesize(list(run.trajectories.values()))
    for n in range(600, run.count - 20, 97):
        choice = int(run.rng.integers(0, 4))
        data = int(run.rng.integers(0, 4))
        if choice == 0:
            run.add(n, 1, EV_EXTRA, data)
        elif choice == 1:
            run.add(n, 2, EV_EXTRA, data)
        elif choice == 2:
            run.add(n, 3, EV_EXTRA, data)
        else:
            run.add(n, 4, EV_EXTRA, data)
    # epoch strobes on some unused and some extra used samples
    for key, items in list(run.events.items()):
        if any(kind == EV_EXTRA for kind, _ in items) and key[0] % 5 == 0:
            run.add(key[0], key[1], EV_EPOCH)
    epochs(run, 700, 1999)
    return run


def scenario_lagged(run):
    """Samples off the five-clock cadence: early, late and missing used samples, close samples and
    late start samples, with starts, enable clears and epoch strobes around them."""
    run.add(0, 1, EV_ENABLE, 0x3F)
    specs = random_channels(run, 6, (4, 5), (400, 13))
    for ch in range(4):
        launch(run, specs[ch], 200 + 2 * ch, ch)
    run.add(700, 0, EV_EPOCH)

    def restart(n_record, offset, ch, start_tick):
        launch(run, dict(specs[ch], start_tick=start_tick), n_record, offset)

    def restart_all(n, channels=range(6)):
        for ch in channels:
            restart(n + 3 * ch, ch % 5, ch, run.tick_of(n + 200 + ch))
        run.add(n + 300, 0, EV_EPOCH)

    def skip(first, count):
        for n in range(first, first + count):
            run.add(n, 0, EV_SKIP)

    # an early used sample marks every running channel, also at its own epoch strobe; a rejected
    # start leaves the flag set
    run.add(1000, 2, EV_EXTRA, 1)
    run.add(1000, 2, EV_EPOCH)
    run.add(1100, 0, EV_EPOCH)
    run.start(1150, 0, 0, specs[0]["carr"], specs[0]["code"], 5, 0, 1000, run.tick_of(1149, 0))
    restart_all(1200)

    # nine clocks, then six
    skip(2000, 2)
    run.add(2000, 4, EV_EXTRA, 1)
    run.add(2002, 0, EV_EPOCH)
    restart_all(2100)

    # ten clocks, with the epoch strobe on the sample after the gap
    skip(3000, 1)
    run.add(3001, 0, EV_EPOCH)
    run.add(3100, 0, EV_EPOCH)
    restart_all(3200)

    # a longer gap: a start tick inside it makes a late start sample, and the sample after it marks
    # a restart accepted in it, whose start sample it is, and a record waiting past it
    restart(4990, 2, 4, run.tick_of(5005))
    skip(5000, 20)
    restart(5003, 1, 1, run.tick_of(5020))
    restart(5004, 3, 5, run.tick_of(5040))
    run.add(5020, 0, EV_EPOCH)
    run.add(5100, 0, EV_EPOCH)

    # an enable clear and a restart bring channels back
    run.add(6000, 2, EV_ENABLE, 0x3F & ~(1 << 2))
    run.add(6010, 0, EV_ENABLE, 0x3F)
    restart(6020, 1, 2, run.tick_of(6300))
    restart(6030, 4, 3, run.tick_of(6200))
    run.add(6400, 0, EV_EPOCH)

    # a close sample marks every running channel but one whose start takes effect in its clock,
    # which also clears that channel's flag; a close sample with an epoch strobe latches none
    restart(6999, 4, 0, run.tick_of(7300))
    run.add(7000, 1, EV_EXTRA, 2)
    run.add(7100, 0, EV_EPOCH)
    restart_all(7200)
    run.add(7600, 4, EV_EXTRA, 3)
    run.add(7601, 0, EV_EPOCH)

    # a channel whose start sample is the used sample before a close sample is marked by it
    for ch in range(6):
        restart(8000 + 3 * ch, ch % 5, ch, run.tick_of(8200 + ch))
    run.add(8205, 1, EV_EXTRA, 1)
    run.add(8300, 0, EV_EPOCH)

    # start samples five and four clocks after their start ticks, after a missing slot
    restart_all(9000)
    restart(9900, 1, 2, run.tick_of(10000))
    restart(9903, 2, 3, run.tick_of(10000) + 1)
    skip(10000, 1)
    run.add(10001, 0, EV_EPOCH)
    run.add(10100, 0, EV_EPOCH)

    # past the first dumps: a gap in whose sample clock a start takes effect on one channel and
    # the enable of another is cleared
    restart_all(11000)
    skip(20000, 3)
    restart(20002, 3, 3, run.tick_of(20200))
    run.add(20003, 0, EV_ENABLE, 0x3F & ~(1 << 4))
    run.add(20003, 0, EV_EPOCH)
    run.add(20010, 0, EV_ENABLE, 0x3F)
    run.add(20300, 0, EV_EPOCH)
    run.synthesize(list(run.trajectories.values()))
    return run


def scenario_early_start(run):
    """A sample one clock early in the slot of a start tick, with the samples going on five clocks
    apart from it and no channel running: the waiting channels are marked by it, except one whose
    start takes effect in its clock, and channels started later for the new slots are not."""
    n_early = 2000
    run.add(0, 1, EV_ENABLE, 0xF)
    specs = random_channels(run, 4, (6, 5), (n_early, 100))

    def record(n, offset, ch, start_tick, handover=False):
        launch(run, dict(specs[ch], start_tick=start_tick), n, offset, handover)

    # channel 0 for the early sample's own slot, channel 3 by a handover for a slot after it
    record(n_early - 400, 1, 0, run.tick_of(n_early))
    record(n_early - 300, 3, 3, run.tick_of(n_early + 100), handover=True)

    # channel 2 waits, and its next record takes effect in the early sample's clock
    record(n_early - 200, 2, 2, run.tick_of(n_early + 3000))
    record(n_early - 1, 2, 2, run.tick_of(n_early + 199, 4))

    # channel 1 is started after it, for the new slots
    record(n_early + 20, 1, 1, run.tick_of(n_early + 299, 4))
    run.synthesize(list(run.trajectories.values()))

    # every sample from the early one on comes a clock ahead of its slot
    for n in range(n_early, run.count):
        run.add(n, 0, EV_SKIP)
        run.add(n - 1, 4, EV_EXTRA, int(run.samples[n]))

    # strobes at the start samples of channels 0 and 3 and later; the testbench reads the
    # latches of one strobe for 14 clocks, so none at the early sample itself
    run.add(1500, 0, EV_EPOCH)
    for n in (n_early + 1, n_early + 101, n_early + 500, n_early + 1500, n_early + 3000):
        run.add(n - 1, 4, EV_EPOCH)
    return run


def scenario_wait_marks(run):
    """Waiting channels marked by an ignored sample, a late sample and a gap, a start sample that
    is late within its own slot, and starts that take effect in the clock of such a sample or
    while the channel is idle."""
    run.add(0, 1, EV_ENABLE, 0x7F)
    specs = random_channels(run, 7, (3, 4), (1200, 500))

    def record(n, offset, ch, start_tick):
        launch(run, dict(specs[ch], start_tick=start_tick), n, offset)

    # an ignored sample, a late sample and the one after it, and a gap
    run.add(1000, 1, EV_EXTRA, 2)
    run.add(2000, 0, EV_SKIP)
    run.add(2000, 1, EV_EXTRA, 1)
    run.add(3000, 0, EV_SKIP)

    # channels 0 to 2 wait across one of them each
    record(800, 1, 0, run.tick_of(1200))
    record(1800, 2, 1, run.tick_of(2200))
    record(2800, 3, 2, run.tick_of(3200))

    # channel 3 starts at the late sample itself
    record(1900, 0, 3, run.tick_of(2000))
    run.add(2000, 1, EV_EPOCH)

    # channels 4 and 5 wait, and their next records take effect in the clocks of the ignored and
    # the late sample; the sample after the late one is still off the slots
    record(700, 0, 4, run.tick_of(4000))
    record(999, 4, 4, run.tick_of(1300))
    record(1700, 0, 5, run.tick_of(4000))
    record(1999, 4, 5, run.tick_of(2300))

    # channel 6 is idle through all three and started after them
    record(3010, 0, 6, run.tick_of(3500))
    run.synthesize(list(run.trajectories.values()))
    for n in (1100, 1500, 2500, 3600, 4500, 5500):
        run.add(n, 0, EV_EPOCH)
    return run


def scenario_ackmeet(run):
    """An acknowledge in the clock after a new dump's sample keeps the bit set with no overrun;
    one at another time clears a held dump unread."""
    run.add(0, 1, EV_ENABLE, 0x1)
    spec = truth_start(run, 0, 8, 300, float(run.rng.uniform(0, 1023)), float(run.rng.uniform(-2000, 2000)))
    run.code_write(3, 0, 0, spec["code_bits"])
    launch(run, spec, 150, 1)
    run.add(200, 0, EV_HOLD, 0x1)

    def acks(run, out):
        dumps = [item[2][0] for item in out if item[0] == "dump"]
        # the dumps are held, so only the replacing ones show in the first pass
        first = [item[2][0] for item in out if item[0] == "overrun"]
        s1 = first[0]
        run.add(s1, 1, EV_FORCE_ACK, 0)
        run.add(s1 + 3000, 2, EV_HOLD, 0x0)
        run.add(s1 + 16368 + 500, 3, EV_HOLD, 0x1)
        run.add(s1 + 2 * 16368 + 4000, 4, EV_FORCE_ACK, 0)
        run.add(s1 + 2 * 16368 + 9000, 0, EV_HOLD, 0x0)

    run.second_pass = acks
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 1000, 5000)
    return run


def scenario_long(run):
    """Twelve periods at Doppler below 200 Hz on four channels, with loop words at every dump."""
    run.add(0, 1, EV_ENABLE, 0xF)
    for ch, doppler in enumerate((-150.0, -20.0, 60.0, 190.0)):
        spec = truth_start(run, ch, 3 + 7 * ch, 400 + 11 * ch, float(run.rng.uniform(0, 1023)), doppler)
        run.code_write(3 + 7 * ch, 0, ch, spec["code_bits"])
        launch(run, spec, 250 + 2 * ch, ch)
    run.update_jitter = 3
    run.add(5000, 2, EV_AID, 0x2A, 0x0, 700)
    run.synthesize(list(run.trajectories.values()))
    epochs(run, 1000, 997)
    return run


SCENARIOS = dict(long=(scenario_long, 12 * 16368 + 600),
                 lagged=(scenario_lagged, 2 * 16368),
                 early_start=(scenario_early_start, 5600),
                 wait_marks=(scenario_wait_marks, 6000),
                 ackmeet=(scenario_ackmeet, 4 * 16368),
                 cadence=(scenario_cadence, 2 * 16368 + 500),
                 step=(scenario_step, 2 * 16368),
                 overrun=(scenario_overrun, 3 * 16368 + 400),
                 meet=(scenario_meet, 4 * 16368 + 400),
                 hostmeet=(scenario_hostmeet, 2 * 16368 + 800),
                 basic=(scenario_basic, 3 * 16368 + 800),
                 wrap=(scenario_wrap, 2 * 16368 + 2500),
                 lowdop=(scenario_lowdop, 4 * 16368 + 600),
                 aid=(scenario_aid, 3 * 16368 + 400),
                 txc=(scenario_txc, 3 * 16368 + 500),
                 txc_latch=(scenario_txc_latch, 5 * 16368 + 500),
                 restart=(scenario_restart, 4 * 16368 + 3000),
                 coderam=(scenario_coderam, 2 * 16368 + 400),
                 reset=(scenario_reset, 2 * 16368 + 6500),
                 reset_sample=(scenario_reset_sample, 2 * 16368 + 500))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--scenario")
    args = parser.parse_args()
    name = args.scenario or os.path.basename(os.path.normpath(args.out))
    for prefix in ("track_", "cmodel_", "csignal_"):
        if name.startswith(prefix):
            name = name[len(prefix):]
    name = name.split("_seed")[0]
    if name not in SCENARIOS:
        sys.exit(f"unknown scenario {name}")
    signal.check_codes()
    builder, count = SCENARIOS[name]
    rng = np.random.default_rng(args.seed)
    tick0 = int(rng.integers(1 << 20, 1 << 47))
    run = Run(rng, count, tick0)
    builder(run)
    out = run.execute()
    if name == "wrap":
        # every replica position must meet the code wrap and a word boundary
        for chip in (1022, 0, 31, 32, 991, 992):
            for h in range(-1, 3):
                if not run.bank.positions.get((chip, h)):
                    sys.exit(f"wrap scenario missed chip {chip} with dither position {h}")
    if run.second_pass is not None:
        run.second_pass(run, out)
        out = run.execute()
    if getattr(run, "aid_at_load", False):
        dumps = [item for item in out if item[0] == "dump"]
        first = [item for item in dumps if item[1] == 0][1][2][0]
        second = [item for item in dumps if item[1] == 1][2][2][0]
        run.add(first, 0, EV_AID, 0x00000800, 0x00000001, 1000)
        run.add(second, 3, EV_AID, 0xFFFFFE00, 0x0, 3)
        out = run.execute()
    if name == "step":
        # every record starts at the sample it was made for, and the two on real signals lock
        for ch, n_start in run.step_starts.items():
            rises = [item[2] for item in out if item[0] == "running" and item[1] == ch and item[3][0]]
            if not rises or rises[0] != (n_start, 1):
                sys.exit(f"step: channel {ch} starts at {rises[:1]}, not at sample {n_start}")
        for ch in (4, 5):
            power = [0, 0, 0]
            for item in [item for item in out if item[0] == "dump" and item[1] == ch][:10]:
                sums = [v - (1 << 18) if v >= 1 << 17 else v for v in item[3]["sums"]]
                for k in range(3):
                    power[k] += sums[2 * k] ** 2 + sums[2 * k + 1] ** 2
            if not power[1] > 2 * max(power[0], power[2]):
                sys.exit(f"step: channel {ch} early, prompt, late power {power}")
    if name == "txc_latch":
        # the flag must be seen both set and clear on every channel
        for ch in range(4):
            flags = {item[3][7] for item in out if item[0] == "latch" and item[1] == ch and item[3][0]}
            if flags != {0, 1}:
                sys.exit(f"txc_latch: channel {ch} shows flags {sorted(flags)} only")
    run.write(args.out, out)


if __name__ == "__main__":
    main()
