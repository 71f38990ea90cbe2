#!/usr/bin/env python3
import argparse
import copy
import os
import random

from mwmodel.discipline import (Config, Discipline, DisciplineDouble, Shadow, gain_fields,
                                gain_value, gain_word, gmul, rate, sat64, steady_bias)
from mwmodel.fixed import hex_word, mask, round_shift, signed
from mwmodel.oscillator import (STATE_FRAC, TICKS_PER_SECOND, Oscillator, load_scenario,
                                measure, state_to_ticks)

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
TICK_PS = 1e12 / TICKS_PER_SECOND


def loop_gains(dac_gain, time_constant, damping, period_ms):
    slope = abs(dac_gain) * TICKS_PER_SECOND
    sign = 1.0 if dac_gain < 0 else -1.0
    kp = sign * 2.0 * damping / (slope * time_constant)
    ki = sign * (period_ms * 1e-3) / (slope * time_constant ** 2)
    return gain_word(kp), gain_word(ki)


def on_boundary(product, shift, direction=1):
    """One more unit of the product (one less with direction -1) moves rnd(product, shift)."""
    return round_shift(product + direction, shift) != round_shift(product, shift)


def gain_boundary(word, value, direction=1):
    exponent, mantissa = gain_fields(word)
    product = mantissa * value
    return (sat64(round_shift(product + direction, exponent + 8))
            != sat64(round_shift(product, exponent + 8)))


def boundary_factors(known, shift, residue):
    """Base and modulus of the magnitudes x with |known x| mod 2^shift = residue, or None."""
    zeros = (abs(known) & -abs(known)).bit_length() - 1
    if residue % (1 << zeros):
        return None
    modulus = 1 << (shift - zeros)
    return (residue >> zeros) * pow(abs(known) >> zeros, -1, modulus) % modulus, modulus


class Bench:
    """Writes one vector file and steps the model alongside it."""

    def __init__(self, path):
        self.handle = open(path, "w")
        self.config = Config()
        self.model = Discipline(self.config)
        self.double = None
        self.shadow = Shadow()
        self.preset = 0
        self.preset_arm = 0
        self.period = 1000
        self.epochs = 0
        self.osc = None
        self.preset_events = 0
        self.toffs = 0

    def line(self, *words):
        self.handle.write(" ".join(str(word) for word in words) + "\n")

    def close(self):
        self.handle.close()

    def set_config(self, **values):
        for key, value in values.items():
            setattr(self.config, key, value)
        c = self.config
        self.line("C", hex_word(c.dac_center, 20), hex_word(c.dac_min, 20), hex_word(c.dac_max, 20),
                  hex_word(c.aid_gain, 32), hex_word(c.aid_ref, 20), hex_word(c.hold_n, 16))
        # the limits reach the integrator bound two clocks after a change
        self.line("W", 3)

    def set_shadow(self, preset=None, preset_arm=None, **values):
        for key, value in values.items():
            setattr(self.shadow, key, value)
        if preset is not None:
            self.preset = preset
        if preset_arm is not None:
            self.preset_arm = preset_arm
        s = self.shadow
        self.line("H", s.steer, hex_word(s.kp, 32), hex_word(s.ki, 32), hex_word(s.avg_shift, 5),
                  hex_word(s.rate_shift, 5), hex_word(s.drift_shift, 5), hex_word(self.preset, 64),
                  self.preset_arm)

    def set_toffs(self, toffs):
        self.toffs = toffs
        self.line("Z", hex_word(toffs, 64))

    def _edge_model(self, step):
        event = self.model.edge(self.shadow, self.preset_arm, self.preset, step)
        self.preset_events += int(event)
        if self.double is not None:
            self.double.edge(self.shadow, self.preset_arm, self.preset, step)
        if step is not None and self.osc is not None:
            self.osc_state += step << STATE_FRAC
            self.double_state += float(step)
        return event

    def _disarm(self):
        # the register block clears the one-shot arm when the edge takes it
        if self.preset_arm:
            self.set_shadow(preset_arm=0)

    def edge(self, period=None, step=None):
        self.line("E", 1 if step is not None else 0, hex_word(step or 0, 32),
                  hex_word(period or self.period, 10))
        self._edge_model(step)
        self._disarm()
        if period:
            self.period = period

    def _expect(self, out):
        if out["dac_valid"]:
            carrier, code, remainder = self.model.frame(out["dac_word"])
        else:
            carrier, code, remainder = self.model.aid
        st = self.model.status()
        self.line("X", out["dac_valid"], hex_word(out["dac_word"], 20), hex_word(st["disc_bias"], 64),
                  hex_word(st["disc_rate"], 64), st["holdover"], hex_word(st["integ"], 64),
                  hex_word(st["drift"], 64), hex_word(st["bavg"], 64),
                  hex_word(st["stat_dac_word"], 20), st["sat_hi"], st["sat_lo"], out["sat_evt"],
                  out["holdover_evt"], self.preset_events, hex_word(carrier, 32),
                  hex_word(code, 32), hex_word(remainder, 11))
        self.epochs += 1
        self.preset_events = 0
        return out

    def solve(self, valid, bias, edge_delay=0, step=None):
        """A solution; an edge (with an optional step) can meet its processing."""
        self.line("S", int(valid), hex_word(bias, 64), hex_word(edge_delay, 16),
                  1 if step is not None else 0, hex_word(step or 0, 32))
        out = self.model.solve(valid, signed(bias, 64), self.period,
                               late_step=step if edge_delay else 0, toffs=self.toffs)
        if edge_delay:
            self.preset_events += int(self.model.edge(self.shadow, self.preset_arm, self.preset))
            self._disarm()
        return self._expect(out)

    def solve_then_step(self, valid, bias, step):
        """A solution, then an edge with a step in its disc_done clock."""
        self.line("Y", int(valid), hex_word(bias, 64), hex_word(step, 32))
        out = self.model.solve(valid, signed(bias, 64), self.period, toffs=self.toffs)
        self.preset_events += int(self.model.edge(self.shadow, self.preset_arm, self.preset,
                                                  step))
        self._disarm()
        return self._expect(out)

    def edge_and_solve(self, valid, bias, step=None):
        self.line("B", 1 if step is not None else 0, hex_word(step or 0, 32), int(valid),
                  hex_word(bias, 64))
        out = self.model.solve(valid, signed(bias, 64), self.period, step=step, toffs=self.toffs)
        self.preset_events += int(self.model.edge(self.shadow, self.preset_arm, self.preset))
        self._disarm()
        return self._expect(out)

    def reset(self, clocks=3):
        self.line("R", hex_word(clocks, 8))
        self.model.reset()
        self.preset_events = 0

    def cut(self, valid, bias, delay, clocks=2):
        self.line("T", int(valid), hex_word(bias, 64), hex_word(delay, 16), hex_word(clocks, 8))
        self.model.reset()
        self.preset_events = 0

    # closed loop
    def start_oscillator(self, params, seed):
        self.osc = Oscillator(params, seed)
        self.osc_state = self.osc.initial_state()
        self.double = DisciplineDouble(self.config)
        self.double.active = self.model.active.copy()
        self.double_state = state_to_ticks(self.osc_state)
        self.osc_center = self.osc.params["dac_center"]
        self.dac_in_force = self.osc_center
        self.double_offset = 0.0
        self.double_gain = self.osc.params["dac_gain"] * 81840.0
        self.max_error = 0
        self.line("O", hex_word(self.osc_state, 128), hex_word(self.osc.gain_q, 128),
                  hex_word(self.osc_state, 128), hex_word(self.osc_center, 20))

    def loop_epoch(self, valid=True, edge=True, period=None):
        if edge:
            self.edge(period)
        noise = self.osc.measurement_noise()
        bias = measure(self.osc_state, noise) - self.toffs
        self.line("L", int(valid), hex_word(noise, 64), hex_word(bias, 64))
        out = self.model.solve(valid, bias, self.period, toffs=self.toffs)
        self._expect(out)
        if out["dac_valid"]:
            self.dac_in_force = out["dac_word"]
        offset = self.double.solve(valid, self.double_state + (noise - self.toffs) / 2.0 ** 32,
                                   self.period, self.toffs / 2.0 ** 32)
        if offset is not None:
            self.double_offset = offset
        free = self.osc.free_increment(self.period)
        self.osc_state += free + self.osc.dac_increment(self.period, self.dac_in_force - self.osc_center)
        self.double_state += free / 2.0 ** STATE_FRAC + self.double_gain * self.period * self.double_offset
        double_q = int(round(self.double_state * 2.0 ** STATE_FRAC))
        self.line("N", hex_word(free, 128), hex_word(double_q, 128), hex_word(self.period, 16))
        error = abs(self.osc_state - double_q)
        self.max_error = max(self.max_error, error)
        return out

    def state_ns(self, state=None):
        return state_to_ticks(self.osc_state if state is None else state) * TICK_PS / 1000.0


