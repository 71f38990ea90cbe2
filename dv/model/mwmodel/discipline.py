from .fixed import clamp, mask, round_shift, signed, wrap_signed

BIAS_W = 64
DAC_W = 20
NCO_W = 32
AID_DIV = 1540
DRIFT_MAX = (1 << 52) - 1
RATE_IN_MAX = (1 << 47) - 1
BSS_MAX = (1 << 47) - 1
MISS_MAX = 65535

STEER_NORMAL = 0
STEER_HOLDOVER = 1


def sat64(value):
    return clamp(value, -(1 << 63), (1 << 63) - 1)


def gain_fields(word):
    word &= mask(32)
    return word >> 27, signed(word, 27)


def gain_word(value):
    """Nearest gain word to a real value, keeping the widest mantissa."""
    if value == 0:
        return 0
    for exponent in range(32):
        mantissa = int(round(value * 2.0 ** (exponent + 8)))
        if abs(mantissa) >= 1 << 25 or exponent == 31:
            mantissa = clamp(mantissa, -(1 << 26), (1 << 26) - 1)
            return (exponent << 27) | (mantissa & mask(27))
    return 0


def gain_value(word):
    exponent, mantissa = gain_fields(word)
    return mantissa * 2.0 ** -(exponent + 8)


def gmul(word, value):
    exponent, mantissa = gain_fields(word)
    return sat64(round_shift(mantissa * value, exponent + 8))


def rate(delta, period):
    magnitude = min(abs(delta), RATE_IN_MAX) << 16
    quotient, remainder = divmod(magnitude, period)
    if 2 * remainder >= period:
        quotient += 1
    return -quotient if delta < 0 else quotient


def filt(value, target, shift):
    return value + round_shift(target - value, shift)


def steady_bias(drift, period, ki_word):
    exponent, mantissa = gain_fields(ki_word)
    if mantissa == 0:
        return 0
    product = drift * period
    quotient = (abs(product) << exponent) // abs(mantissa)
    magnitude = min((quotient + 128) >> 8, BSS_MAX)
    return -magnitude if (product < 0) != (mantissa < 0) else magnitude


def aid_words(word, gain, reference):
    carrier = round_shift(signed(gain, 32) * (word - reference), 16)
    carrier = clamp(carrier, -(1 << 31), (1 << 31) - 1)
    code = carrier // AID_DIV
    return carrier, code, carrier - AID_DIV * code


class Shadow:
    def __init__(self, steer=0, kp=0, ki=0, avg_shift=0, rate_shift=0, drift_shift=0):
        self.steer = steer
        self.kp = kp
        self.ki = ki
        self.avg_shift = avg_shift
        self.rate_shift = rate_shift
        self.drift_shift = drift_shift

    def copy(self):
        return Shadow(self.steer, self.kp, self.ki, self.avg_shift, self.rate_shift,
                      self.drift_shift)


class Config:
    def __init__(self):
        self.dac_center = 0x80000
        self.dac_min = 0
        self.dac_max = 0xFFFFF
        self.aid_gain = 0
        self.aid_ref = 0x80000
        self.hold_n = 10


