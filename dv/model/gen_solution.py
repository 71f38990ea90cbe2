#!/usr/bin/env python3
import argparse
import os
import random
import zlib

from mwmodel.fixed import hex_word, mask, signed, wrap
from mwmodel.solution import NCH, Latch, Prediction, Solution, predicted_range

TICKS_PER_MS = 81840
CODE_Q = TICKS_PER_MS << 32
CHIP_Q = 80 << 32
NS = 81.84e6 * 1e-9 * 2 ** 32


def ticks_q(nanoseconds):
    return int(round(nanoseconds * NS))


class Bench:
    """Writes one vector file and steps the solution model alongside it."""

    def __init__(self, path, rng):
        self.handle = open(path, "w")
        self.rng = rng
        self.model = Solution()
        self.enable = 0
        self.lock = 0
        self.gens = [0] * NCH
        self.weights = [1] * NCH
        self.single = 0
        self.single_ch = 0
        self.thresh = 0
        self.slew = 0
        self.holdover = 0
        self.latches = [Latch() for _ in range(NCH)]
        self.deferred = []
        self.tick = 0x100000000
        self.preds = [None] * NCH
        self.recent = []
        self.wrapped_now = set()
        self.pending_step = None

    def line(self, *words):
        if words[0] in ("P", "C", "D", "W", "R", "E", "y", "Y"):
            # a commit is copied at an epoch only when two clocks or more lie between them
            clocks = int(words[1], 16) if words[0] == "W" else (1 << 20 if words[0] in "yY" else 1)
            for item in self.recent:
                item[1] += clocks
            for ch, age in self.recent:
                if age >= 2:
                    self.model.commit(ch)
            self.recent = [item for item in self.recent if item[1] < 2]
            self.wrapped_now = set()
            if self.pending_step is not None:
                self.model.time_step(self.pending_step)
                self.pending_step = None
        self.handle.write(" ".join(str(word) for word in words) + "\n")

    def close(self):
        self.handle.close()

    # inputs
    def channels(self, enable=None, lock=None, gens=None, in_solve=False):
        """in_solve: the change falls after the latch_done clock of the epoch being set up,
        so its wraps act after that epoch's copies; they are returned."""
        wraps = set()
        if enable is not None:
            self.enable = enable
        if lock is not None:
            self.lock = lock
        if gens is not None:
            for c in range(NCH):
                if gens[c] < self.gens[c]:
                    wraps.add(c)
                    if not in_solve:
                        self.model.generation_wrap(c)
                        self.wrapped_now.add(c)
            self.gens = list(gens)
        packed = sum((g & 15) << (4 * c) for c, g in enumerate(self.gens))
        self.line("K", hex_word(self.enable, 12), hex_word(self.lock, 12), hex_word(packed, 48))
        return wraps

    def weight(self, ch, value):
        self.weights[ch] = value
        self.line("Q", hex_word(ch, 4), hex_word(value, 16))

    def config(self, single=None, single_ch=None, thresh=None, slew=None, holdover=None):
        if single is not None:
            self.single = single
        if single_ch is not None:
            self.single_ch = single_ch
        if thresh is not None:
            self.thresh = thresh
        if slew is not None:
            self.slew = slew
        if holdover is not None:
            if holdover and not self.holdover:
                self.model.holdover_rise()
            self.holdover = holdover
        self.line("G", self.single, hex_word(self.single_ch, 4), hex_word(self.thresh, 32),
                  hex_word(self.slew, 32), self.holdover)
        if holdover is not None:
            # the mark is a register: let it settle before any latch_done
            self.idle(1)

    def latch(self, ch, latch):
        self.latches[ch] = latch
        self.line("M", hex_word(ch, 4), latch.valid, hex_word(latch.gen, 4), hex_word(latch.chip, 10),
                  hex_word(latch.frac, 32), hex_word(latch.tx_tick, 48), hex_word(latch.carr_cyc, 32),
                  hex_word(latch.carr_phase, 32), latch.txc)

    def write(self, ch, field, data):
        self.line("P", hex_word(ch, 4), field, hex_word(data, 32))
        self.model.write(ch, field, data)

    def predict(self, ch, c0, c1, c2, tref):
        for field, data in ((0, c0 & mask(32)), (1, (c0 >> 32) & mask(32)), (2, c1), (3, c2),
                            (4, tref & mask(32)), (5, (tref >> 32) & mask(16))):
            self.write(ch, field, data)

    def commit(self, ch, gap=2):
        """A commit; in the epoch_stb clock or the one before it waits one more epoch."""
        self.line("C", hex_word(ch, 4))
        self.recent.append([ch, 0])
        if gap:
            self.line("W", hex_word(gap, 8))

    def edge(self, step=None, single=None, single_ch=None):
        if single is not None or single_ch is not None:
            self.config(single=single, single_ch=single_ch)
        self.line("D", 1 if step is not None else 0, hex_word(step or 0, 32))
        self.model.edge(self.single, self.single_ch)
        # a step in the clock before latch_done belongs to that epoch's solve
        self.pending_step = step

    def idle(self, clocks):
        self.line("W", hex_word(clocks, 16))

    def reset(self, clocks=3):
        self.line("R", hex_word(clocks, 8))
        self.pending_step = None
        self.model.reset()
        self.deferred = []
        self.recent = []
        self.wrapped_now = set()

    def epoch(self, tick=None, commit_ch=None, edge=False, step=None, stb_step=None, mid_step=None,
              done_step=None, reset_after=None, gens_after=None):
        """One epoch. stb_step is a step in the epoch_stb clock, step one in the
        latch_done clock, mid_step (delay, D) one during the solve and done_step
        one in the sol_done clock. gens_after are generations that change in the clock
        after latch_done, before any channel is read."""
        if tick is not None:
            self.tick = tick
        step_sum = 0
        if stb_step is not None:
            self.edge(step=stb_step)
        self.deferred = [ch for ch, _ in self.recent]
        self.recent = []
        wraps_at_start = set(self.wrapped_now)
        copy_gens = list(self.gens)
        if self.pending_step is not None:
            step_sum += self.pending_step
            self.pending_step = None
        self.line("E", hex_word(self.tick, 48), int(commit_ch is not None),
                  hex_word(commit_ch or 0, 4), int(edge or step is not None),
                  int(step is not None), hex_word(step or 0, 32))
        if step is not None:
            step_sum += step
        wraps_after = set()
        if gens_after is not None:
            wraps_after = self.channels(gens=gens_after, in_solve=True)
        if reset_after is not None:
            self.idle(reset_after)
            self.reset()
            return None
        deferred = self.deferred
        self.deferred = []
        if mid_step is not None:
            self.idle(mid_step[0])
            self.line("D", 1, hex_word(mid_step[1], 32))
            step_sum += mid_step[1]
        out = self.model.epoch(self.tick, self.latches, self.enable, self.lock, copy_gens,
                               self.weights, self.thresh, self.slew, step_sum, read_gens=self.gens,
                               wraps_at_start=wraps_at_start, wraps_after_copy=wraps_after)
        # an edge in the latch_done clock or during the solve counts for the next epoch
        if edge or step is not None or mid_step is not None:
            self.model.edge(self.single, self.single_ch)
        for ch in deferred:
            self.model.commit(ch)
        if commit_ch is not None:
            self.model.commit(commit_ch)
        if done_step is not None:
            self.line("y", 1, hex_word(done_step, 32))
            self.model.edge(self.single, self.single_ch)
            self.model.time_step(done_step)
        else:
            self.line("Y")
        self.line("X", out["valid"], hex_word(out["bias"], 64), hex_word(out["raw"], 64),
                  hex_word(out["toffs"], 64), hex_word(out["used"], 12), hex_word(out["count"], 4),
                  hex_word(out["tick"], 48))
        for c in range(NCH):
            self.line("V", hex_word(c, 4), hex_word(self.model.residual[c], 64),
                      self.model.status[c])
        self.line("Z", hex_word(self.model.committed(self.gens), 12))
        return out

    # satellites
    def satellite_latch(self, ch, residual, valid=1, txc=0):
        """Latch of channel ch whose residual against its prediction is residual."""
        staged = self.preds[ch]
        rho = predicted_range(self.tick, staged) if staged is not None else 0
        pr = signed(rho + residual, 64)
        total = (self.tick << 32) - pr
        period = total // CODE_Q
        rem = total - period * CODE_Q
        chip = rem // CHIP_Q
        frac = (rem - chip * CHIP_Q) // 80
        latch = Latch(valid=valid, gen=self.gens[ch], chip=chip, frac=frac,
                      tx_tick=wrap(period * TICKS_PER_MS, 48),
                      carr_cyc=self.rng.getrandbits(32), carr_phase=self.rng.getrandbits(32),
                      txc=txc)
        self.latch(ch, latch)

    def satellite_prediction(self, ch, tref=None, spread=True):
        pred = Prediction()
        pred.c0 = ticks_q(self.rng.uniform(67e6, 86e6))
        pred.c1 = wrap(self.rng.randint(-900_000_000, 900_000_000), 32) if spread else 0
        pred.c2 = wrap(self.rng.randint(-2_000_000, 2_000_000), 32) if spread else 0
        pred.tref = wrap(self.tick + (self.rng.randint(-2_000_000_000, 2_000_000_000)
                                      if tref is None else tref), 48)
        self.preds[ch] = pred
        self.predict(ch, pred.c0, pred.c1, pred.c2, pred.tref)
        return pred


