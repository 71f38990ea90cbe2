#!/usr/bin/env python3
import argparse
import os
import random

from mwmodel.discipline import (Config, Discipline, DisciplineDouble, Shadow, gain_value,
                                gain_word, gmul)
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
                               late_step=step if edge_delay else 0)
        if edge_delay:
            self.preset_events += int(self.model.edge(self.shadow, self.preset_arm, self.preset))
            self._disarm()
        return self._expect(out)

    def edge_and_solve(self, valid, bias, step=None):
        self.line("B", 1 if step is not None else 0, hex_word(step or 0, 32), int(valid),
                  hex_word(bias, 64))
        out = self.model.solve(valid, signed(bias, 64), self.period, step=step)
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
        bias = measure(self.osc_state, noise)
        self.line("L", int(valid), hex_word(noise, 64), hex_word(bias, 64))
        out = self.model.solve(valid, bias, self.period)
        self._expect(out)
        if out["dac_valid"]:
            self.dac_in_force = out["dac_word"]
        offset = self.double.solve(valid, self.double_state + noise / 2.0 ** 32, self.period)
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


SCENARIOS = dict(disc_loop=scenario_loop, disc_holdover=scenario_holdover)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", action="append")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name, function in SCENARIOS.items():
        if args.only and name not in args.only:
            continue
        function(args.out, args.seed)


if __name__ == "__main__":
    main()