class Discipline:
    """Fixed-point disciplining loop, one call per edge and per solution."""

    def __init__(self, config=None):
        self.config = config or Config()
        self.reset()

    def reset(self):
        self.active = Shadow()
        self.waiting = None
        self.preset = 0
        self.preset_armed = False
        self.integ = 0
        self.drift = 0
        self.b_last = 0
        self.b_avg = 0
        self.rate = 0
        self.holdover = False
        self.kp_eff = 0
        self.prev_valid = False
        self.prev_period = 0
        self.miss = 0
        self.auto = False
        self.rest = 0
        self.integ_ref = 0
        self.ref_set = False
        self.kp_ref = 0
        self.ki_ref = 0
        self.period_ref = 0
        self.toffs_last = 0
        self.seen_valid = False
        self.sat_hi = False
        self.sat_lo = False
        self.dac_word = 0
        self.aid = (0, 0, 0)

    # limits in 32.32 DAC LSBs
    def bound(self, value):
        high = (self.config.dac_max - self.config.dac_center) << 32
        low = (self.config.dac_min - self.config.dac_center) << 32
        if value > high:
            return high
        if value < low:
            return low
        return value

    def edge(self, shadow, preset_arm=False, preset=0, step=None):
        """Edge clock: shadow values wait for the next processing."""
        self.waiting = shadow.copy()
        event = False
        if preset_arm:
            self.preset = signed(preset, 64)
            self.preset_armed = True
            event = True
        if step is not None:
            self.time_step(step)
        return event

    def time_step(self, step):
        self.b_last = wrap_signed(self.b_last + (step << 32), BIAS_W)
        self.b_avg = wrap_signed(self.b_avg + (step << 32), BIAS_W)

    def solve(self, valid, bias, period, step=None, late_step=0, toffs=0):
        """One processing. step is a step in the sol_done clock, late_step the
        sum of steps during the processing, toffs the solution's transition offset."""
        cfg = self.config
        b = signed(bias, 64)
        toffs = signed(toffs, 64)
        if step is not None:
            b = wrap_signed(b + (step << 32), BIAS_W)
            self.time_step(step)
        out = dict(dac_valid=0, dac_word=0, sat_evt=0, holdover_evt=0)

        # waiting values
        if self.waiting is not None:
            self.active = self.waiting
            self.waiting = None
        act = self.active

        # automatic holdover
        if act.steer == STEER_NORMAL:
            if valid:
                self.miss = 0
                self.auto = False
            else:
                self.miss = min(self.miss + 1, MISS_MAX)
                if cfg.hold_n != 0 and self.miss >= cfg.hold_n and not self.auto:
                    self.auto = True
                    out["holdover_evt"] = 1
        else:
            self.miss = 0
            self.auto = False
        hold = act.steer == STEER_HOLDOVER or self.auto
        measure_only = act.steer >= 2

        # gain transition
        kp_eff = 0 if (hold or measure_only) else act.kp & mask(32)
        if hold and not self.holdover:
            x = steady_bias(self.drift, self.period_ref, self.ki_ref)
            self.integ = self.bound(self.integ_ref + gmul(self.kp_ref, x))
        elif kp_eff != self.kp_eff:
            x = self.b_last
            self.integ = self.bound(self.integ + gmul(self.kp_eff, x) - gmul(kp_eff, x))

        # preset; a loop event rests the drift for one drift time constant
        if self.preset_armed:
            self.integ = self.bound(self.preset)
            self.set_reference(act, period)
        slewing = bool(valid) and toffs != self.toffs_last
        if kp_eff != self.kp_eff or self.preset_armed or slewing:
            self.rest = 1 << act.drift_shift
        self.preset_armed = False
        if valid:
            self.toffs_last = toffs

        # measurement
        same_period = self.prev_valid and period == self.prev_period
        if valid:
            if same_period:
                self.rate = filt(self.rate, rate(b - self.b_last, period), act.rate_shift)
            if self.seen_valid:
                self.b_avg = filt(self.b_avg, b, act.avg_shift)
            else:
                self.b_avg = b
                self.seen_valid = True

        # loop
        run = False
        if not hold and not measure_only and valid:
            inc = gmul(act.ki, b)
            pterm = gmul(act.kp, b)
            run = True
        elif hold:
            inc = round_shift(self.drift * period, 16)
            pterm = 0
            run = True
        if run:
            integ1 = self.bound(self.integ + inc)
            word = cfg.dac_center + round_shift(sat64(pterm + integ1), 32)
            if (word > cfg.dac_max and inc > 0) or (word < cfg.dac_min and inc < 0):
                integ1 = self.integ
                word = cfg.dac_center + round_shift(sat64(pterm + integ1), 32)
            if not hold and same_period and self.rest == 0:
                self.drift = clamp(filt(self.drift, rate(integ1 - self.integ, period),
                                        act.drift_shift), -DRIFT_MAX, DRIFT_MAX)
            self.integ = integ1

            # dac word
            self.sat_hi = word > cfg.dac_max
            self.sat_lo = not self.sat_hi and word < cfg.dac_min
            if self.sat_hi:
                word = cfg.dac_max
            elif self.sat_lo:
                word = cfg.dac_min
            out["sat_evt"] = int(self.sat_hi or self.sat_lo)
            out["dac_valid"] = 1
            out["dac_word"] = word

        # reference integrator
        if run and not hold and self.rest == 0:
            self.set_reference(act, period)
        elif not self.ref_set:
            self.integ_ref = self.integ
        else:
            self.integ_ref = self.bound(self.integ_ref + round_shift(self.drift * period, 16))

        # bookkeeping
        if run and not hold and self.rest:
            self.rest -= 1
        if valid:
            self.b_last = b
        self.prev_valid = bool(valid)
        self.prev_period = period
        self.holdover = hold
        self.kp_eff = kp_eff
        if late_step:
            self.time_step(late_step)
        return out

    def set_reference(self, act, period):
        self.integ_ref = self.integ
        self.ref_set = True
        self.kp_ref = act.kp & mask(32)
        self.ki_ref = act.ki & mask(32)
        self.period_ref = period

    def frame(self, word):
        """A frame starts with word: the aid it will show at the frame's end."""
        self.dac_word = word
        self.aid = aid_words(word, self.config.aid_gain, self.config.aid_ref)
        return self.aid

    def status(self):
        return dict(
            disc_bias=self.b_last,
            disc_rate=0 if self.holdover else self.rate,
            holdover=int(self.holdover),
            integ=self.integ,
            drift=self.drift,
            bavg=self.b_avg,
            stat_dac_word=self.dac_word,
            sat_hi=int(self.sat_hi),
            sat_lo=int(self.sat_lo),
        )


