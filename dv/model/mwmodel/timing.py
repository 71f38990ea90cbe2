from collections import Counter
from dataclasses import dataclass, field
from fractions import Fraction

# clock and formats
TICKS_PER_MS = 81_840
TICK_W = 48
FRAC_W = 48
TICK_MASK = (1 << TICK_W) - 1
TARGET_MASK = (1 << (TICK_W + FRAC_W)) - 1
TICK_PS = Fraction(12_500_000, 1_023)

# ps conversion constants of the time base and PPS
K_T = 1_509_681_534_992_390
K_PS = 3_203_128_055

# schedule
THR_PER_MS = 20_460
THR_MARGIN = 82_096
QUARTER_PER_MS = 20_460
HALF_PER_MS = 40_920
FORM_LATENCY = 128
DROP_MARGIN = 128
POST_LATENCY = 64
RUN_ERR_LATENCY = 2
RUN_LATENCY = 3
SAMPLE_SPACING = 5
EMPTY_WAIT = 8_184


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def thr_ticks(period_ms):
    return THR_PER_MS * period_ms + THR_MARGIN


def round_half_away(numer, shift):
    half = 1 << (shift - 1)
    if numer >= 0:
        return (numer + half) >> shift
    return -((-numer + half) >> shift)


def ps_to_ticks48(ps):
    """Cable delay or user offset in units of 2^-48 tick, as the time base converts it."""
    return (signed(ps, 32) * K_T) >> 16


def corr_to_ps(corr):
    return round_half_away(corr * K_PS, 66)


def place_edge(target):
    """Edge tick and correction (2^-48 tick) of a 96-bit target."""
    tick = target >> FRAC_W
    frac = target & ((1 << FRAC_W) - 1)
    edge = (tick + 1) & TICK_MASK if frac >= 1 << (FRAC_W - 1) else tick
    return edge, signed(frac, FRAC_W)


def fixed_offset(bias, rate, holdover, period_ms, cable_ps, user_ps):
    """Offset of the next pulse in 2^-48 tick and whether it was clamped."""
    rate_term = 0 if holdover else signed(rate, 64) * period_ms
    offset = (signed(bias, 64) << 16) + rate_term - ps_to_ticks48(cable_ps) + \
        ps_to_ticks48(user_ps)
    limit = (QUARTER_PER_MS * period_ms) << FRAC_W
    if offset > limit:
        return limit, True
    if offset < -limit:
        return -limit, True
    return offset, False


def exact_offset(bias, rate, holdover, period_ms, cable_ps, user_ps):
    """The same offset in exact ticks, from the real values of the inputs."""
    rate_term = 0 if holdover else Fraction(signed(rate, 64), 1 << 48) * period_ms
    offset = Fraction(signed(bias, 64), 1 << 32) + rate_term + \
        (signed(user_ps, 32) - signed(cable_ps, 32)) / TICK_PS
    limit = QUARTER_PER_MS * period_ms
    return max(-limit, min(limit, offset))


# DAC SPI master

SPI_FRAME_BITS = 24


@dataclass
class SpiOutputs:
    sclk: int
    mosi: int
    cs_n: int
    frame_start: int
    frame_word: int
    frame_word_known: int
    frame_done: int
    busy: int


