from .fixed import clamp, mask, round_shift, signed, wrap_signed

NCH = 12
BIAS_W = 64
TICK_W = 48

FIELD_C0_LO = 0
FIELD_C0_HI = 1
FIELD_C1 = 2
FIELD_C2 = 3
FIELD_TREF_LO = 4
FIELD_TREF_HI = 5


def sat64(value):
    return clamp(value, -(1 << 63), (1 << 63) - 1)


def weighted_mean(weights, residuals):
    total = sum(w * r for w, r in zip(weights, residuals))
    weight = sum(weights)
    quotient, remainder = divmod(abs(total), weight)
    if 2 * remainder >= weight:
        quotient += 1
    return -quotient if total < 0 else quotient


def pseudorange(tick, chip, frac, tx_tick):
    whole = (tick - tx_tick - 80 * chip) & mask(32)
    return wrap_signed((whole << 32) - 80 * frac, BIAS_W)


def prediction_tick(tick, kept_raw):
    """Receiver tick less the kept raw bias, rounded half up to whole ticks."""
    return (tick - ((kept_raw + (1 << 31)) >> 32)) & mask(TICK_W)


def predicted_range(tick, pred):
    dt = clamp(signed(tick - pred.tref, TICK_W), -(1 << 31), (1 << 31) - 1)
    m2 = signed(pred.c2, 32) * dt
    c1e = signed(pred.c1, 32) + round_shift(m2, 32)
    m1 = c1e * dt
    return wrap_signed(signed(pred.c0, 64) + round_shift(m1, 16), BIAS_W)


class Prediction:
    def __init__(self):
        self.c0 = 0
        self.c1 = 0
        self.c2 = 0
        self.tref = 0

    def copy(self):
        other = Prediction()
        other.__dict__.update(self.__dict__)
        return other

    def write(self, field, data):
        data &= mask(32)
        if field == FIELD_C0_LO:
            self.c0 = (self.c0 & ~mask(32)) | data
        elif field == FIELD_C0_HI:
            self.c0 = (self.c0 & mask(32)) | (data << 32)
        elif field == FIELD_C1:
            self.c1 = data
        elif field == FIELD_C2:
            self.c2 = data
        elif field == FIELD_TREF_LO:
            self.tref = (self.tref & ~mask(32)) | data
        elif field == FIELD_TREF_HI:
            self.tref = (self.tref & mask(32)) | ((data & mask(16)) << 32)

    def read(self, field):
        return {FIELD_C0_LO: self.c0 & mask(32), FIELD_C0_HI: self.c0 >> 32,
                FIELD_C1: self.c1, FIELD_C2: self.c2, FIELD_TREF_LO: self.tref & mask(32),
                FIELD_TREF_HI: self.tref >> 32}.get(field, 0)


class Latch:
    def __init__(self, valid=0, gen=0, chip=0, frac=0, tx_tick=0, carr_cyc=0, carr_phase=0,
                 txc=0):
        self.valid = valid
        self.txc = txc
        self.gen = gen
        self.chip = chip
        self.frac = frac
        self.tx_tick = tx_tick
        self.carr_cyc = carr_cyc
        self.carr_phase = carr_phase