class DisciplineDouble:
    """The same loop in double precision, without rounding or word limits."""

    def __init__(self, config=None):
        self.config = config or Config()
        self.active = Shadow()
        self.waiting = None
        self.integ = 0.0
        self.drift = 0.0
        self.b_last = 0.0
        self.b_avg = 0.0
        self.rate = 0.0
        self.holdover = False
        self.kp_eff = 0.0
        self.prev_valid = False
        self.prev_period = 0
        self.miss = 0
        self.auto = False
        self.seen_valid = False
        self.u = 0.0
        self.preset = 0.0
        self.preset_armed = False
        self.rest = 0
        self.kp_word = 0
        self.integ_ref = 0.0
        self.ref_set = False
        self.kp_ref = 0.0
        self.ki_ref = 0.0
        self.period_ref = 0
        self.toffs_last = 0.0

    def bound(self, value):
        high = float(self.config.dac_max - self.config.dac_center)
        low = float(self.config.dac_min - self.config.dac_center)
        if value > high:
            return high
        if value < low:
            return low
        return value

    def edge(self, shadow, preset_arm=False, preset=0, step=None):
        self.waiting = shadow.copy()
        if preset_arm:
            self.preset = signed(preset, 64) / 2.0 ** 32
            self.preset_armed = True
        if step is not None:
            self.b_last += step
            self.b_avg += step

    def set_reference(self, kp, ki, period):
        self.integ_ref = self.integ
        self.ref_set = True
        self.kp_ref = kp
        self.ki_ref = ki
        self.period_ref = period

    def solve(self, valid, bias, period, toffs=0.0):
        """bias in ticks; returns the DAC offset from the centre, unrounded, or None."""
        cfg = self.config
        b = bias
        if self.waiting is not None:
            self.active = self.waiting
            self.waiting = None
        act = self.active
        kp = gain_value(act.kp)
        ki = gain_value(act.ki)
        if act.steer == STEER_NORMAL:
            if valid:
                self.miss = 0
                self.auto = False
            else:
                self.miss += 1
                if cfg.hold_n != 0 and self.miss >= cfg.hold_n:
                    self.auto = True
        else:
            self.miss = 0
            self.auto = False
        hold = act.steer == STEER_HOLDOVER or self.auto
        measure_only = act.steer >= 2
        kp_eff = 0.0 if (hold or measure_only) else kp
        kp_word = 0 if (hold or measure_only) else act.kp & mask(32)
        switch = kp_word != self.kp_word
        if hold and not self.holdover:
            x = self.drift * self.period_ref / self.ki_ref if self.ki_ref != 0 else 0.0
            self.integ = self.bound(self.integ_ref + self.kp_ref * x)
        elif switch:
            self.integ = self.bound(self.integ + (self.kp_eff - kp_eff) * self.b_last)
        if self.preset_armed:
            self.integ = self.bound(self.preset)
            self.set_reference(kp, ki, period)
        slewing = bool(valid) and toffs != self.toffs_last
        if switch or self.preset_armed or slewing:
            self.rest = 1 << act.drift_shift
        self.preset_armed = False
        if valid:
            self.toffs_last = toffs
        same_period = self.prev_valid and period == self.prev_period
        if valid:
            if same_period:
                self.rate += ((b - self.b_last) / period - self.rate) / 2.0 ** act.rate_shift
            if self.seen_valid:
                self.b_avg += (b - self.b_avg) / 2.0 ** act.avg_shift
            else:
                self.b_avg = b
                self.seen_valid = True
        result = None
        run = False
        if not hold and not measure_only and valid:
            inc = ki * b
            pterm = kp * b
            run = True
        elif hold:
            inc = self.drift * period
            pterm = 0.0
            run = True
        if run:
            integ1 = self.bound(self.integ + inc)
            offset = pterm + integ1
            word = cfg.dac_center + offset
            if (word > cfg.dac_max and inc > 0) or (word < cfg.dac_min and inc < 0):
                integ1 = self.integ
                offset = pterm + integ1
            if not hold and same_period and self.rest == 0:
                self.drift += ((integ1 - self.integ) / period - self.drift) / 2.0 ** act.drift_shift
            self.integ = integ1
            high = cfg.dac_max - cfg.dac_center
            low = cfg.dac_min - cfg.dac_center
            self.u = high if offset > high else (low if offset < low else offset)
            result = self.u
        if run and not hold and self.rest == 0:
            self.set_reference(kp, ki, period)
        elif not self.ref_set:
            self.integ_ref = self.integ
        else:
            self.integ_ref = self.bound(self.integ_ref + self.drift * period)
        if run and not hold and self.rest:
            self.rest -= 1
        if valid:
            self.b_last = b
        self.prev_valid = bool(valid)
        self.prev_period = period
        self.holdover = hold
        self.kp_eff = kp_eff
        self.kp_word = kp_word
        return result