class SpiModel:
    """Clock model of the DAC SPI master: step() takes the inputs of clock c and
    returns the outputs visible in clock c."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.pending = None
        self.frame_start_clock = None
        self.half = 1
        self.bits = 0
        self.frame_word = 0
        self.word_known = 0
        self.clock = 0

    def _frame_pins(self, c):
        """Pins in clock c, and whether a frame or its gap is in progress."""
        s = self.frame_start_clock
        if s is None:
            return 0, 0, 1, False
        h = self.half
        offset = c - s
        if offset > 50 * h:
            return 0, 0, 1, False
        if offset <= 0 or offset > 49 * h:
            return 0, 0, 1, True
        # s + 1 to s + 49h: half periods of h clocks, the first one low
        phase = (offset - 1) // h
        if phase == 0:
            return 0, (self.bits >> 23) & 1, 0, True
        if phase == 48:
            return 0, self.bits & 1, 0, True
        if phase % 2 == 1:
            j = (phase - 1) // 2
            return 1, (self.bits >> (23 - j)) & 1, 0, True
        j = (phase - 2) // 2
        return 0, (self.bits >> (22 - j)) & 1, 0, True

    def step(self, rst_n, valid, word, div, cmd):
        c = self.clock
        if not rst_n:
            self.reset()
            self.clock = c + 1
            return SpiOutputs(0, 0, 1, 0, 0, 0, 0, 0)
        sclk, mosi, cs_n, in_progress = self._frame_pins(c)
        s = self.frame_start_clock
        frame_done = int(s is not None and c - s == 1 + 49 * self.half)
        # a frame may start when idle or in the last clock of a gap
        free = not in_progress or c - s == 50 * self.half
        start = 0
        if self.pending is not None and free:
            start = 1
            self.frame_start_clock = c
            self.half = max(div, 1)
            self.bits = ((cmd & 0xF) << 20) | self.pending
            self.frame_word = self.pending
            self.word_known = 1
            self.pending = None
            in_progress = True
        busy = int(in_progress or self.pending is not None)
        outputs = SpiOutputs(sclk, mosi, cs_n, start, self.frame_word, self.word_known,
                             frame_done, busy)
        if valid:
            self.pending = word & 0xF_FFFF
        self.clock = c + 1
        return outputs


# dump FIFO

FIFO_DEPTH = 256
REC_MAX_WORDS = 8


@dataclass
class FifoOutputs:
    empty: int
    data: int
    level: int
    drop_count: int
    drop_evt: int
    avail_evt: int


class FifoModel:
    """Clock model of the dump FIFO: step() takes the inputs of clock c and returns
    the outputs visible in clock c."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.words = []
        self.drop_count = 0
        self.drop_evt = 0
        self.avail_evt = 0
        self.accepting = False
        self.record_words = 0
        self.previous_level = 0

    def step(self, rst_n, valid, first, data, pop, thresh):
        if not rst_n:
            self.reset()
            return FifoOutputs(1, 0, 0, 0, 0, 0)
        level = len(self.words)
        outputs = FifoOutputs(int(level == 0), self.words[0] if level else 0, level,
                              self.drop_count, self.drop_evt, self.avail_evt)

        # decisions of clock c, visible in c + 1
        popped = pop and level > 0
        drop = False
        if valid and first:
            free = FIFO_DEPTH - level
            self.accepting = free + int(popped) >= REC_MAX_WORDS
            self.record_words = 0
            drop = not self.accepting
        push = valid and self.accepting
        if popped:
            self.words.pop(0)
        if push:
            self.record_words += 1
            if len(self.words) < FIFO_DEPTH:
                self.words.append(data & 0xFFFF_FFFF)
            else:
                # only a word past the record limit can find the FIFO full with no pop
                assert self.record_words > REC_MAX_WORDS
        if drop:
            self.drop_count = min(self.drop_count + 1, (1 << 32) - 1)
        self.drop_evt = int(drop)
        limit = max(thresh, 1)
        self.avail_evt = int(level >= limit and self.previous_level < limit)
        self.previous_level = level
        return outputs


# time base and PPS

SHADOW_FIELDS = ("period", "cable", "user", "width", "step", "step_arm")
SHADOW_RESET = dict(period=1000, cable=0, user=0, width=8184, step=0, step_arm=0)

EV_EPOCH = 1
EV_CADENCE = 2
EV_RUN_ERR = 3
EV_RUNNING = 4
EV_TARGET = 5
EV_POST = 6
EV_EDGE = 7
EV_STEP = 8
EV_PPS = 9
EV_ACTIVE = 10
EV_DROP = 11


@dataclass
class Event:
    clock: int
    kind: int
    values: tuple
    info: dict = field(default_factory=dict)


def wrap48(value):
    return value & TICK_MASK


def diff48(a, b):
    return signed(a - b, TICK_W)


