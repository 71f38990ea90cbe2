#!/usr/bin/env python3
import argparse
import glob
import json
import math
import os
import random

from mwmodel import loop
from mwmodel.discipline import gain_word
from mwmodel.signal import CARRIER_FREQ, FRONT_END_HZ, SAMPLE_RATE

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
TICK_RATE = 81.84e6
TICKS_PER_MS = 81840
CHIP_NS = 1e9 / 1.023e6

# recommended loop engine settings for 1 ms dumps
LOOP_REGISTERS = dict(
    pll_k1=0x0006BC25,
    pll_k2=0x000DD30D,
    pll_k3=0x0013EAC9,
    fll_k1=0x0007DACE,
    fll_k2=0x00000000,
    dll_k=0x00068333,
    lock_cfg=0x01432184,
    cn0_cfg=0x00001403,
)
DLL_BANDWIDTH_HZ = 1.0
CORRELATOR_SPACING_CHIPS = 1.0
DUMP_S = 1e-3

# 2-bit quantization with the threshold at one noise sigma
QUANT_LOSS_DB = 0.55
# the specification allows pseudorange noise 20% above the thermal-noise formula
NOISE_MARGIN = 1.2
BIAS_SIGMAS = 5.0
# testbench cycle watchdog unless a case sets its own run length
WATCHDOG_CLOCKS = 40_000_000


def disciplining_gains(dac_gain, time_constant, damping, period_ms):
    slope = abs(dac_gain) * TICK_RATE
    sign = 1.0 if dac_gain < 0 else -1.0
    kp = sign * 2.0 * damping / (slope * time_constant)
    ki = sign * (period_ms * 1e-3) / (slope * time_constant ** 2)
    return gain_word(kp) & 0xFFFFFFFF, gain_word(ki) & 0xFFFFFFFF


def aid_gain(dac_gain):
    """Carrier NCO word per DAC LSB, 16 fractional bits: the apparent L1 Doppler of one LSB."""
    return int(round(-CARRIER_FREQ * dac_gain / SAMPLE_RATE * 2 ** 32 * 2 ** 16))


def dll_sigma_ns(cn0_dbhz, bandwidth_hz=DLL_BANDWIDTH_HZ):
    """Thermal-noise code tracking error of a coherent early-minus-late DLL."""
    cn0 = 10.0 ** ((cn0_dbhz - QUANT_LOSS_DB) / 10.0)
    spacing = CORRELATOR_SPACING_CHIPS
    variance = bandwidth_hz * spacing / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - spacing) * DUMP_S * cn0))
    return math.sqrt(variance) * CHIP_NS