def setup_loop(bench, scenario, seed):
    loop = scenario["loop"]
    osc = scenario["oscillator"]
    period = scenario["period_ms"]
    kp, ki = loop_gains(osc["dac_gain"], loop["time_constant_s"], loop["damping"], period)
    bench.set_config(dac_center=osc["dac_center"], dac_min=0, dac_max=0xFFFFF, aid_gain=0x2800,
                     aid_ref=osc["dac_center"], hold_n=10)
    bench.line("P", 2)
    preset = int(loop.get("preset_lsb", 0)) << 32
    bench.set_shadow(steer=0, kp=kp, ki=ki, avg_shift=loop["avg_shift"],
                     rate_shift=loop["rate_shift"], drift_shift=loop["drift_shift"],
                     preset=preset, preset_arm=int(preset != 0))
    bench.edge(period)
    bench.start_oscillator(osc, seed)
    return kp, ki


def scenario_loop(out, seed):
    scenario = load_scenario(os.path.join(CASES, "discipline_loop.json"))
    bench = Bench(os.path.join(out, "disc_loop.vec"))
    bench.reset()
    setup_loop(bench, scenario, seed)
    for _ in range(scenario["epochs"]):
        bench.loop_epoch()
    bench.line("F", 1, hex_word(scenario["target_ps"], 32))
    print("loop: max |fixed - double| %.4f ns over %d epochs (target %.3f ns)" % (
        bench.state_ns(bench.max_error), scenario["epochs"], scenario["target_ps"] / 1000.0))
    bench.close()


def scenario_holdover(out, seed):
    scenario = load_scenario(os.path.join(CASES, "discipline_holdover.json"))
    bench = Bench(os.path.join(out, "disc_holdover.vec"))
    bench.reset()
    setup_loop(bench, scenario, seed)
    for _ in range(scenario["learn_epochs"]):
        bench.loop_epoch()
    start = bench.osc_state
    bench.set_shadow(steer=1)
    bench.line("F", 2, 0)
    for _ in range(scenario["holdover_epochs"]):
        bench.loop_epoch()
    bench.line("F", 3, hex_word(scenario["target_ps"], 32))
    print("holdover: error %.3f ns at the end, moved %.3f ns, drift %g LSB/ms (target %.1f ns)" % (
        bench.state_ns(), bench.state_ns(bench.osc_state - start),
        bench.model.drift / 2.0 ** 48, scenario["target_ps"] / 1000.0))
    bench.close()


def disturb(bench, nanoseconds):
    """Phase jump of the oscillator, seen by both loops."""
    ticks = nanoseconds * 1e-9 * TICKS_PER_SECOND
    delta = int(round(ticks * 2.0 ** STATE_FRAC))
    bench.osc_state += delta
    bench.double_state += ticks
    bench.line("J", hex_word(delta, 128), hex_word(delta, 128))


def directed_loop(out, name, seed, time_constant=300.0, drift_shift=8, preset_lsb=None,
                  period=1000):
    scenario = load_scenario(os.path.join(CASES, "discipline_loop.json"))
    scenario["loop"]["time_constant_s"] = time_constant
    scenario["loop"]["drift_shift"] = drift_shift
    scenario["period_ms"] = period
    if preset_lsb is not None:
        scenario["loop"]["preset_lsb"] = preset_lsb
    bench = Bench(os.path.join(out, name + ".vec"))
    bench.reset()
    setup_loop(bench, scenario, seed)
    return bench, scenario


def word_steps(bench, epochs, **options):
    words = []
    for _ in range(epochs):
        out = bench.loop_epoch(**options)
        if out["dac_valid"]:
            words.append(out["dac_word"])
    return [abs(b - a) for a, b in zip(words, words[1:])]


def scenario_tc_switch(out, seed):
    """Time constant switched three times during a 5 us pull-in."""
    bench, scenario = directed_loop(out, "disc_tc_switch", seed, time_constant=30.0,
                                    preset_lsb=2000)
    disturb(bench, 5000.0)
    osc = scenario["oscillator"]
    for tau in (1000.0, 30.0, 300.0):
        word_steps(bench, 8)
        kp_old = gain_value(bench.shadow.kp)
        kp, ki = loop_gains(osc["dac_gain"], tau, 0.707, 1000)
        bench.set_shadow(kp=kp, ki=ki)
        before = bench.model.b_last / 2.0 ** 32
        bench.loop_epoch()
        after = bench.model.b_last / 2.0 ** 32
        # bumpless: the word moves by Kp_new db + Ki_new b; dropping the transfer of
        # (Kp_old - Kp_new) b into I would add that term as a jump
        limit = abs(gain_value(kp) * (after - before)) + abs(gain_value(ki) * after) + 2
        jump = abs((kp_old - gain_value(kp)) * before)
        assert jump > 4 * limit, "the steer is too small to show a bump"
        bench.line("K", hex_word(int(limit), 32))
    word_steps(bench, 200)
    bench.close()


