"""Sample-level model of the tracking bank."""

from .carr_offset import TABLE as CARR_OFFSET

NCH = 12
CHIPS = 1023
TICKS_PER_MS = 81840
AID_DIV = 1540
M32 = (1 << 32) - 1
M48 = (1 << 48) - 1
ACC_MASK = (1 << 18) - 1

COS = (2, 1, -1, -2, -2, -1, 1, 2)
SIN = (1, 2, 2, 1, -1, -2, -2, -1)

IDLE, WAITING, RUNNING = 0, 1, 2

# replica chip offsets from K per dither position h: early, prompt, late
REPLICA = {-1: (0, -1, -1), 0: (0, 0, -1), 1: (1, 0, 0), 2: (1, 1, 0)}


def lfsr_seed(ch):
    return 0x4D570000 + 0x1111 * (ch + 1)


def lfsr_step(value):
    bit = ((value >> 30) ^ (value >> 27)) & 1
    return ((value << 1) | bit) & 0x7FFFFFFF


def carr_offset(phase):
    position = (phase >> 20) & 511
    if (phase >> 29) & 1:
        return CARR_OFFSET[511 - position]
    return -CARR_OFFSET[position]


def word_of(chip):
    return chip >> 5


def after_or_at(tick, start):
    return ((tick - start) & M48) < (1 << 47)


class Channel:
    def __init__(self, index):
        self.index = index
        self.reset()

    def reset(self):
        self.mode = IDLE
        self.P = 0
        self.C = 0
        self.F = 0
        self.K = 0
        self.X = 0
        self.WC = 0
        self.WK = 0
        self.R = 0
        self.sums = [0] * 6
        self.pend_words = None
        self.pend_corr = None
        self.txc_taken = False
        self.G = 0
        self.epochs = 0
        self.first = False
        self.start_tick = 0
        self.start_base = 0
        self.start_clock = 0
        self.init_carr = 0
        self.init_code = 0
        self.waiting_source = None
        self.held = {}
        self.fetched = {}
        self.prev_last = 0
        self.latch = None
        self.dump_reg = None
        self.pending = False
        self.lagged = False

    # code window: current word, following word, last chip of the preceding word
    def fetch_window(self, ram, clock):
        word = word_of(self.K)
        self.fetched = {w % 32: clock for w in (word - 1, word, word + 1)}
        self.held = {word: ram(32 * self.index + word),
                     (word + 1) % 32: ram(32 * self.index + (word + 1) % 32)}
        previous = (word - 1) % 32
        last_bit = 30 if previous == 31 else 31
        self.prev_last = (ram(32 * self.index + previous) >> last_bit) & 1

    def chip(self, n):
        n %= CHIPS
        word = word_of(n)
        if word in self.held:
            return (self.held[word] >> (n & 31)) & 1
        current = word_of(self.K)
        previous = (current - 1) % 32
        if word == previous and (n & 31) == (30 if previous == 31 else 31):
            return self.prev_last
        raise AssertionError(f"channel {self.index}: chip {n} outside the window at K={self.K}")

    def enter_word(self, ram, old_word, clock):
        new_word = word_of(self.K)
        old_bits = self.held[old_word]
        last_bit = 30 if old_word == 31 else 31
        self.prev_last = (old_bits >> last_bit) & 1
        following = (new_word + 1) % 32
        self.fetched[following] = clock
        self.held = {new_word: self.held[new_word],
                     following: ram(32 * self.index + following)}