class Solution:
    """Time solution, stepped once per epoch."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.staging = [Prediction() for _ in range(NCH)]
        self.active = [Prediction() for _ in range(NCH)]
        self.active_valid = [False] * NCH
        self.active_gen = [0] * NCH
        self.commit_mark = [False] * NCH
        self.single = 0
        self.single_ch = 0
        self.kept = [0] * NCH
        self.kept_used = [False] * NCH
        self.kept_gen = [0] * NCH
        self.kept_weight = [0] * NCH
        self.corrected = [False] * NCH
        self.wrapped = [False] * NCH
        self.kept_raw = 0
        self.any_valid = False
        self.holdover_mark = False
        self.toffs = 0
        self.out = dict(valid=0, bias=0, raw=0, toffs=0, used=0, count=0, tick=0)
        self.residual = [0] * NCH
        self.status = [0] * NCH

    # host side
    def write(self, ch, field, data):
        self.staging[ch].write(field, data)

    def commit(self, ch):
        self.commit_mark[ch] = True

    def committed(self, gens):
        return sum(1 << c for c in range(NCH)
                   if self.active_valid[c] and self.active_gen[c] == gens[c])

    # a generation that wraps retires the active set and the kept residual of its channel
    def generation_wrap(self, ch):
        self.active_valid[ch] = False
        self.wrapped[ch] = True

    def edge(self, single, single_ch):
        self.single = single
        self.single_ch = single_ch

    def holdover_rise(self):
        self.holdover_mark = True

    def time_step(self, step):
        self.kept = [wrap_signed(p + (step << 32), BIAS_W) for p in self.kept]
        self.kept_raw = wrap_signed(self.kept_raw + (step << 32), BIAS_W)

    def epoch(self, tick, latches, enable, lock, gens, weights, thresh, slew, step_sum=0,
              read_gens=None, wraps_at_start=(), wraps_after_copy=()):
        """Solve one epoch; step_sum is the sum of steps during the solve, read_gens the
        generations when the latches are read if they changed after the copy,
        wraps_at_start the channels whose generation wrapped in the clock the solve began
        and wraps_after_copy those that wrapped later in the solve."""
        copy_gens = gens
        gens = copy_gens if read_gens is None else read_gens
        # waiting commits
        for c in range(NCH):
            if self.commit_mark[c]:
                self.active[c] = self.staging[c].copy()
                self.active_gen[c] = copy_gens[c]
                self.active_valid[c] = True
                self.commit_mark[c] = False
        for c in wraps_after_copy:
            self.generation_wrap(c)
        wraps_at_start = set(wraps_at_start) | set(wraps_after_copy)

        # residuals, with the prediction at the tick less the kept raw bias
        measured = [False] * NCH
        residual = [0] * NCH
        pred_tick = prediction_tick(tick, self.kept_raw)
        for c in range(NCH):
            latch = latches[c]
            if latch.txc:
                self.corrected[c] = True
            measured[c] = bool((enable >> c) & 1 and (lock >> c) & 1 and latch.valid
                               and latch.gen == gens[c] and self.active_valid[c]
                               and self.active_gen[c] == latch.gen)
            if measured[c]:
                residual[c] = wrap_signed(
                    pseudorange(tick, latch.chip, latch.frac, latch.tx_tick)
                    - predicted_range(pred_tick, self.active[c]), BIAS_W)
        eligible = [measured[c] and weights[c] != 0 and (not self.single or c == self.single_ch)
                    for c in range(NCH)]

        # median test
        rejected = [False] * NCH
        chosen = [c for c in range(NCH) if eligible[c]]
        if len(chosen) >= 3 and thresh != 0:
            ranked = sorted(residual[c] for c in chosen)
            n = len(ranked)
            if n % 2:
                median = ranked[n // 2]
            else:
                median = round_shift(ranked[n // 2 - 1] + ranked[n // 2], 1)
            for c in chosen:
                rejected[c] = abs(residual[c] - median) > (thresh << 16)
        used = [eligible[c] and not rejected[c] for c in range(NCH)]
        valid = any(used)

        # weighted bias and continuity
        mark = self.holdover_mark
        if valid:
            members = [c for c in range(NCH) if used[c]]
            raw = weighted_mean([weights[c] for c in members], [residual[c] for c in members])
            common = [c for c in members if self.kept_used[c] and self.kept_gen[c] == gens[c]
                      and not self.corrected[c] and not self.wrapped[c]]
            if mark:
                common = []
            old = [c for c in range(NCH) if self.kept_used[c]]
            reweighted = any(weights[c] != self.kept_weight[c] for c in common)
            changed = mark or common != members or common != old or reweighted
            if not changed:
                step = 0
            elif common:
                now = weighted_mean([weights[c] for c in common], [residual[c] for c in common])
                before = weighted_mean([weights[c] for c in common], [self.kept[c] for c in common])
                step = wrap_signed(raw - now + before - self.kept_raw, BIAS_W)
            else:
                step = wrap_signed(raw - self.kept_raw, BIAS_W)
            if not self.any_valid:
                self.toffs = 0
            else:
                x = sat64(self.toffs + step)
                limit = slew << 16
                self.toffs = x - limit if x > limit else (x + limit if x < -limit else 0)
            bias = wrap_signed(raw - self.toffs, BIAS_W)

            correction = step_sum << 32
            raw = wrap_signed(raw + correction, BIAS_W)
            bias = wrap_signed(bias + correction, BIAS_W)
            self.kept = [wrap_signed(residual[c] + correction, BIAS_W) if measured[c] else 0
                         for c in range(NCH)]
            self.kept_used = used
            self.kept_gen = [latches[c].gen for c in range(NCH)]
            self.kept_weight = list(weights)
            self.corrected = [False] * NCH
            self.wrapped = [c in wraps_at_start for c in range(NCH)]
            self.kept_raw = raw
            self.any_valid = True
            if mark:
                self.holdover_mark = False
            self.out = dict(valid=1, bias=bias, raw=raw, toffs=self.toffs,
                            used=sum(1 << c for c in members), count=len(members), tick=tick)
        else:
            if step_sum:
                self.time_step(step_sum)
            self.out = dict(self.out, valid=0, used=0, count=0, tick=tick)

        correction = step_sum << 32
        self.residual = [wrap_signed(residual[c] + correction, BIAS_W) if measured[c] else 0
                         for c in range(NCH)]
        self.status = [int(used[c]) | (int(measured[c]) << 1) | (int(rejected[c]) << 2)
                       for c in range(NCH)]
        return self.out