def scenario_saturation(out, seed):
    """DAC limits narrower than the oscillator offset: clamp, then recovery."""
    bench, scenario = directed_loop(out, "disc_saturation", seed, time_constant=100.0)
    center = bench.config.dac_center
    bench.set_config(dac_min=center - 1200, dac_max=center + 1200)
    high = 1200 << 32
    low = -1200 << 32
    for epoch in range(400):
        bench.loop_epoch()
        bench.line("Q", hex_word(high, 64), hex_word(low, 64))
    disturb(bench, -20000.0)
    for epoch in range(300):
        bench.loop_epoch()
        bench.line("Q", hex_word(high, 64), hex_word(low, 64))
    bench.set_config(dac_min=center - 600, dac_max=center + 600)
    for epoch in range(300):
        bench.loop_epoch()
        bench.line("Q", hex_word(600 << 32, 64), hex_word(-600 << 32, 64))
    bench.set_config(dac_min=0, dac_max=0xFFFFF)
    for epoch in range(600):
        bench.loop_epoch()
    bench.close()


def scenario_limit_change(out, seed):
    """Limits moved past the integrator, and DAC_MIN set above DAC_MAX, in steering
    and in holdover."""
    bench, scenario = directed_loop(out, "disc_limit_change", seed, time_constant=100.0)
    center = bench.config.dac_center
    for epoch in range(300):
        bench.loop_epoch()
    for low, high in ((center - 3000, center + 100), (center - 100, center + 3000)):
        bench.set_config(dac_min=low, dac_max=high)
        for epoch in range(30):
            bench.loop_epoch()
        bench.set_config(dac_min=0, dac_max=0xFFFFF)
        for epoch in range(100):
            bench.loop_epoch()
    for low, high in ((center + 10, center - 10), (center + 3000, center - 3000),
                      (center - 10, center - 20), (center + 20, center + 10)):
        bench.set_config(dac_min=low, dac_max=high)
        for epoch in range(20):
            bench.loop_epoch()
        bench.set_shadow(steer=1)
        for epoch in range(5):
            bench.loop_epoch()
        bench.set_shadow(steer=0)
        bench.set_config(dac_min=0, dac_max=0xFFFFF)
        for epoch in range(100):
            bench.loop_epoch()
    bench.close()


def scenario_holdover_cycle(out, seed):
    """Automatic and commanded holdover entry and exit."""
    bench, scenario = directed_loop(out, "disc_holdover_cycle", seed, preset_lsb=1960,
                                    drift_shift=10)
    bench.set_config(hold_n=5)
    for _ in range(6000):
        bench.loop_epoch()
    # outage: automatic holdover after HOLD_N epochs, then back
    for _ in range(300):
        bench.loop_epoch(valid=False)
    for _ in range(600):
        bench.loop_epoch()
    # commanded holdover and exit, and holdover commanded during an outage
    bench.set_shadow(steer=1)
    for _ in range(300):
        bench.loop_epoch()
    bench.set_shadow(steer=0)
    for _ in range(600):
        bench.loop_epoch()
    for _ in range(3):
        bench.loop_epoch(valid=False)
    bench.set_shadow(steer=1)
    for _ in range(10):
        bench.loop_epoch(valid=False)
    bench.set_shadow(steer=0)
    for _ in range(20):
        bench.loop_epoch(valid=False)
    for _ in range(400):
        bench.loop_epoch()
    # hold count disabled: no automatic holdover
    bench.set_config(hold_n=0)
    for _ in range(30):
        bench.loop_epoch(valid=False)
    for _ in range(50):
        bench.loop_epoch()
    bench.close()


def scenario_holdover_pullin(out, seed):
    """An outage ends 300 ns off; a second one starts while the loop removes it
    (b_avg near 100 ns) and lasts 14,400 epochs."""
    bench, scenario = directed_loop(out, "disc_holdover_pullin", seed, preset_lsb=1960,
                                    drift_shift=12)
    bench.set_config(hold_n=10)
    for _ in range(20000):
        bench.loop_epoch()
    for epoch in range(600):
        if epoch == 300:
            disturb(bench, 300.0)
        bench.loop_epoch(valid=False)
    while abs(bench.model.b_avg) < ticks_q32(150.0):
        bench.loop_epoch()
    while abs(bench.model.b_avg) > ticks_q32(100.0):
        bench.loop_epoch()
    for _ in range(9):
        bench.loop_epoch(valid=False)
    entry = bench.osc_state
    bench.line("F", 2, 0)
    for _ in range(14400):
        bench.loop_epoch(valid=False)
    bench.line("F", 4, hex_word(300000, 32))
    print("holdover entered in a pull-in: moved %.1f ns over 14,400 epochs, drift %g LSB/ms" % (
        bench.state_ns(bench.osc_state - entry), bench.model.drift / 2.0 ** 48))
    bench.close()


def scenario_holdover_early(out, seed):
    """Cold pull-in at tau = 1,000 s of an oscillator that needs 20,000 LSB; an outage
    before the first drift rest has ended enters holdover from the pull-in integrator."""
    bench, scenario = directed_loop(out, "disc_holdover_early", seed, time_constant=1000.0,
                                    drift_shift=12)
    bench.osc.params["freq_offset"] = 2e-8
    bench.set_config(hold_n=10)
    for _ in range(1500):
        bench.loop_epoch()
    assert bench.model.rest > 0, "the outage must come within the first rest"
    kp = gain_value(bench.shadow.kp)
    limit = abs(kp * bench.model.b_last / 2.0 ** 32) + 2
    for _ in range(10):
        bench.loop_epoch(valid=False)
    assert bench.model.holdover
    # the first holdover word keeps the integrator; only the proportional term drops
    bench.line("K", hex_word(int(limit), 32))
    for _ in range(200):
        bench.loop_epoch(valid=False)
    for _ in range(1000):
        bench.loop_epoch()
    bench.close()