class TimingModel:
    """Event model of mw_timebase with mw_pps, clock by clock where anything happens.

    Inputs are added with their clock before the model reaches it. Clock c is the
    clock in which an input is high or an output visible."""

    def __init__(self):
        self.clock = 0
        self.resets = []
        self.segments = []
        self.runs = {}
        self.discs = {}
        self.shadow = {name: [(-1, SHADOW_RESET[name])] for name in SHADOW_FIELDS}
        self.events = []
        self.pps_count = 0
        self.epoch_count = 0
        self.in_reset_until = None
        self.moves_back = Counter()
        self._reset_state(t_zero_clock=0)
        self.active = (1000, 8184)

    # inputs

    def add_reset(self, clock, length):
        assert clock >= self.clock
        self.resets.append((clock, clock + length - 1))

    def add_samples(self, start, end):
        assert start >= self.clock and (not self.segments or start > self.segments[-1][1])
        self.segments.append((start, end))

    def add_run(self, clock, start_tick):
        assert clock >= self.clock
        self.runs[clock] = wrap48(start_tick)

    def add_disc(self, clock, bias, rate, holdover):
        assert clock >= self.clock
        self.discs[clock] = (bias & ((1 << 64) - 1), rate & ((1 << 64) - 1), int(holdover))

    def set_shadow(self, clock, name, value):
        assert clock >= self.clock
        timeline = self.shadow[name]
        assert clock > timeline[-1][0]
        timeline.append((clock, value))

    def shadow_at(self, name, clock):
        value = None
        for start, item in self.shadow[name]:
            if start <= clock:
                value = item
            else:
                break
        return value

    # state

    def _reset_state(self, t_zero_clock):
        self.t_offset = -t_zero_clock
        self.running = False
        self.run_pending = None
        self.exempt_from = t_zero_clock
        self.act_period, self.act_cable, self.act_user, self.act_width = 1000, 0, 0, 8184
        self.bias, self.rate, self.holdover = 0, 0, 0
        self.phase = None
        self.boundary = None
        self.init_until = None
        self.armed_from = None
        self.armed_period = None
        self.epoch_clock = None
        self.edge_clock = None
        self.step_clock = None
        self.case_two = False
        self.settled = False
        self.settle_clock = None
        self.previous_start = None
        self.solved_since = None
        self.form_start = None
        self.target = None
        self.target_clock = None
        self.post_clock = None
        self.posted = None
        self.edge_due = None
        self.pps_fall = None
        self.pps_high = False
        self.pps_count = 0
        self.epoch_count = 0

    def tick(self, clock):
        return wrap48(clock + self.t_offset)

    def in_reset(self, clock):
        return any(first <= clock <= last for first, last in self.resets)

    def sample_at(self, clock):
        """smp_valid in this clock."""
        source = clock - 1
        if self.in_reset(source):
            return False
        for start, end in self.segments:
            if start <= source <= end:
                return (source - start) % SAMPLE_SPACING == 0
        return False

    def previous_sample(self, clock):
        """Last smp_valid clock before this one, or None."""
        source = clock - 2
        for start, end in reversed(self.segments):
            if start > source:
                continue
            last = min(end, source)
            last -= (last - start) % SAMPLE_SPACING
            while last >= start:
                if not self.in_reset(last):
                    return last + 1
                last -= SAMPLE_SPACING
        return None

    def next_sample(self, clock):
        """First smp_valid clock at or after this one, or None."""
        source = clock - 1
        for start, end in self.segments:
            if end < source:
                continue
            first = max(start, source)
            first += (-(first - start)) % SAMPLE_SPACING
            while first <= end:
                if not self.in_reset(first):
                    return first + 1
                first += SAMPLE_SPACING
        return None

    def emit(self, clock, kind, *values, **info):
        self.events.append(Event(clock, kind, tuple(values), info))

    def _set_active(self, clock, period, cable, user, width):
        self.act_period, self.act_cable, self.act_user, self.act_width = period, cable, user, width
        if (period, width) != self.active:
            self.active = (period, width)
            self.emit(clock + 1, EV_ACTIVE, period, width)

    def _copy_shadow(self, clock):
        self._set_active(clock, self.shadow_at("period", clock), self.shadow_at("cable", clock),
                         self.shadow_at("user", clock), self.shadow_at("width", clock))

    def thr(self):
        return thr_ticks(self.act_period)

    def period_ticks(self):
        return TICKS_PER_MS * self.act_period

    def armed_thr(self):
        return thr_ticks(self.armed_period)

    def armed_period_ticks(self):
        return TICKS_PER_MS * self.armed_period

    def _arm(self, clock):
        self.armed_from = clock
        self.armed_period = self.act_period

    # next clock where anything can happen

    def _candidates(self, clock):
        found = []
        for table in (self.runs, self.discs):
            later = [c for c in table if c >= clock]
            if later:
                found.append(min(later))
        for first, last in self.resets:
            if last >= clock:
                found.append(max(first, clock))
                found.append(last + 1)
        for name in SHADOW_FIELDS:
            later = [c for c, _ in self.shadow[name] if c >= clock]
            if later:
                found.append(min(later))
        for start, end in self.segments:
            if end + 1 >= clock and start + 1 >= clock:
                found.append(start + 1)
        for due in (self.run_pending and self.run_pending[1], self.target_clock, self.post_clock,
                    self.edge_due, self.pps_fall):
            if due is not None and due >= clock:
                found.append(due)
        if self.running:
            if self.armed_from is not None and self.epoch_clock is None:
                found.append(self._epoch_clock(max(clock, self.armed_from)))
            if self.phase == "sched" and self._checking(clock):
                found.append(clock)
            if self._retreating(clock):
                found.append(clock)
            if self.phase == "sched" and self.step_clock is not None and \
                    self.step_clock + 1 >= clock:
                found.append(self.step_clock + 1)
            if self.phase == "form" and self.solved_since is not None:
                found.append(max(self.settle_clock, self.solved_since) + 1)
        found = [c for c in found if c is not None and c >= clock]
        return min(found) if found else None

    def _epoch_clock(self, clock):
        ahead = diff48(self.boundary, self.tick(clock))
        first = clock + max(0, ahead)
        empty = clock + max(0, ahead + EMPTY_WAIT)
        sample = self.next_sample(first)
        return empty if sample is None else min(sample, empty)

    def _retreating(self, clock):
        """The pending boundary would still be settled one period earlier."""
        if not self.running or self.init_until is None or clock <= self.init_until:
            return False
        if self.step_clock is not None and clock == self.step_clock + 1:
            return False
        ahead = diff48(self.boundary, self.tick(clock))
        if self.armed_pending(clock):
            # an armed epoch moves back only after a time step at its own edge, and by the
            # period it was armed with, never by one copied at that edge
            if self.step_clock is None or clock < self.step_clock + 2:
                return False
            return ahead >= self.armed_thr() + self.armed_period_ticks()
        if not (self.phase == "sched" and self._checking(clock)):
            return False
        return ahead >= self.thr() + self.period_ticks()

    def armed_pending(self, clock):
        return self.armed_from is not None and self.armed_from <= clock and \
            self.epoch_clock is None

    def _checking(self, clock):
        if self.settled or self.epoch_clock is None or self.edge_clock is None:
            return False
        if self.epoch_clock >= clock or self.edge_clock >= clock:
            return False
        if self.step_clock is not None and clock == self.step_clock + 1:
            return False
        return True

    # one clock

    def _process(self, n):
        if self.in_reset(n):
            if self.pps_high:
                self.emit(n + 1, EV_PPS, 0)
            self._reset_state(t_zero_clock=n + 1)
            self._set_active(n, 1000, 0, 0, 8184)
            return
        t_now = self.tick(n)
        next_offset = self.t_offset

        # run request
        if n in self.runs and not self.running and self.run_pending is None:
            start = self.runs[n]
            self._copy_shadow(n)
            self.exempt_from = n
            if diff48(start, t_now) < TICKS_PER_MS:
                self.run_pending = ("error", n + RUN_ERR_LATENCY)
            else:
                self.run_pending = ("run", n + RUN_LATENCY, start, n)
        if self.run_pending is not None and n == self.run_pending[1]:
            if self.run_pending[0] == "error":
                self.emit(n, EV_RUN_ERR)
                self.run_pending = None
            else:
                _, _, start, request = self.run_pending
                self.emit(n, EV_RUNNING)
                self.running = True
                self.run_pending = ("done", None)
                self.boundary = start
                self.init_until = n + diff48(start, t_now)
                self._arm(n)
                self.epoch_clock = None
                self.edge_clock = request
                self.phase = "sched"

        # samples and cadence
        sample = self.sample_at(n)
        if sample:
            previous = self.previous_sample(n)
            if n != self.next_sample(self.exempt_from) and previous is not None and \
                    n - previous != SAMPLE_SPACING:
                self.emit(n, EV_CADENCE)

        # epoch strobe
        step_check = self.phase == "sched" and self.step_clock is not None and \
            n == self.step_clock + 1 and self.case_two
        if self.running and not step_check and self.armed_from is not None and \
                n >= self.armed_from and self.epoch_clock is None:
            late = diff48(t_now, self.boundary)
            if (sample and late >= 0) or late >= EMPTY_WAIT:
                self.epoch_count += 1
                self.epoch_clock = n
                self.emit(n, EV_EPOCH, t_now, self.epoch_count, int(not sample))

        # disciplining result
        disc = self.discs.get(n)

        # edge
        step = None
        if self.edge_due == n:
            self.pps_count += 1
            self.emit(n, EV_EDGE, t_now, self.pps_count)
            # the width before the copy, limited by the period copied at this edge
            width = max(self.act_width, 1)
            self._copy_shadow(n)
            width = min(width, HALF_PER_MS * self.act_period)
            if not self.pps_high:
                self.emit(n, EV_PPS, 1)
            self.pps_high = True
            self.pps_fall = n + width
            self.edge_due = None
            if self.shadow_at("step_arm", n):
                step = signed(self.shadow_at("step", n), 32)
                self.emit(n, EV_STEP, step & 0xFFFF_FFFF)
                next_offset = self.t_offset + step
            self.edge_clock = n
            self.step_clock = n if step is not None else None
            self.case_two = self.epoch_clock is None
            self.phase = "sched"
        if self.pps_fall == n:
            self.emit(n, EV_PPS, 0)
            self.pps_high = False
            self.pps_fall = None

        # time step check in the clock after the edge
        if self.phase == "sched" and self.step_clock is not None and n == self.step_clock + 1:
            if self.case_two and not self.settled:
                # the skip only marks epoch k; the ordinary check then advances from T(k)
                if diff48(self.boundary, t_now) < self.thr():
                    self.epoch_clock = n
                    self.armed_from = None
                    self.solved_since = n
        elif self._retreating(n):
            if self.armed_pending(n):
                self.moves_back["armed"] += 1
                self.boundary = wrap48(self.boundary - self.armed_period_ticks())
            else:
                self.moves_back["checked"] += 1
                self.boundary = wrap48(self.boundary - self.period_ticks())
        elif self.phase == "sched" and self._checking(n):
            if diff48(self.boundary, t_now) >= self.thr():
                self.settled = True
                self._arm(n + 1)
                self.epoch_clock = None
                self.phase = "form"
                self.settle_clock = n
            else:
                self.boundary = wrap48(self.boundary + TICKS_PER_MS * self.act_period)
                self.armed_from = None

        # formation start
        if self.phase == "form" and n > self.settle_clock and self.solved_since is not None \
                and self.solved_since < n:
            self.form_start = n
            self.previous_start = n
            offset, clamped = fixed_offset(self.bias, self.rate, self.holdover,
                                           self.act_period, self.act_cable, self.act_user)
            exact = exact_offset(self.bias, self.rate, self.holdover, self.act_period,
                                 self.act_cable, self.act_user)
            self.target = ((self.boundary << FRAC_W) + offset) & TARGET_MASK
            self.target_info = dict(boundary=self.boundary, exact=self.boundary + exact,
                                    bias=self.bias, rate=self.rate, holdover=self.holdover,
                                    period=self.act_period, cable=self.act_cable,
                                    user=self.act_user, clamped=clamped)
            self.target_clock = n + FORM_LATENCY
            self.solved_since = None
            self.phase = "target"
            self.settled = False

        # target out, or dropped
        if self.target_clock == n:
            self.target_clock = None
            edge, corr = place_edge(self.target)
            if diff48(edge, t_now) < DROP_MARGIN:
                self.edge_clock = n
                self.step_clock = None
                self.case_two = False
                self.phase = "sched"
                self.emit(n, EV_TARGET, -1, 0, 0, dropped=True)
                self.emit(n, EV_DROP)
            else:
                info = self.target_info
                self.emit(n, EV_TARGET, self.target >> FRAC_W, self.target & ((1 << FRAC_W) - 1),
                          int(info["clamped"]), **info)
                self.post_clock = n + POST_LATENCY
                self.posted = (edge, corr, info)
                self.phase = "wait_edge"

        # posting
        if self.post_clock == n:
            self.post_clock = None
            edge, corr, info = self.posted
            late = diff48(edge, t_now) < TICKS_PER_MS
            self.emit(n, EV_POST, corr_to_ps(corr) & 0xFFFF, edge, int(late), corr=corr, **info)
            self.edge_due = n + diff48(edge, t_now)

        # kept disciplining values, the step applied to a bias formed before it
        if disc is not None:
            self.bias, self.rate, self.holdover = disc
            # only a result while the schedule runs solves an epoch
            if self.solved_since is None and self.running:
                self.solved_since = n
        if step is not None:
            high = (self.bias >> 32) & 0xFFFF_FFFF
            low = self.bias & 0xFFFF_FFFF
            self.bias = (((high + step) & 0xFFFF_FFFF) << 32) | low
        self.t_offset = next_offset

    def advance(self, limit):
        """Processes clocks up to the next one that emits an event, at most to limit.
        Returns the new events."""
        first = len(self.events)
        while self.clock <= limit:
            nxt = self._candidates(self.clock)
            if nxt is None or nxt > limit:
                self.clock = limit + 1
                break
            self._process(nxt)
            self.clock = nxt + 1
            if len(self.events) > first:
                break
        return self.events[first:]