class TrackBank:
    def __init__(self):
        self.ram = [0] * 512
        self.channels = [Channel(c) for c in range(NCH)]
        self.reset()

    # a word not written since reset reads as zero
    def read(self, address):
        return self.ram[address] if address in self.written else 0

    def reset(self):
        self.written = set()
        for channel in self.channels:
            channel.reset()
        self.A = 0
        self.carr_aid = 0
        self.code_aid = 0
        self.aid_rem = 0
        self.enable = 0
        self.prev_enable = 0
        self.meas_tick = 0
        self.clock = 0
        self.positions = {}

    # enabled and running or waiting, with no start taking effect in this clock
    def slips(self, channel):
        if not (self.enable >> channel.index) & 1:
            return False
        if channel.mode == RUNNING:
            return True
        return channel.mode == WAITING and channel.start_clock != self.clock - 2

    # a sample right after a used sample is not used; every running or waiting channel lags, and
    # an epoch strobe with it latches nothing valid
    def unused_sample(self, tick, epoch):
        for channel in self.channels:
            if self.slips(channel):
                channel.lagged = True
        if not epoch:
            return
        self.meas_tick = tick
        for channel in self.channels:
            channel.latch = (0,)
            channel.txc_taken = False

    def code_write(self, address, value):
        ch, word = divmod(address, 32)
        if ch < NCH:
            channel = self.channels[ch]
            when = channel.fetched.get(word)
            if channel.mode != IDLE and when is not None and 0 <= self.clock - when <= 50:
                raise AssertionError(f"code write to word {address} in clock {self.clock} meets "
                                     f"the channel's fetch in clock {when}")
        self.ram[address] = value
        self.written.add(address)

    # one sample in its clock, after the starts that take effect in it. A sample off the cadence
    # (not five clocks after the previous used one) makes every running or waiting channel lag, its
    # start sample included, and so does a start sample five clocks or more after its start tick
    # for its own channel; the epoch latch of a lagging channel is not valid.
    def sample(self, data, tick, epoch, out, position, acked=(), off_cadence=False):
        self.acked_next = acked
        magnitude = 3 if data & 1 else 1
        x = -magnitude if data & 2 else magnitude
        total = self.A + self.aid_rem
        carry = 1 if total >= AID_DIV else 0
        self.A = (total - AID_DIV * carry) & 0x7FF
        if epoch:
            self.meas_tick = tick
        for channel in self.channels:
            c = channel.index
            enabled = (self.enable >> c) & 1
            # the tick of this clock on the time scale of the record's clock
            scale_now = (channel.start_base + self.clock - channel.start_clock) & M48
            process = enabled and (channel.mode == RUNNING or
                                   (channel.mode == WAITING and after_or_at(scale_now, channel.start_tick)))
            late = (channel.mode == WAITING and process and
                    (scale_now - channel.start_tick) & M48 >= 5)
            lags = (off_cadence and self.slips(channel)) or late
            if epoch:
                if process and not channel.lagged and not lags:
                    channel.latch = (1, channel.G, channel.K, channel.F, channel.X, channel.C, channel.P,
                                     int(channel.txc_taken))
                else:
                    channel.latch = (0,)
                channel.txc_taken = False
            if lags:
                channel.lagged = True
            if not process:
                continue
            if channel.mode == WAITING:
                channel.mode = RUNNING

            # replica
            R = channel.R
            dc = R & 0xFF
            dk = (R >> 16) & 0xFF
            # centred dither: carrier -255 to +255, code -510 to +510
            j = (((channel.P >> 20) + carr_offset(channel.P) + 2 * dc - 255) % 4096) >> 9
            h = ((channel.F >> 19) + 4 * dk - 510) // 4096
            offsets = REPLICA[h]
            if (channel.K & 31) in (0, 30, 31) or channel.K == CHIPS - 1:
                key = (channel.K, h)
                self.positions[key] = self.positions.get(key, 0) + 1
            cos = COS[j]
            sin = SIN[j]
            sums = channel.sums
            for k in range(3):
                chip = 1 - 2 * channel.chip(channel.K + offsets[k])
                sums[2 * k] += x * cos * chip
                sums[2 * k + 1] += -x * sin * chip

            # advance
            inc_c = (channel.WC + self.carr_aid) & M32
            phase = channel.P + inc_c
            channel.P = phase & M32
            if phase > M32:
                channel.C = (channel.C + 1) & M32
            inc_k = (channel.WK + self.code_aid + carry) & M32
            frac = channel.F + inc_k
            channel.F = frac & M32
            channel.R = lfsr_step(R)
            if frac > M32:
                old_word = word_of(channel.K)
                if channel.K == CHIPS - 1:
                    channel.K = 0
                    self.code_epoch(channel, out, position)
                else:
                    channel.K += 1
                if word_of(channel.K) != old_word:
                    channel.enter_word(self.read, old_word, self.clock)

    def code_epoch(self, channel, out, position):
        c = channel.index
        sums = [value & ACC_MASK for value in channel.sums]
        if channel.pending and c not in self.acked_next:
            out.append(("overrun", c, position))
        channel.dump_reg = dict(gen=channel.G, first=int(channel.first), sums=sums, tx=channel.X)
        channel.pending = True
        out.append(("dump", c, position, channel.dump_reg))
        channel.sums = [0] * 6
        channel.first = False
        # the correction pending after the sample's own clock applies
        correction = 0
        if channel.pend_corr is not None:
            correction = channel.pend_corr
            channel.pend_corr = None
            channel.txc_taken = True
        channel.X = (channel.X + TICKS_PER_MS + correction) & M48
        armed = channel.epochs >= 1
        if channel.pend_words is not None:
            channel.WC, channel.WK = channel.pend_words
            channel.pend_words = None
        elif armed:
            out.append(("deadline", c, position))
        channel.epochs = min(2, channel.epochs + 1)

    # clock-end effects
    def update(self, ch, gen, carr, code):
        if ch < NCH and self.channels[ch].G == gen:
            self.channels[ch].pend_words = (carr & M32, code & M32)

    # returns False for a command refused for its generation
    def txc(self, ch, gen, ticks):
        if ch >= NCH:
            return True
        if self.channels[ch].G != gen:
            return False
        ticks &= M32
        if ticks >= 1 << 31:
            ticks -= 1 << 32
        self.channels[ch].pend_corr = ticks
        return True

    def start(self, ch, record, tick, out, position, source="host"):
        if ch >= NCH or not (self.enable >> ch) & 1:
            return False
        channel = self.channels[ch]
        d = (record["start_tick"] - tick) & M48
        if d >= 1 << 47 or d < 64:
            out.append(("start_err", ch, position))
            return False
        channel.mode = WAITING
        channel.G = (channel.G + 1) & 15
        channel.P = 0
        channel.C = 0
        channel.F = record["frac"] & M32
        channel.K = record["chip"]
        channel.X = record["tx"] & M48
        channel.WC = record["carr"] & M32
        channel.WK = record["code"] & M32
        channel.init_carr = channel.WC
        channel.init_code = channel.WK
        channel.R = lfsr_seed(ch)
        channel.sums = [0] * 6
        channel.pending = False
        channel.pend_words = None
        channel.pend_corr = None
        channel.txc_taken = False
        channel.epochs = 0
        channel.first = True
        channel.lagged = False
        channel.start_tick = record["start_tick"] & M48
        channel.start_base = tick & M48
        channel.start_clock = self.clock - 2
        channel.waiting_source = source
        channel.fetch_window(self.read, self.clock)
        return True

    def set_enable(self, mask, out, position):
        cleared = self.prev_enable & ~mask
        self.enable = mask
        return cleared

    def enable_clear(self, cleared):
        for channel in self.channels:
            if (cleared >> channel.index) & 1:
                channel.G = (channel.G + 1) & 15
                channel.mode = IDLE
                channel.pending = False
                channel.pend_words = None
                channel.pend_corr = None
                channel.txc_taken = False
                channel.waiting_source = None
                channel.lagged = False

    def ack(self, ch):
        self.channels[ch].pending = False