def scenario_holdover_slew(out, seed):
    """An outage ends 300 ns off and the solution slews the offset out at 0.05 ns per
    epoch for about 6,000 epochs, longer than the 4,096-epoch rest; a second outage of
    14,400 epochs starts 5,000 epochs after the first."""
    bench, scenario = directed_loop(out, "disc_holdover_slew", seed, preset_lsb=1960,
                                    drift_shift=12)
    bench.set_config(hold_n=10)
    limit = ticks_q32(0.05)
    for _ in range(20000):
        bench.loop_epoch()
    praw = bench.model.b_last
    for epoch in range(600):
        if epoch == 300:
            disturb(bench, 300.0)
        bench.loop_epoch(valid=False)
    # the first valid epoch: the offset takes the whole error, then slews
    for epoch in range(5000):
        raw = measure(bench.osc_state, 0)
        if epoch == 0:
            offset = bench.toffs + raw - praw
        else:
            offset = bench.toffs
        offset = offset - limit if offset > limit else (offset + limit if offset < -limit else 0)
        bench.set_toffs(offset)
        bench.loop_epoch()
    assert bench.toffs != 0, "the offset must still slew at the second outage"
    for _ in range(9):
        bench.loop_epoch(valid=False)
    entry = bench.osc_state
    bench.line("F", 2, 0)
    for _ in range(14400):
        bench.loop_epoch(valid=False)
    bench.line("F", 4, hex_word(300000, 32))
    print("holdover entered in a slew: moved %.1f ns over 14,400 epochs" % (
        bench.state_ns(bench.osc_state - entry)))
    bench.close()


def scenario_holdover_steer_gain(out, seed):
    """Settled at tau = 3,000 s, then measure-only, then 14,400 epochs of holdover; and
    a gain change followed by holdover within the rest."""
    bench, scenario = directed_loop(out, "disc_holdover_steer_gain", seed,
                                    time_constant=3000.0, drift_shift=12, preset_lsb=2000)
    osc = scenario["oscillator"]
    for _ in range(30000):
        bench.loop_epoch()
    bench.set_shadow(steer=2)
    for _ in range(100):
        bench.loop_epoch()
    entry = bench.osc_state
    bench.set_shadow(steer=1)
    bench.line("F", 2, 0)
    for _ in range(14400):
        bench.loop_epoch()
    bench.line("F", 4, hex_word(300000, 32))
    print("holdover from measure-only: moved %.1f ns over 14,400 epochs" % (
        bench.state_ns(bench.osc_state - entry)))
    bench.set_shadow(steer=0)
    for _ in range(30000):
        bench.loop_epoch()
    kp, ki = loop_gains(osc["dac_gain"], 100.0, 0.707, 1000)
    bench.set_shadow(kp=kp, ki=ki)
    for _ in range(20):
        bench.loop_epoch()
    assert bench.model.rest > 0
    entry = bench.osc_state
    bench.set_shadow(steer=1)
    bench.line("F", 2, 0)
    for _ in range(14400):
        bench.loop_epoch()
    bench.line("F", 4, hex_word(300000, 32))
    print("holdover after a gain change: moved %.1f ns over 14,400 epochs" % (
        bench.state_ns(bench.osc_state - entry)))
    bench.close()


def scenario_drift_ties(out, seed):
    """Holdover increments and reference run-ons with drift * P on a rounding boundary of
    rnd(drift * P, 16), positive at an odd period and negative at an even one. A run-on in
    measure-only or resting epochs is shown by the holdover entry after it. Gain products
    and Dp stay off their boundaries."""
    bench = Bench(os.path.join(out, "disc_drift_ties.vec"))
    kp = gain_word(12.0)
    ki = gain_word(0.02)
    learn_period = 1000

    def products(valid, bias):
        """Products that the next processing forms, by the steps of the epoch processing."""
        model = bench.model
        act = model.waiting or model.active
        hold_n = bench.config.hold_n
        auto = act.steer == 0 and not valid and (
            model.auto or (hold_n != 0 and model.miss + 1 >= hold_n))
        hold = act.steer == 1 or auto
        measure_only = act.steer >= 2
        kp_eff = 0 if hold or measure_only else act.kp
        gains = []
        steady = None
        if hold and not model.holdover:
            steady = (model.drift * model.period_ref, model.ki_ref)
            gains.append((model.kp_ref, steady_bias(model.drift, model.period_ref, model.ki_ref)))
        elif kp_eff != model.kp_eff:
            gains += [(model.kp_eff, model.b_last), (kp_eff, model.b_last)]
        steering = valid and not hold and not measure_only
        if steering:
            gains += [(act.ki, bias), (act.kp, bias)]
        slewing = valid and signed(bench.toffs, 64) != model.toffs_last
        rest = 1 << act.drift_shift if (kp_eff != model.kp_eff or model.preset_armed
                                         or slewing) else model.rest
        run_on = None
        if not (steering and rest == 0) and (model.ref_set or model.preset_armed):
            run_on = model.drift * bench.period
        return dict(hold=hold, kp_eff=kp_eff, gains=gains, steady=steady, run_on=run_on,
                    increment=model.drift * bench.period if hold else None)

    def epoch(valid, bias, period):
        bench.edge(period)
        ticks = bias << 32
        formed = products(valid, ticks)
        for word, value in formed["gains"]:
            assert not gain_boundary(word, value), "gain product on its boundary"
        if formed["steady"] is not None:
            dp, ki_ref = formed["steady"]
            assert steady_bias(dp - 1, 1, ki_ref) == steady_bias(dp + 1, 1, ki_ref), \
                "Dp on a step of b_ss"
        model = bench.model
        if model.holdover:
            integ = model.integ
        else:
            steady = steady_bias(model.drift, model.period_ref, model.ki_ref)
            integ = model.bound(model.integ_ref + gmul(model.kp_ref, steady))
        integ_ref = model.integ_ref
        bench.solve(valid, ticks)
        assert model.holdover == formed["hold"] and model.kp_eff == formed["kp_eff"]
        # the aimed product reaches the integrator with no bound or refusal in the way
        if formed["hold"]:
            assert model.integ == integ + round_shift(formed["increment"], 16)
            assert model.bound(model.integ + 1) == model.integ + 1
        if formed["run_on"] is not None:
            assert model.integ_ref == integ_ref + round_shift(formed["run_on"], 16)
            assert model.bound(model.integ_ref + 1) == model.integ_ref + 1
        return formed

    def learn(biases, sign, periods):
        """From reset, steer through the rest and a few learning epochs, then take the
        learning bias nearest zero whose drift puts drift * P on a boundary of the given sign
        for one of the periods."""
        bench.reset()
        bench.set_config(dac_center=0x80000, dac_min=0, dac_max=0xFFFFF, aid_gain=0x2800,
                         aid_ref=0x80000, hold_n=3)
        bench.set_shadow(steer=0, kp=kp, ki=ki, avg_shift=3, rate_shift=2, drift_shift=2)
        for bias in biases:
            epoch(1, bias, learn_period)
        assert bench.model.rest == 0 and bench.model.ref_set
        for bias in sorted(range(-400, 401), key=lambda value: (abs(value), value)):
            trial = copy.deepcopy(bench.model)
            trial.edge(bench.shadow)
            trial.solve(1, bias << 32, learn_period)
            for period in periods:
                product = trial.drift * period
                if product != 0 and (product > 0) == (sign > 0) and on_boundary(product, 16):
                    epoch(1, bias, learn_period)
                    return period
        raise AssertionError("no learning bias puts drift * P on a boundary")

    def calm_period():
        return next(period for period in range(learn_period, 9, -1)
                    if not on_boundary(bench.model.drift * period, 16))

    # positive increment at an odd period, holdover by mode
    # a positive product at an even period is never on a boundary, because 2^15 - 1 is odd
    period = learn([40, 45, 50, 55, 60, 62], 1, range(11, 1001, 2))
    bench.set_shadow(steer=1)
    for _ in range(4):
        formed = epoch(1, 58, period)
        assert formed["increment"] > 0 and on_boundary(formed["increment"], 16)

    # negative increment at an even period, holdover after HOLD_N misses
    period = learn([-40, -45, -50, -55, -60, -62], -1, range(10, 1001, 2))
    calm = calm_period()
    for _ in range(bench.config.hold_n - 1):
        formed = epoch(0, 0, calm)
        assert not formed["hold"] and not on_boundary(formed["run_on"], 16)
    for _ in range(4):
        formed = epoch(0, 0, period)
        assert formed["hold"] and formed["increment"] < 0 and on_boundary(formed["increment"], 16)

    # negative run-on at an even period in measure-only mode, then holdover
    period = learn([-30, -35, -41, -47, -52, -56], -1, range(10, 1001, 2))
    calm = calm_period()
    bench.set_shadow(steer=2)
    for _ in range(3):
        formed = epoch(1, -57, period)
        assert formed["run_on"] < 0 and on_boundary(formed["run_on"], 16)
    bench.set_shadow(steer=1)
    for _ in range(2):
        formed = epoch(1, -57, calm)
        assert not on_boundary(formed["increment"], 16)

    # positive run-on at an odd period while resting after a gain change, then holdover
    period = learn([30, 36, 41, 47, 52, 56], 1, range(11, 1001, 2))
    calm = calm_period()
    bench.set_shadow(kp=gain_word(9.0), ki=gain_word(0.015))
    for _ in range(3):
        formed = epoch(1, 54, period)
        assert bench.model.rest > 0 and formed["run_on"] > 0 and on_boundary(formed["run_on"], 16)
    bench.set_shadow(steer=1)
    for _ in range(2):
        formed = epoch(1, 54, calm)
        assert not on_boundary(formed["increment"], 16)
    bench.close()