def open_bench(out, name, seed):
    return Bench(os.path.join(out, name + ".vec"), random.Random(seed * 7919 + zlib.crc32(name.encode())))


def start(bench, channels, period_ms=1000):
    bench.reset()
    bench.config(single=0, single_ch=0, thresh=0, slew=0, holdover=0)
    bench.channels(enable=channels, lock=channels, gens=[0] * NCH)
    for ch in range(NCH):
        bench.weight(ch, 1)
        if (channels >> ch) & 1:
            bench.satellite_prediction(ch)
            bench.commit(ch)
    bench.period = period_ms * TICKS_PER_MS


def advance(bench, jitter=True):
    bench.tick = wrap(bench.tick + bench.period + (bench.rng.randint(0, 4) if jitter else 0), 48)


def scenario_random(out, seed):
    bench = open_bench(out, "sol_random", seed)
    rng = bench.rng
    start(bench, mask(12))
    bias_ns = rng.uniform(-2000, 2000)
    for k in range(1000):
        advance(bench)
        bias_ns += rng.gauss(0, 3)
        # host and channel events
        roll = rng.random()
        if roll < 0.05:
            ch = rng.randrange(NCH)
            gens = list(bench.gens)
            gens[ch] = (gens[ch] + 1) & 15
            bench.channels(gens=gens)
            if rng.random() < 0.7:
                bench.satellite_prediction(ch)
                bench.commit(ch, gap=rng.choice([0, 1, 1]))
        elif roll < 0.10:
            bench.channels(enable=rng.getrandbits(12) | rng.getrandbits(12),
                           lock=rng.getrandbits(12) | rng.getrandbits(12))
        elif roll < 0.15:
            bench.weight(rng.randrange(NCH), rng.choice([0, 1, 2, 100, 65535, rng.getrandbits(16)]))
        elif roll < 0.20:
            bench.config(thresh=rng.choice([0, 0x10000, 0x4000, 0x80000, rng.getrandbits(24)]),
                         slew=rng.choice([0, 0x100, 0x10000, rng.getrandbits(20)]))
        elif roll < 0.24:
            bench.edge(single=rng.getrandbits(1), single_ch=rng.randrange(16))
        elif roll < 0.27:
            bench.edge(step=rng.randint(-5000, 5000))
        elif roll < 0.30:
            bench.config(holdover=1 - bench.holdover)
        elif roll < 0.33:
            ch = rng.randrange(NCH)
            bench.satellite_prediction(ch, tref=rng.choice([None, 1 << 40, -(1 << 33)]))
            bench.commit(ch, gap=rng.choice([0, 1]))
        for ch in range(NCH):
            error = rng.gauss(0, 5)
            if rng.random() < 0.08:
                error += rng.choice([-1, 1]) * rng.uniform(50, 5000)
            bench.satellite_latch(ch, ticks_q(bias_ns + error), valid=int(rng.random() > 0.05),
                                  txc=int(rng.random() < 0.02))
        kind = rng.random()
        if kind < 0.05:
            bench.epoch(reset_after=rng.randint(1, 300))
            if rng.random() < 0.4:
                # latch_done in the first clock after reset, with nothing committed
                bench.epoch()
                advance(bench)
            bench.config(single=0, single_ch=0)
            for ch in range(NCH):
                if bench.preds[ch] is not None:
                    bench.satellite_prediction(ch)
                    bench.commit(ch, gap=0 if ch == 0 else 1)
        elif kind < 0.10:
            bench.epoch(step=rng.randint(-3000, 3000))
        elif kind < 0.15:
            bench.epoch(stb_step=rng.randint(-3000, 3000))
        elif kind < 0.20:
            # the chapter sets no shortest solve, so a step meant for the solve comes
            # while the twelve channels are still being read
            bench.epoch(mid_step=(rng.randint(1, 11), rng.randint(-3000, 3000)))
        elif kind < 0.23:
            ch = rng.randrange(NCH)
            bench.epoch(commit_ch=ch)

        else:
            bench.epoch()
    bench.close()