def scenario(case, seed):
    rng = random.Random(seed * 7919 + case["prn"])
    osc = case["oscillator"]
    timing = case["timing"]
    loop = case["loop"]
    kp, ki = disciplining_gains(osc["dac_gain"], loop["time_constant_s"], loop["damping"],
                                timing["period_ms"])
    sigma = dll_sigma_ns(case["cn0_dbhz"])
    values = dict(
        prn=case["prn"],
        channel=case["channel"],
        cn0_dbhz=case["cn0_dbhz"],
        quant_threshold=case["quant_threshold"],
        front_end_hz=float(case.get("front_end_hz", FRONT_END_HZ)),
        range0_ticks=case["range_ms"] * TICKS_PER_MS,
        range1=-case["doppler_hz"] / CARRIER_FREQ,
        range2=0.5 * (-case["doppler_rate_hz_s"] / CARRIER_FREQ) / TICK_RATE,
        carrier0_cycles=rng.random(),
        data_seed=rng.randrange(1, 1 << 40),
        noise_seed=rng.randrange(1, 1 << 40),
        bias_ns=osc["bias_ns"],
        freq_offset=osc["freq_offset"],
        dac_gain=osc["dac_gain"],
        osc_center=osc["dac_center"],
        period_ms=timing["period_ms"],
        cable_ps=timing["cable_ps"],
        user_ps=timing["user_ps"],
        width=timing["width_ticks"],
        mode=loop["mode"],
        kp=kp,
        ki=ki,
        filter=loop["avg_shift"] | (loop["rate_shift"] << 8) | (loop["drift_shift"] << 16),
        aid_gain=aid_gain(osc["dac_gain"]) & 0xFFFFFFFF,
        aid_ref=osc["dac_center"],
        spi_cfg=case["spi"]["div"] | (case["spi"]["cmd"] << 8),
        lock_timeout_ms=case["run"]["lock_timeout_ms"],
        settle_ms=case["run"]["settle_ms"],
        valid_epochs=case["run"]["valid_epochs"],
        watchdog_clocks=case["run"].get("watchdog_ms", 0) * TICKS_PER_MS or WATCHDOG_CLOCKS,
        fifo_fill_ms=case.get("fifo", {}).get("fill_ms", 0),
        dll_sigma_ns=sigma,
        bias_tol_ns=BIAS_SIGMAS * NOISE_MARGIN * sigma,
    )
    values.update(LOOP_REGISTERS)
    values.update(case.get("registers", {}))
    values.update({"restart_" + key: value for key, value in case.get("restart", {}).items()})
    values.update({"cut_" + key: value for key, value in case.get("period_cut", {}).items()})
    # a period cut arms a time step only when its case gives one
    if "period_cut" in case:
        values["cut_step_armed"] = int("step_ticks" in case["period_cut"])
        values.setdefault("cut_step_ticks", 0)
    return values


def write_scenarios(out, seed, pattern, make, prefix=""):
    """One key-value file per scenario case matching pattern, from make(case, seed)."""
    os.makedirs(out, exist_ok=True)
    for path in sorted(glob.glob(os.path.join(CASES, pattern))):
        name = os.path.splitext(os.path.basename(path))[0]
        with open(path) as handle:
            case = json.load(handle)
        with open(os.path.join(out, prefix + name + ".txt"), "w") as handle:
            for key, value in make(case, seed).items():
                handle.write("{} {}\n".format(key, repr(value) if isinstance(value, float) else value))


def first_update(dump_path, result_path):
    """Loop words and status outputs after the first dump served since a generation change.

    The change retires the channel's stored state, so the dump seeds from its own init record.
    """
    with open(dump_path) as handle:
        values = {key: int(value) for key, value in (line.split() for line in handle if line.strip())}
    config = loop.Config(pll_k1=values["pll_k1"], pll_k2=values["pll_k2"], pll_k3=values["pll_k3"],
                         fll_k1=values["fll_k1"], fll_k2=values["fll_k2"], dll_k=values["dll_k"],
                         lock=values["lock_cfg"], cn0=values["cn0_cfg"], nav_raw=values["nav_raw"])
    dump = {key: values[key] for key in ("ie", "qe", "ip", "qp", "il", "ql", "tx", "gen", "first",
                                         "init_carr", "init_code")}
    # the old satellite's state as its status showed it, then every generation change since
    state = loop.ChannelState()
    state.valid, state.gen = 1, values["stored_gen"]
    state.mode = loop.LOCKED if values["stored_lock"] else loop.NARROW
    state.bitsync = values["stored_bitsync"]
    state.cn0 = values["stored_cn0"]
    for _ in range(values["changes"]):
        loop.retire(state)
    carr, code, lost, _ = loop.step(state, dump, values["channel"], config)
    lock, fll, bitsync, cn0 = loop.status(state)
    with open(result_path, "w") as handle:
        for key, value in dict(carr=carr, code=code, lost=lost, lock=lock, fll=fll, bitsync=bitsync,
                               cn0=cn0).items():
            handle.write(f"{key} {value:x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--first-update", nargs=2, metavar=("DUMP", "RESULT"))
    args = parser.parse_args()
    if args.first_update:
        first_update(*args.first_update)
        return
    if not args.out:
        parser.error("--out is required")
    write_scenarios(args.out, args.seed, "chain_*.json", scenario)


if __name__ == "__main__":
    main()