def ticks_q32(nanoseconds):
    return int(round(nanoseconds * 1e-9 * TICKS_PER_SECOND * 2 ** 32))


def scenario_measure_only(out, seed):
    bench, scenario = directed_loop(out, "disc_measure_only", seed, preset_lsb=1990)
    for _ in range(800):
        bench.loop_epoch()
    bench.set_shadow(steer=2)
    for _ in range(200):
        bench.loop_epoch()
    bench.set_shadow(steer=3)
    for _ in range(20):
        bench.loop_epoch()
    # leaving measure-only moves the word by Kp db + Ki b only
    bench.set_shadow(steer=0)
    before = bench.model.b_last / 2.0 ** 32
    bench.loop_epoch()
    after = bench.model.b_last / 2.0 ** 32
    limit = (abs(gain_value(bench.shadow.kp) * (after - before))
             + abs(gain_value(bench.shadow.ki) * after) + 2)
    bench.line("K", hex_word(int(limit), 32))
    word_steps(bench, 300)
    # measure-only straight into holdover and back
    bench.set_shadow(steer=2)
    for _ in range(50):
        bench.loop_epoch()
    bench.set_shadow(steer=1)
    for _ in range(50):
        bench.loop_epoch()
    bench.set_shadow(steer=0)
    for _ in range(200):
        bench.loop_epoch()
    bench.close()


def scenario_period_change(out, seed):
    """Period changed while the drift is learned, then holdover."""
    bench, scenario = directed_loop(out, "disc_period_change", seed, preset_lsb=1960,
                                    drift_shift=8)
    osc = scenario["oscillator"]
    for _ in range(3000):
        bench.loop_epoch()
    drift_before = bench.model.drift
    kp, ki = loop_gains(osc["dac_gain"], 300.0, 0.707, 100)
    bench.set_shadow(kp=kp, ki=ki, drift_shift=11)
    bench.loop_epoch(period=100)
    for _ in range(6000):
        bench.loop_epoch()
    kp, ki = loop_gains(osc["dac_gain"], 300.0, 0.707, 10)
    bench.set_shadow(kp=kp, ki=ki)
    bench.loop_epoch(period=10)
    for _ in range(3000):
        bench.loop_epoch()
    entry = bench.osc_state
    bench.set_shadow(steer=1)
    for _ in range(20000):
        bench.loop_epoch()
    print("period change: drift %g -> %g LSB/ms, holdover at 10 ms moved %.3f ns over 200 s" % (
        drift_before / 2.0 ** 48, bench.model.drift / 2.0 ** 48,
        bench.state_ns(bench.osc_state - entry)))
    # back to 1 s in holdover: the drift learned at 10 ms must still hold the time
    kp, ki = loop_gains(osc["dac_gain"], 300.0, 0.707, 1000)
    bench.set_shadow(kp=kp, ki=ki)
    bench.line("F", 2, 0)
    entry = bench.osc_state
    bench.loop_epoch(period=1000)
    for _ in range(14399):
        bench.loop_epoch()
    bench.line("F", 4, hex_word(300000, 32))
    print("holdover at 1 s after learning at 10 ms: moved %.1f ns over 14,400 epochs" % (
        bench.state_ns(bench.osc_state - entry)))
    bench.set_shadow(steer=0)
    for _ in range(200):
        bench.loop_epoch()
    bench.close()