def exact_latch(bench, ch, pr, valid=1, gen=None, txc=0):
    """Latch whose pseudorange is exactly pr (a multiple of 16, in 32.32)."""
    assert pr % 16 == 0
    inverse = pow(5, -1, 1 << 28)
    frac = ((-pr // 16) * inverse) % (1 << 28)
    frac += bench.rng.randrange(16) << 28
    whole = (pr + 80 * frac) >> 32
    assert (whole << 32) - 80 * frac == pr
    chip = bench.rng.randrange(1023)
    tx_tick = wrap(bench.tick - whole - 80 * chip, 48)
    bench.latch(ch, Latch(valid=valid, gen=bench.gens[ch] if gen is None else gen, chip=chip,
                          frac=frac, tx_tick=tx_tick, carr_cyc=bench.rng.getrandbits(32),
                          carr_phase=bench.rng.getrandbits(32), txc=txc))


class Sky:
    """Satellites with flat predictions (c1 = c2 = 0) and exact residuals."""

    def __init__(self, bench):
        self.bench = bench
        self.c0 = {}

    def predict(self, ch, commit=True, gap=2):
        c0 = (self.bench.rng.randint(67_000_000, 86_000_000) * 82) << 16
        self.c0[ch] = c0
        self.bench.predict(ch, c0, 0, 0, wrap(self.bench.tick, 48))
        if commit:
            self.bench.commit(ch, gap=gap)

    def measure(self, residuals, valid=None, corrected=()):
        """residuals: channel -> residual in 2^-16 tick; corrected: channels whose
        transmit-epoch tick was corrected since their last latch."""
        for ch, residual in residuals.items():
            exact_latch(self.bench, ch, self.c0[ch] + (residual << 16),
                        valid=1 if valid is None else valid, txc=int(ch in corrected))


def ns16(nanoseconds):
    return int(round(nanoseconds * 1e-9 * 81.84e6 * 2 ** 16))


def scenario_outliers(out, seed):
    bench = open_bench(out, "sol_outliers", seed)
    sky = Sky(bench)
    start(bench, 0)
    bench.channels(enable=mask(12), lock=mask(12))
    for ch in range(NCH):
        sky.predict(ch)
    threshold = ns16(50.0)
    bench.config(thresh=threshold, slew=ns16(1.0))
    cases = [
        {0: 100, 1: 200, 2: -300, 3: 150, 4: ns16(400)},
        {0: 0, 1: 1000, 2: 2000, 3: 1000 + threshold + 1},
        {0: 0, 1: 1000, 2: 2000, 3: 1000 + threshold + 2},
        {0: 0, 1: 2 * threshold + 10, 2: 2 * threshold + 20, 3: 3 * threshold},
        {0: 5, 1: -(1 << 40)},
        {0: 5, 1: 6, 2: 7 + threshold, 3: 6 - threshold, 4: 6, 5: 6},
        {ch: 77 for ch in range(NCH)},
        {ch: (ch - 6) * threshold // 3 for ch in range(NCH)},
        {0: 1, 1: 1 + 2 * threshold + 2, 2: 1 - 2 * threshold - 2},
    ]
    for residuals in cases:
        for enabled in (mask(12), 0b1011, 0b111):
            advance(bench, jitter=False)
            chosen = {ch: r for ch, r in residuals.items() if (enabled >> ch) & 1}
            bench.channels(enable=enabled, lock=enabled)
            sky.measure(chosen)
            bench.epoch()
    bench.config(thresh=0)
    advance(bench)
    sky.measure(cases[0])
    bench.channels(enable=0b11111, lock=0b11111)
    bench.epoch()
    for weights in ((1, 2, 3, 4, 5), (0, 65535, 1, 0, 7), (65535,) * 5):
        for ch, weight in enumerate(weights):
            bench.weight(ch, weight)
        bench.config(thresh=threshold)
        advance(bench)
        sky.measure(cases[0])
        bench.epoch()
    bench.close()


def scenario_set_change(out, seed):
    """A satellite leaves and joins the set, single-satellite takeover."""
    bench = open_bench(out, "sol_set_change", seed)
    sky = Sky(bench)
    start(bench, 0)
    limit = ns16(1.0)
    bench.config(thresh=ns16(100.0), slew=limit)
    bench.channels(enable=0b111, lock=0b111)
    for ch in range(4):
        sky.predict(ch)
    bias = ns16(3.0)
    errors = {0: ns16(12.0), 1: 0, 2: ns16(-3.0), 3: ns16(7.0)}

    def run(channels, epochs, check=True):
        bench.channels(enable=channels, lock=channels)
        for _ in range(epochs):
            advance(bench)
            sky.measure({ch: bias + errors[ch] for ch in range(4) if (channels >> ch) & 1})
            bench.epoch()
            if check:
                bench.line("J", hex_word(limit << 16, 64), 0)

    run(0b111, 3, check=False)
    run(0b110, 30)
    run(0b1110, 30)
    run(0b1111, 30)
    bench.weight(3, 9)
    run(0b1101, 30)
    run(0b1000, 30)
    # single satellite on channel 2, then channel 3 takes over at a pulse
    bench.edge(single=1, single_ch=2)
    run(0b1100, 30)
    bench.edge(single=1, single_ch=3)
    run(0b1100, 30)
    # the designated satellite sets and another is designated
    bench.edge(single=1, single_ch=1)
    run(0b0010, 30)
    # holdover: the first valid epoch after it is a set change with no common satellite
    bench.config(holdover=1)
    bench.config(holdover=0)
    errors[1] = ns16(-9.0)
    run(0b0010, 30)
    bench.edge(single=0, single_ch=0)
    run(0b1111, 30)
    bench.close()


def scenario_weight_change(out, seed):
    """Weights changed on used channels with the set unchanged: +12, 0 and -3 ns at
    weights 1, 1, 1, then the first channel's weight to 4, then two weights at once."""
    bench = open_bench(out, "sol_weight_change", seed)
    sky = Sky(bench)
    start(bench, 0)
    limit = ns16(1.0)
    bench.config(thresh=ns16(100.0), slew=limit)
    bench.channels(enable=0b111, lock=0b111)
    for ch in range(3):
        sky.predict(ch)
    errors = {0: ns16(15.0), 1: ns16(3.0), 2: 0}

    def run(epochs):
        for _ in range(epochs):
            advance(bench)
            sky.measure(errors)
            bench.epoch()
            bench.line("J", hex_word(limit << 16, 64), 0)

    advance(bench)
    sky.measure(errors)
    bench.epoch()
    run(5)
    bench.weight(0, 4)
    run(10)
    bench.weight(1, 1000)
    bench.weight(2, 7)
    run(10)
    # a weight changed during an outage still counts at the next valid epoch
    advance(bench)
    sky.measure(errors, valid=0)
    bench.epoch()
    bench.weight(0, 1)
    advance(bench)
    sky.measure(errors, valid=0)
    bench.epoch()
    run(10)
    bench.close()


def scenario_tx_correction(out, seed):
    """Transmit-epoch corrections on used channels: the channel counts as newly added at
    the next valid epoch, also when the correction falls in an outage."""
    bench = open_bench(out, "sol_tx_correction", seed)
    sky = Sky(bench)
    start(bench, 0)
    limit = ns16(1.0)
    bench.config(thresh=0, slew=limit)
    bench.channels(enable=0b1111, lock=0b1111)
    for ch in range(4):
        sky.predict(ch)
    errors = {0: ns16(12.0), 1: 0, 2: ns16(-3.0), 3: ns16(5.0)}

    def run(epochs, corrected=(), valid=None, check=True):
        for epoch in range(epochs):
            advance(bench)
            sky.measure(errors, valid=valid, corrected=corrected if epoch == 0 else ())
            bench.epoch()
            if check:
                bench.line("J", hex_word(limit << 16, 64), 0)

    run(1, check=False)
    run(5)
    # the residual of channel 1 moves by the correction of -24,552 ticks
    errors[1] -= -24552 << 16
    run(10, corrected=(1,))
    # two channels corrected at once, one by a single tick
    errors[0] -= 1 << 16
    errors[3] -= 81840 << 16
    run(10, corrected=(0, 3))
    # a correction latched in an outage, with no flag at the next valid epoch
    errors[2] -= 500 << 16
    run(1, corrected=(2,), valid=0, check=False)
    run(10)
    # every used channel corrected: no common satellite is left
    for ch in range(4):
        errors[ch] -= 3 << 16
    run(10, corrected=(0, 1, 2, 3))
    bench.close()


def scenario_prediction_tick(out, seed):
    """A bias of 10 ms left uncorrected, with range rates of a few parts in 10^6: the
    prediction is evaluated at the tick less the kept raw bias, so every residual and
    the raw bias equal the bias."""
    bench = open_bench(out, "sol_prediction_tick", seed)
    start(bench, 0)
    bench.config(thresh=0, slew=0)
    bench.channels(enable=0b1111, lock=0b1111)
    bias = 10 * TICKS_PER_MS
    rates = [2.0e-6, 2.5e-6, -1.0e-6, 3.0e-6]
    for ch, rate in enumerate(rates):
        pred = Prediction()
        pred.c0 = ticks_q(bench.rng.uniform(67e6, 86e6))
        pred.c1 = wrap(int(round(rate * 2 ** 48)), 32)
        pred.c2 = 0
        pred.tref = wrap(bench.tick, 48)
        bench.preds[ch] = pred
        bench.predict(ch, pred.c0, pred.c1, pred.c2, pred.tref)
        bench.commit(ch)
    tolerance = 1 << 22
    for epoch in range(12):
        advance(bench)
        true_tick = wrap(bench.tick - bias, 48)
        for ch in range(4):
            pr = predicted_range(true_tick, bench.preds[ch]) + (bias << 32)
            exact_latch(bench, ch, pr - pr % 16)
        bench.epoch()
        if epoch > 0:
            # the first epoch has no kept raw bias yet
            bench.line("A", hex_word(bias << 32, 64), hex_word(tolerance, 64))
    bench.close()


def scenario_first_epoch(out, seed):
    """First valid epoch after reset with a 3 ms bias, then an outage."""
    bench = open_bench(out, "sol_first_epoch", seed)
    sky = Sky(bench)
    start(bench, 0)
    bench.config(thresh=ns16(100.0), slew=ns16(1.0))
    bench.channels(enable=0b1111, lock=0b1111)
    for ch in range(4):
        sky.predict(ch)
    bias = 3 * TICKS_PER_MS << 16

    def run(channels, epochs, valid=1):
        bench.channels(enable=channels, lock=channels)
        for _ in range(epochs):
            advance(bench)
            sky.measure({ch: bias + ch * 1000 for ch in range(4) if (channels >> ch) & 1},
                        valid=valid)
            bench.epoch()

    # an invalid epoch first, then the first valid one
    run(0b1111, 1, valid=0)
    run(0b1111, 3)
    # outage too short for holdover, with a time step inside it
    run(0, 3)
    bench.edge(step=-3 * TICKS_PER_MS)
    bias -= 3 * TICKS_PER_MS << 16
    run(0, 2)
    run(0b0110, 5)
    # reset in mid-traffic: the next first epoch again reports the whole bias
    bench.reset()
    bias = -7 * TICKS_PER_MS << 16
    for ch in range(4):
        sky.predict(ch)
    run(0b1111, 3)
    bench.close()


def scenario_channel_reuse(out, seed):
    """A channel restarted on another satellite, single-satellite mode."""
    bench = open_bench(out, "sol_channel_reuse", seed)
    sky = Sky(bench)
    start(bench, 0)
    limit = ns16(1.0)
    bench.config(thresh=0, slew=limit)
    bench.edge(single=1, single_ch=0)
    bench.channels(enable=0b1, lock=0b1)
    sky.predict(0)
    bias = ns16(40.0)

    def run(epochs, error, check=True):
        for _ in range(epochs):
            advance(bench)
            sky.measure({0: bias + error})
            bench.epoch()
            if check:
                bench.line("J", hex_word(limit << 16, 64), 0)

    run(3, 0, check=False)
    run(5, 0)
    # restart on satellite B, its prediction committed before the next epoch
    gens = list(bench.gens)
    gens[0] = (gens[0] + 1) & 15
    bench.channels(enable=0, gens=gens)
    bench.channels(enable=1)
    sky.predict(0)
    run(30, ns16(20.0))
    # restart on satellite C, its prediction committed only after the next epoch
    gens[0] = (gens[0] + 1) & 15
    bench.channels(enable=0, gens=gens)
    bench.channels(enable=1)
    sky.predict(0, commit=False)
    run(2, ns16(-15.0), check=False)
    bench.commit(0)
    run(30, ns16(-15.0), check=False)
    # generation wraps after sixteen restarts
    for _ in range(16):
        gens[0] = (gens[0] + 1) & 15
        bench.channels(gens=gens)
        advance(bench)
        sky.measure({0: bias})
        bench.epoch()
    sky.predict(0)
    run(10, ns16(5.0), check=False)
    bench.close()


def scenario_step_in_solve(out, seed):
    """Time steps around and inside a solve."""
    bench = open_bench(out, "sol_step_in_solve", seed)
    sky = Sky(bench)
    start(bench, 0)
    bench.config(thresh=ns16(100.0), slew=ns16(1.0))
    bench.channels(enable=0b111, lock=0b111)
    for ch in range(3):
        sky.predict(ch)
    placements = [dict(stb_step=-100), dict(step=-100), dict(mid_step=(2, -100)),
                  dict(mid_step=(11, -100)), dict(done_step=-100), dict(after=-100),
                  dict(step=55, mid_step=(3, 45)), dict(stb_step=-1, step=-2, mid_step=(9, -97))]
    for placement in placements:
        bias = 100 << 16
        total = sum(value[1] if isinstance(value, tuple) else value
                    for value in placement.values())
        late = placement.get("done_step", 0) + placement.get("after", 0)
        for _ in range(4):
            advance(bench)
            sky.measure({ch: bias + ch * 500 for ch in range(3)})
            bench.epoch()
        advance(bench)
        sky.measure({ch: bias + ch * 500 for ch in range(3)})
        after = placement.pop("after", None)
        bench.epoch(**placement)
        if after is not None:
            # clear of the next epoch_stb clock, whose latches would be on the old scale
            bench.edge(step=after)
            bench.idle(2)
        # later epochs are latched on the stepped scale; a step after the solve
        # is left to the user of the earlier result
        bias += total << 16
        for index in range(4):
            advance(bench)
            sky.measure({ch: bias + ch * 500 for ch in range(3)})
            bench.epoch()
            bench.line("J", hex_word(1 << 16, 64), hex_word(late << 32 if index == 0 else 0, 64))
        # a set change on the first epoch after a step
        bench.channels(enable=0b11, lock=0b11)
        advance(bench)
        sky.measure({ch: bias + ch * 500 for ch in range(2)})
        bench.epoch(mid_step=(6, 100))
        bias += 100 << 16
        bench.channels(enable=0b111, lock=0b111)
        advance(bench)
        sky.measure({ch: bias + ch * 500 for ch in range(3)})
        bench.epoch()
    bench.close()


def scenario_commit_epoch(out, seed):
    """Commits in the clock before epoch_stb, in epoch_stb and in latch_done belong to the
    next epoch, a commit three clocks before latch_done to this one."""
    bench = open_bench(out, "sol_commit_epoch", seed)
    sky = Sky(bench)
    start(bench, 0)
    bench.channels(enable=0b11, lock=0b11)
    for ch in range(2):
        sky.predict(ch)
    for gap in (None, 0, 1, 2, 3):
        for _ in range(2):
            advance(bench)
            sky.measure({0: 1000, 1: 2000})
            bench.epoch()
        old = dict(sky.c0)
        sky.predict(0, commit=False)
        sky.predict(1, commit=False)
        new = dict(sky.c0)
        sky.c0 = old
        advance(bench)
        sky.measure({0: 1000, 1: 2000})
        if gap is None:
            bench.commit(1, gap=0)
            bench.epoch(commit_ch=0)
        else:
            bench.commit(0, gap=gap)
            bench.commit(1, gap=gap)
            sky.c0 = new
            exact_latch(bench, 0, sky.c0[0] + (1000 << 16))
            exact_latch(bench, 1, sky.c0[1] + (2000 << 16))
            bench.epoch()
        for ch in range(2):
            for field in range(6):
                bench.line("U", hex_word(ch, 4), field, hex_word(bench.model.staging[ch].read(field), 32))
        sky.c0 = new
        for _ in range(2):
            advance(bench)
            sky.measure({0: 1000, 1: 2000})
            bench.epoch()
    bench.close()


def scenario_extremes(out, seed):
    """Residuals, weights, thresholds, slews and predictions at the ends of their ranges."""
    bench = open_bench(out, "sol_extremes", seed)
    rng = bench.rng
    start(bench, 0)
    bench.channels(enable=mask(12), lock=mask(12))
    for ch in range(NCH):
        bench.weight(ch, 65535)
    top = (1 << 63) - 1

    def predict_extreme(ch):
        pred = Prediction()
        pred.c0 = rng.choice([rng.getrandbits(64), 1 << 63, top, 0])
        pred.c1 = rng.choice([1 << 31, (1 << 31) - 1, rng.getrandbits(32), 0])
        pred.c2 = rng.choice([1 << 31, (1 << 31) - 1, rng.getrandbits(32), 0])
        pred.tref = wrap(bench.tick + rng.choice([1 << 47, (1 << 47) - 1, -(1 << 31), 1 << 31,
                                                  (1 << 31) - 1, rng.getrandbits(48)]), 48)
        bench.preds[ch] = pred
        bench.predict(ch, pred.c0, pred.c1, pred.c2, pred.tref)
        bench.commit(ch)

    def measure(residuals):
        for ch, residual in residuals.items():
            rho = predicted_range(bench.tick, bench.preds[ch])
            pr = signed(rho + residual, 64)
            pr -= pr % 16
            exact_latch(bench, ch, pr)

    for ch in range(NCH):
        predict_extreme(ch)
    for epoch in range(120):
        advance(bench)
        if epoch % 10 == 0:
            bench.config(thresh=rng.choice([0, 1, (1 << 32) - 1, rng.getrandbits(32)]),
                         slew=rng.choice([0, 1, (1 << 32) - 1, rng.getrandbits(32)]))
        if epoch % 7 == 0:
            predict_extreme(rng.randrange(NCH))
        if epoch % 5 == 0:
            bench.weight(rng.randrange(NCH), rng.choice([0, 1, 65535]))
        kind = epoch % 4
        residuals = {}
        for ch in range(NCH):
            if kind == 0:
                residuals[ch] = rng.choice([top - rng.randrange(1 << 20), -(1 << 63) + rng.randrange(1 << 20)])
            elif kind == 1:
                residuals[ch] = rng.randint(-(1 << 62), 1 << 62)
            elif kind == 2:
                residuals[ch] = rng.choice([1 << 62, -(1 << 62)]) + rng.randint(-(1 << 40), 1 << 40)
            else:
                residuals[ch] = rng.randint(-(1 << 50), 1 << 50)
        measure(residuals)
        if epoch % 13 == 0:
            bench.epoch(step=rng.choice([(1 << 31) - 1, -(1 << 31)]))
        else:
            bench.epoch()
    bench.close()


def scenario_gen_wrap(out, seed):
    """Sixteen restarts bring a channel back to the generation its prediction and its kept
    residual were tagged with; the wrap retires both."""
    bench = open_bench(out, "sol_gen_wrap", seed)
    sky = Sky(bench)
    start(bench, 0)
    bench.config(thresh=0, slew=ns16(0.5))
    bench.channels(enable=0b111, lock=0b111)
    for ch in range(3):
        sky.predict(ch)
    errors = {0: ns16(3.0), 1: ns16(-4.0), 2: ns16(8.0)}
    bias = ns16(25.0)

    def run(epochs):
        for _ in range(epochs):
            advance(bench)
            sky.measure({ch: bias + error for ch, error in errors.items()})
            bench.epoch()

    def restarts(ch, count, idle=3):
        gens = list(bench.gens)
        for _ in range(count):
            gens[ch] = (gens[ch] + 1) & 15
            bench.channels(gens=gens)
            bench.idle(idle)

    run(4)
    # channel 1: its old prediction no longer applies, so it drops out until a new commit
    restarts(1, 16)
    errors[1] = ns16(40.0)
    run(3)
    sky.predict(1)
    run(4)
    # channel 2: a new prediction committed after the wrap; the kept residual belongs to the
    # old satellite, so the channel counts as newly added
    restarts(2, 16)
    errors[2] = ns16(-30.0)
    sky.predict(2)
    run(4)
    # channel 0: the last of the sixteen restarts in the latch_done clock itself
    restarts(0, 15)
    errors[0] = ns16(17.0)
    sky.predict(0)
    advance(bench)
    sky.measure({ch: bias + error for ch, error in errors.items()})
    gens = list(bench.gens)
    gens[0] = (gens[0] + 1) & 15
    bench.channels(gens=gens)
    sky.measure({0: bias + errors[0]})
    bench.epoch()
    sky.predict(0)
    run(4)
    # channel 2: a set copied in the latch_done clock and a wrap in the clock after it
    restarts(2, 15)
    errors[2] = ns16(6.0)
    sky.predict(2)
    advance(bench)
    sky.measure({ch: bias + error for ch, error in errors.items()})
    gens = list(bench.gens)
    gens[2] = (gens[2] + 1) & 15
    bench.epoch(gens_after=gens)
    run(2)
    sky.predict(2)
    run(3)
    bench.close()


def scenario_commit_start(out, seed):
    """A prediction committed with a restart, in the clock before an epoch strobe: the copy
    waits for the new generation, which shows three clocks after the commit."""
    bench = open_bench(out, "sol_commit_start", seed)
    sky = Sky(bench)
    start(bench, 0)
    bench.config(thresh=0, slew=ns16(1.0))
    bench.channels(enable=0b11, lock=0b11)
    for ch in range(2):
        sky.predict(ch)
    errors = {0: ns16(5.0), 1: ns16(-5.0)}
    bias = ns16(-12.0)

    def run(epochs):
        for _ in range(epochs):
            advance(bench)
            sky.measure({ch: bias + error for ch, error in errors.items()})
            bench.epoch()

    run(3)
    for gap in (0, 1, 2, 3):
        # channel 1 restarted on another satellite; the latch of this epoch is the old one
        old = sky.c0[1]
        sky.predict(1, commit=False)
        new = sky.c0[1]
        advance(bench)
        sky.c0[1] = old
        sky.measure({ch: bias + error for ch, error in errors.items()})
        sky.c0[1] = new
        gens = list(bench.gens)
        gens[1] = (gens[1] + 1) & 15
        bench.commit(1, gap=gap)
        if gap >= 2:
            bench.channels(gens=gens)
            bench.epoch()
        else:
            bench.epoch(gens_after=gens)
        errors[1] = ns16(9.0 * (gap + 1))
        run(3)
    bench.close()


SCENARIOS = dict(sol_gen_wrap=scenario_gen_wrap, sol_commit_start=scenario_commit_start,
                 sol_weight_change=scenario_weight_change,
                 sol_tx_correction=scenario_tx_correction,
                 sol_prediction_tick=scenario_prediction_tick,
                 sol_random=scenario_random, sol_outliers=scenario_outliers,
                 sol_set_change=scenario_set_change, sol_first_epoch=scenario_first_epoch,
                 sol_channel_reuse=scenario_channel_reuse,
                 sol_step_in_solve=scenario_step_in_solve,
                 sol_commit_epoch=scenario_commit_epoch, sol_extremes=scenario_extremes)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", action="append")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    # a test folder named after a scenario (or a scenario and a suffix) gets that one alone
    folder = os.path.basename(os.path.normpath(args.out))
    matches = [name for name in SCENARIOS if folder == name or folder.startswith(name + "_")]
    chosen = args.only or ([max(matches, key=len)] if matches else list(SCENARIOS))
    for name in chosen:
        SCENARIOS[name](args.out, args.seed)


if __name__ == "__main__":
    main()