def scenario_gain_ties(out, seed):
    """The Ki and Kp products of the Loop step on the rounding boundaries of gmul, from
    both sides, with both signs, odd and even mantissas and exponents 0 and 31 and some
    between. The integrator shows every Ki product, and a preset puts u on a boundary of
    rnd(u, 32) with every Kp product, so the DAC word shows it."""
    rng = random.Random(seed)
    bench = Bench(os.path.join(out, "disc_gain_ties.vec"))
    counts = {}

    def start():
        bench.reset()
        bench.set_config(dac_center=0x80000, dac_min=0, dac_max=0xFFFFF, aid_gain=0x2800,
                         aid_ref=0x80000, hold_n=10)
        bench.set_shadow(steer=0, kp=0, ki=0, avg_shift=4, rate_shift=3, drift_shift=4)
        bench.edge(1000)

    start()
    center = bench.config.dac_center

    def word(exponent, mantissa):
        return (exponent << 27) | (mantissa & mask(27))

    def tie_bias(gain, direction, sign, limit):
        # m b of the given sign with (|m b| mod 2^n) = 2^(n-1) - 1 where the move and the
        # sign agree, else 2^(n-1), and |gmul(gain, b)| up to limit
        exponent, mantissa = gain_fields(gain)
        shift = exponent + 8
        half = 1 << (shift - 1)
        factors = boundary_factors(mantissa, shift, half - 1 if direction * sign > 0 else half)
        if factors is None:
            return None
        base, modulus = factors
        top = min((limit << shift) // abs(mantissa), 10000 << 32)
        magnitude = base + rng.randint(0, max(0, (top - base) // modulus)) * modulus
        bias = magnitude if (mantissa > 0) == (sign > 0) else -magnitude
        product = mantissa * bias
        assert (product > 0) == (sign > 0)
        assert on_boundary(product, shift, direction)
        return bias

    # Ki products, Kp = 0
    ki_words = [word(0, 1), word(0, -3), word(0, (1 << 26) - 1), word(0, 6), word(0, -384),
                word(11, 64062561), word(20, 36444479), word(20, -36444479), word(24, 52480050),
                word(31, 671745), word(31, 671800), word(31, -(1 << 26)), word(31, (1 << 26) - 1)]
    for gain in ki_words:
        for direction in (1, -1):
            for sign in (1, -1):
                bias = tie_bias(gain, direction, sign, 100 << 32)
                if bias is None:
                    continue
                bench.set_shadow(ki=gain)
                bench.edge()
                integ = bench.model.integ
                inc = gmul(gain, bias)
                output = bench.solve(1, bias)
                moved = integ + inc + direction
                assert bench.model.integ == integ + inc and bench.model.bound(moved) == moved
                assert not output["sat_evt"]
                key = ("ki", direction, sign)
                counts[key] = counts.get(key, 0) + 1

    # Kp products, with u = pterm + I1 on a boundary that the same move crosses. The reset
    # clears the integrator and drift that the Ki products left, and every preset rests the
    # drift, so a word that differs can only come from its own epoch.
    start()
    ki = word(20, 36444479)
    kp_words = [word(0, 5), word(0, -((1 << 26) - 1)), word(0, -64), word(7, 56615288),
                word(12, 60389641), word(31, (1 << 26) - 1024), word(31, -((1 << 26) - 1))]
    for gain in kp_words:
        for direction in (1, -1):
            for sign in (1, -1):
                for side in (1, -1):
                    bias = tie_bias(gain, direction, sign, 2000 << 32)
                    if bias is None:
                        break
                    # the Ki product stays off its boundaries, so only the word can show a move
                    while gain_boundary(ki, bias, 1) or gain_boundary(ki, bias, -1):
                        bias = tie_bias(gain, direction, sign, 2000 << 32)
                    pterm = gmul(gain, bias)
                    inc = gmul(ki, bias)
                    fraction = (1 << 31) - 1 if direction * side > 0 else 1 << 31
                    u = side * ((rng.randint(0, 2000) << 32) + fraction)
                    preset = u - pterm - inc
                    bench.set_shadow(kp=gain, ki=ki, preset=preset, preset_arm=1)
                    bench.edge()
                    output = bench.solve(1, bias)
                    assert bench.model.integ == preset + inc
                    assert output["dac_word"] == center + round_shift(u, 32)
                    assert on_boundary(u, 32, direction)
                    assert (bench.config.dac_min <= output["dac_word"] + direction
                            <= bench.config.dac_max)
                    key = ("kp", direction, sign)
                    counts[key] = counts.get(key, 0) + 1
    for name in ("ki", "kp"):
        print("gain ties: %s products that one more rounds up, %d positive and %d negative; "
              "that one less rounds down, %d positive and %d negative" % (
                  name.capitalize(), counts[(name, 1, 1)], counts[(name, 1, -1)],
                  counts[(name, -1, 1)], counts[(name, -1, -1)]))
    bench.close()


def scenario_time_step(out, seed):
    """Steps correct b_last and b_avg at an edge, in the sol_done clock and during
    a processing, then holdover is entered from the corrected b_avg."""
    rng = random.Random(seed)
    bench = Bench(os.path.join(out, "disc_time_step.vec"))
    bench.reset()
    bench.set_config(dac_center=0x80000, dac_min=0, dac_max=0xFFFFF, aid_gain=0x1_0000,
                     aid_ref=0x7FF00, hold_n=4)
    kp, ki = loop_gains(-1e-12, 300.0, 0.707, 1000)
    bench.set_shadow(steer=0, kp=kp, ki=ki, avg_shift=4, rate_shift=3, drift_shift=6)
    bench.edge(1000)
    truth = 100 << 32

    def measure():
        return truth + rng.randint(-(1 << 31), 1 << 31)

    for kind in ("edge", "done", "processing", "done_negative", "disc_done"):
        for _ in range(40):
            bench.edge()
            bench.solve(1, measure())
        step = -100 if kind != "done_negative" else 250
        if kind == "edge":
            bench.edge(step=step)
            truth += step << 32
            bench.solve(1, measure())
        elif kind.startswith("done"):
            bench.edge_and_solve(1, measure(), step=step)
            truth += step << 32
        elif kind == "disc_done":
            bench.solve_then_step(1, measure(), step)
            truth += step << 32
        else:
            bench.solve(1, measure(), edge_delay=3, step=step)
            truth += step << 32
        for _ in range(5):
            bench.edge()
            bench.solve(1, measure())
        bench.set_shadow(steer=1)
        for _ in range(5):
            bench.edge()
            bench.solve(1, measure())
        bench.set_shadow(steer=0)
        truth = 100 << 32
    # a step while in holdover and with no valid measurement
    for _ in range(4):
        bench.edge()
        bench.solve(0, 0)
    bench.edge(step=-7)
    bench.solve(0, 0)
    bench.edge()
    bench.solve(1, measure())
    bench.close()


# delays of a step after sol_done that still meet the processing; its shortest took 346 clocks
# in steering, 226 in holdover, 183 in measure-only and 39 on an invalid epoch
STEP_VIEW_DELAYS = dict(steer=range(1, 344), holdover=range(1, 224), measure=range(1, 181),
                        invalid=range(1, 37))


def scenario_step_view(out, seed):
    """A step at an edge, in the sol_done clock, in every clock of a processing and in the
    disc_done clock, in steering, holdover and measure-only mode and on an invalid epoch.
    The testbench checks that the ports show each step in the clock after it, and the model
    the values at the end of every processing."""
    rng = random.Random(seed)
    bench = Bench(os.path.join(out, "disc_step_view.vec"))
    bench.reset()
    bench.set_config(dac_center=0x80000, dac_min=0, dac_max=0xFFFFF, aid_gain=0x1_0000,
                     aid_ref=0x7FF00, hold_n=0)
    kp, ki = loop_gains(-1e-12, 300.0, 0.707, 1000)
    bench.set_shadow(steer=0, kp=kp, ki=ki, avg_shift=4, rate_shift=3, drift_shift=2)
    bench.edge(1000)
    truth = 100 << 32

    def measure():
        return truth + rng.randint(-(1 << 31), 1 << 31)

    def step():
        return rng.choice([-1, 1]) * rng.randint(1, 4096)

    for kind, steer, valid in (("steer", 0, 1), ("holdover", 1, 1), ("measure", 2, 1),
                               ("invalid", 0, 0)):
        bench.set_shadow(steer=steer)
        for _ in range(4):
            bench.edge()
            bench.solve(valid, measure())
        d = step()
        bench.edge(step=d)
        truth += d << 32
        bench.solve(valid, measure())
        d = step()
        bench.edge_and_solve(valid, measure(), step=d)
        truth += d << 32
        d = step()
        bench.solve_then_step(valid, measure(), d)
        truth += d << 32
        for delay in STEP_VIEW_DELAYS[kind]:
            d = step()
            bench.solve(valid, measure(), edge_delay=delay, step=d)
            truth += d << 32
    bench.close()


def scenario_random(out, seed, name="disc_random"):
    rng = random.Random(seed * 1_000_003 + 17)
    bench = Bench(os.path.join(out, name + ".vec"))
    bench.reset()
    bench.line("P", rng.choice([1, 2, 3]))

    def random_gain():
        value = rng.choice([0.0, rng.uniform(-3000, 3000), rng.uniform(0.001, 200),
                            rng.uniform(1e-7, 1e-3)])
        if rng.random() < 0.1:
            return rng.getrandbits(32)
        return gain_word(value)

    def random_bias():
        return rng.choice([rng.randint(-(1 << 36), 1 << 36), rng.randint(-(1 << 44), 1 << 44),
                           rng.getrandbits(64), 0, (1 << 63) - 1, 1 << 63])

    bench.set_config(dac_center=0x80000, dac_min=0x1000, dac_max=0xF0000, aid_gain=0x2_8000,
                     aid_ref=0x80000, hold_n=3)
    bench.set_shadow(steer=0, kp=gain_word(60.0), ki=gain_word(0.1), avg_shift=3, rate_shift=2,
                     drift_shift=4)
    bench.edge(1000)
    for epoch in range(1500):
        roll = rng.random()
        if roll < 0.08:
            bench.set_shadow(steer=rng.choice([0, 0, 1, 2, 3]))
        elif roll < 0.14:
            bench.set_shadow(kp=random_gain(), ki=random_gain())
        elif roll < 0.17:
            bench.set_shadow(avg_shift=rng.randrange(32), rate_shift=rng.randrange(32),
                             drift_shift=rng.randrange(32))
        elif roll < 0.20:
            bench.set_shadow(preset=rng.choice([rng.getrandbits(64), rng.randint(-(1 << 45), 1 << 45)]),
                             preset_arm=1)
        elif roll < 0.24:
            # crossed limits have a test of their own
            center = rng.choice([0x80000, rng.getrandbits(20)])
            low, high = sorted((rng.choice([0, rng.getrandbits(20)]),
                                rng.choice([0xFFFFF, rng.getrandbits(20)])))
            # moves that leave I outside the bound have a test of their own
            integ = bench.model.integ >> 32
            low = min(low, center + integ - 1)
            high = max(high, center + integ + 1)
            if low < 0 or high > 0xFFFFF:
                center = bench.config.dac_center
                low = bench.config.dac_min
                high = bench.config.dac_max
            bench.set_config(dac_center=center, dac_min=low, dac_max=high,
                             aid_gain=rng.getrandbits(32), aid_ref=rng.getrandbits(20),
                             hold_n=rng.choice([0, 1, 2, 5, rng.getrandbits(16)]))
        elif roll < 0.26:
            bench.line("P", rng.choice([1, 2, 5]))
        elif roll < 0.30:
            # the solution's transition offset: held, slewing or back at zero
            bench.set_toffs(rng.choice([0, bench.toffs - (1 << 28), random_bias()]))
        kind = rng.random()
        valid = rng.random() < 0.8
        bias = random_bias()
        if kind < 0.55:
            period = rng.choice([None] * 8 + [10, 100, 1000, rng.randint(10, 1000)])
            step = rng.choice([None] * 9 + [rng.randint(-(1 << 31), (1 << 31) - 1)])
            bench.edge(period, step)
            bench.solve(valid, bias)
        elif kind < 0.65:
            bench.solve(valid, bias)
        elif kind < 0.72:
            bench.solve(valid, bias, edge_delay=rng.randint(1, 4),
                        step=rng.choice([None, rng.randint(-100000, 100000)]))
        elif kind < 0.78:
            bench.edge_and_solve(valid, bias, step=rng.choice([None, rng.randint(-100000, 100000)]))
        elif kind < 0.80:
            bench.solve_then_step(valid, bias, rng.randint(-100000, 100000))
        elif kind < 0.83:
            # reset in mid-processing; an edge or a solution in the first clock after it
            bench.cut(valid, bias, rng.randint(0, 30), rng.randint(1, 4))
            if rng.random() < 0.5:
                bench.edge()
            bench.solve(valid, random_bias())
        elif kind < 0.85:
            bench.reset(rng.randint(1, 5))
            bench.solve(valid, bias)
        else:
            bench.edge()
            bench.solve(valid, bias)
    bench.close()


def scenario_trans_ties(out, seed):
    """Products of the gain transition and of holdover entry on their rounding boundaries,
    with both signs: Kp changes in steering, entry to and exit from measure-only, holdover
    exit, and at holdover entry the fold gmul(Kp_ref, b_ss) and Dp = drift P_ref."""
    rng = random.Random(seed)
    period = 1000
    bench = Bench(os.path.join(out, "disc_trans_ties.vec"))
    bench.reset()
    bench.set_config(dac_center=0x80000, dac_min=0, dac_max=0xFFFFF, aid_gain=0x1_0000,
                     aid_ref=0x7FF00, hold_n=0)

    def bias_on_boundary(word, magnitude, negative):
        """A bias near magnitude ticks that puts the gain's product on its boundary."""
        exponent, mantissa = gain_fields(word)
        half = 1 << (exponent + 7)
        base, modulus = boundary_factors(mantissa, exponent + 8, half if negative else half - 1)
        size = base + ((magnitude << 32) // modulus) * modulus
        bias = size if (mantissa < 0) == negative else -size
        assert gain_boundary(word, bias)
        return bias

    def gain_on_boundary(word, value):
        """The mantissa nearest the word's that puts its product with value on the boundary."""
        exponent, mantissa = gain_fields(word)
        half = 1 << (exponent + 7)
        negative = (mantissa < 0) != (value < 0)
        base, modulus = boundary_factors(value, exponent + 8, half if negative else half - 1)
        size = base + modulus * round((abs(mantissa) - base) / modulus)
        placed = (exponent << 27) | ((size if mantissa > 0 else -size) & mask(27))
        assert gain_boundary(placed, value)
        return placed

    def filler():
        return (2 << 32) + rng.randint(-(1 << 31), 1 << 31)

    def epoch(bias=None):
        bench.edge()
        bench.solve(1, filler() if bias is None else bias)

    def switch(aim, negative, which, **shadow):
        """The epoch before leaves b_last on the boundary of the aimed gain's product, then
        the shadow change makes the transition."""
        epoch(bias_on_boundary(aim, 3, negative))
        old = bench.model.kp_eff
        bench.set_shadow(**shadow)
        new = 0 if bench.shadow.steer else bench.shadow.kp & mask(32)
        b_last = bench.model.b_last
        assert old != new and aim == (old if which == "old" else new)
        # a second boundary in the epoch, on the other product or on the Ki increment, could
        # cancel the aimed one
        assert gain_boundary(old, b_last) == (which == "old")
        assert gain_boundary(new, b_last) == (which == "new")
        bias = filler()
        assert not gain_boundary(bench.shadow.ki, bias)
        epoch(bias)

    # kp changes in steering, then measure-only entry and exit
    kp_slow, ki_slow = loop_gains(-1e-12, 300.0, 0.707, period)
    kp_fast, ki_fast = loop_gains(-1e-12, 100.0, 0.707, period)
    # an even mantissa never gives a product just below half, so both are made odd
    kp_slow |= 1
    kp_fast |= 1
    bench.set_shadow(steer=0, kp=kp_slow, ki=ki_slow, avg_shift=4, rate_shift=3, drift_shift=0)
    bench.edge(period)
    for _ in range(3):
        epoch()
    switch(kp_slow, False, "old", kp=kp_fast, ki=ki_fast)
    epoch()
    switch(kp_fast, True, "old", kp=kp_slow, ki=ki_slow)
    epoch()
    switch(kp_fast, False, "new", kp=kp_fast, ki=ki_fast)
    epoch()
    switch(kp_slow, True, "new", kp=kp_slow, ki=ki_slow)
    epoch()
    switch(kp_slow, False, "old", steer=2)
    epoch()
    switch(kp_slow, True, "new", steer=0)
    epoch()
    bench.set_shadow(kp=kp_fast, ki=ki_fast)
    epoch()
    epoch()
    switch(kp_fast, True, "old", steer=3)
    epoch()
    switch(kp_fast, False, "new", steer=0)
    epoch()

    # holdover entry at tau = 1,000 s
    # with a drift shift of 0 the drift is the rate of the last increment learned, and the
    # bias of that epoch sets b_ss
    kp_ref, ki_ref = loop_gains(-1e-12, 1000.0, 0.707, period)
    kp_ref |= 1
    bench.set_shadow(kp=kp_ref, ki=ki_ref)
    for _ in range(3):
        epoch()

    def steady(bias):
        drift = rate(gmul(ki_ref, bias), period)
        return drift * period, steady_bias(drift, period, ki_ref)

    def moves(dp):
        # one more unit of Dp = drift P_ref changes b_ss
        return steady_bias(dp + 1, 1, ki_ref) != steady_bias(dp, 1, ki_ref)

    def search(start, accept):
        step = 997 if start > 0 else -997
        for bias in range(start, start + 100000 * step, step):
            if accept(*steady(bias)):
                return bias
        raise AssertionError("no learning bias found")

    def holdover(learn, kp_word, aim_fold, aim_dp):
        if kp_word != bench.shadow.kp:
            bench.set_shadow(kp=kp_word)
            # the gain change rests the drift for one epoch
            epoch()
        epoch(learn)
        model = bench.model
        assert model.rest == 0 and model.kp_ref == kp_word and model.period_ref == period
        dp = model.drift * model.period_ref
        b_ss = steady_bias(model.drift, model.period_ref, model.ki_ref)
        assert (dp, b_ss) == steady(learn)
        assert gain_boundary(model.kp_ref, b_ss) == aim_fold and moves(dp) == aim_dp
        bench.set_shadow(steer=1)
        epoch()
        assert bench.model.holdover
        # leave by the transition rule with the new product on its boundary
        epoch(bias_on_boundary(kp_ref, 3, b_ss < 0))
        bench.set_shadow(steer=0, kp=kp_ref)
        assert gain_boundary(kp_ref, bench.model.b_last)
        bias = filler()
        assert not gain_boundary(bench.shadow.ki, bias)
        epoch(bias)
        epoch()

    for sign in (1, -1):
        # fold on its boundary: b_ss odd for the positive boundary, and Kp_ref chosen for it
        learn = search(sign * (3 << 32), lambda dp, b_ss: b_ss % 2 == 1 and not moves(dp))
        kp_word = gain_on_boundary(kp_ref, steady(learn)[1])
        holdover(learn, kp_word, True, False)
        # Dp where one more unit moves b_ss, so the folded term moves with it
        learn = search(sign * (5 << 32), lambda dp, b_ss: moves(dp) and
                       not gain_boundary(kp_ref, b_ss))
        holdover(learn, kp_ref, False, True)
    bench.close()


SCENARIOS = dict(disc_loop=scenario_loop, disc_holdover=scenario_holdover,
                 disc_tc_switch=scenario_tc_switch, disc_saturation=scenario_saturation,
                 disc_limit_change=scenario_limit_change,
                 disc_holdover_cycle=scenario_holdover_cycle,
                 disc_holdover_pullin=scenario_holdover_pullin,
                 disc_holdover_early=scenario_holdover_early,
                 disc_holdover_slew=scenario_holdover_slew,
                 disc_holdover_steer_gain=scenario_holdover_steer_gain,
                 disc_drift_ties=scenario_drift_ties,
                 disc_measure_only=scenario_measure_only,
                 disc_gain_ties=scenario_gain_ties,
                 disc_period_change=scenario_period_change, disc_time_step=scenario_time_step,
                 disc_step_view=scenario_step_view, disc_random=scenario_random,
                 disc_trans_ties=scenario_trans_ties)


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
