#!/usr/bin/env python3
import argparse
import math
import random

import numpy as np

from gen_chain import (BIAS_SIGMAS, DLL_BANDWIDTH_HZ, DUMP_S, LOOP_REGISTERS, NOISE_MARGIN, QUANT_LOSS_DB, TICK_RATE,
                       TICKS_PER_MS, WATCHDOG_CLOCKS, aid_gain, disciplining_gains, dll_sigma_ns, write_scenarios)
from gen_loop import CN0_HIGH_DB, CN0_LOW_DB
from mwmodel.signal import CARRIER_FREQ, FRONT_END_HZ

TICK_NS = 1e9 / TICK_RATE
KINDS = dict(plain=0, late_write=1, single_move=2, single_reuse=3, outage=4, steer=5, dac_sat=6, signal_loss=7,
             cn0=8, gap=9, close=10, early=11, kp_rounding=12)
WEIGHT_MAX = 1000
DAC_CENTER = 0x80000
DAC_FULL = 0xFFFFF
BLOCK_DUMPS = 20
CN0_TRIALS = 4000


def ticks16(ns):
    """ns as unsigned ticks with 16 fractional bits, the format of MEDIAN_THRESH and SLEW_LIMIT."""
    return int(round(ns / TICK_NS * 65536))


def dll_register(bandwidth_hz):
    """DLL_K for another bandwidth: the mantissa scales with it."""
    word = LOOP_REGISTERS["dll_k"]
    mantissa = int(round((word & 0xFFFF) * bandwidth_hz / DLL_BANDWIDTH_HZ))
    if not 0 < mantissa < 1 << 16:
        raise SystemExit("DLL bandwidth {} Hz is outside the register's mantissa".format(bandwidth_hz))
    return (word & ~0xFFFF) | mantissa


def cn0_spread_db(cn0_dbhz, window_blocks, seed):
    """Standard deviation of one window's estimate in dB, by the estimator's own formula on
    simulated prompts with the data wiped by the prompt's sign."""
    rng = np.random.default_rng(seed)
    snr = 10.0 ** ((cn0_dbhz - QUANT_LOSS_DB) / 10.0) * DUMP_S
    dumps = window_blocks * BLOCK_DUMPS
    i = math.sqrt(2.0 * snr) + rng.standard_normal((CN0_TRIALS, dumps))
    q = rng.standard_normal((CN0_TRIALS, dumps))
    sign = np.where(i >= 0, 1.0, -1.0)
    i *= sign
    q *= sign
    shape = (CN0_TRIALS, window_blocks, BLOCK_DUMPS)
    narrow = (i.reshape(shape).sum(axis=2) ** 2 + q.reshape(shape).sum(axis=2) ** 2).sum(axis=1)
    wide = (i.reshape(shape) ** 2 + q.reshape(shape) ** 2).sum(axis=(1, 2))
    num = narrow - wide
    den = BLOCK_DUMPS * wide - narrow
    keep = (num > 0) & (den > 0)
    if keep.sum() < CN0_TRIALS * 0.99:
        raise SystemExit("C/N0 spread at {} dB-Hz: too many windows without an estimate".format(cn0_dbhz))
    estimate = 10.0 * np.log10(num[keep] / den[keep] / DUMP_S)
    return float(np.std(estimate))


def scenario(case, seed):
    rng = random.Random(seed * 104729 + len(case["sats"]))
    osc = case["oscillator"]
    timing = case["timing"]
    loop = case["loop"]
    run = case["run"]
    kp, ki = disciplining_gains(osc["dac_gain"], loop["time_constant_s"], loop["damping"],
                                timing["period_ms"])
    dll_bandwidth = loop.get("dll_bandwidth_hz", DLL_BANDWIDTH_HZ)
    sigmas = [dll_sigma_ns(sat["cn0_dbhz"], dll_bandwidth) for sat in case["sats"]]

    # inverse-variance weights, the strongest satellite at WEIGHT_MAX
    smallest = min(sigmas)
    weights = [max(1, int(round(WEIGHT_MAX * (smallest / sigma) ** 2))) for sigma in sigmas]
    if not case.get("weighted", True):
        weights = [1] * len(sigmas)

    # two good residuals differ by at most BIAS_SIGMAS noise margins of their difference
    spread_ns = BIAS_SIGMAS * NOISE_MARGIN * math.sqrt(2.0) * max(sigmas)
    median_ns = case.get("median_thresh_ns", spread_ns) if case.get("median", True) else 0.0
    for index, sat in enumerate(case["sats"]):
        error = abs(sat.get("pred_error_ns", 0.0))
        if error and error < median_ns + BIAS_SIGMAS * NOISE_MARGIN * sigmas[index] + spread_ns:
            raise SystemExit("satellite {}: prediction error {} ns is within the median test's reach".format(
                index, error))

    values = dict(
        kind=KINDS[case.get("kind", "plain")],
        sats=len(case["sats"]),
        quant_threshold=case["quant_threshold"],
        front_end_hz=float(case.get("front_end_hz", FRONT_END_HZ)),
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
        hold_n=case.get("hold_n", 10),
        median_thresh=ticks16(median_ns),
        median_thresh_ns=median_ns,
        slew_limit=ticks16(case.get("slew_limit_ns", 0.0)),
        lock_timeout_ms=run["lock_timeout_ms"],
        settle_ms=run["settle_ms"],
        valid_epochs=run["valid_epochs"],
        watchdog_clocks=run.get("watchdog_ms", 0) * TICKS_PER_MS or WATCHDOG_CLOCKS,
        bias_sigmas=BIAS_SIGMAS,
        noise_margin=NOISE_MARGIN,
        dac_min=osc.get("dac_min", 0),
        dac_max=osc.get("dac_max", DAC_FULL),
        aging=osc.get("aging_per_s", 0.0),
        preset=int(round(loop.get("preset_lsb", 0.0) * 2 ** 32)),
    )

    # the oscillator's need, -offset / gain, falls back inside DAC_MAX at this tick
    if values["kind"] == KINDS["dac_sat"]:
        limit = (values["dac_max"] - osc["dac_center"]) * -osc["dac_gain"]
        values["need_in_tick"] = int((limit - osc["freq_offset"]) / osc["aging_per_s"] * TICK_RATE)

    values["doppler_max_hz"] = max(abs(sat["doppler_hz"]) for sat in case["sats"])
    if "switch_time_constant_s" in loop:
        values["switch_kp"], values["switch_ki"] = disciplining_gains(
            osc["dac_gain"], loop["switch_time_constant_s"], loop["damping"], timing["period_ms"])
    for key, value in case.get("events", {}).items():
        values[key] = value
    for index, sat in enumerate(case["sats"]):
        prefix = "sat{}_".format(index)
        values[prefix + "prn"] = sat["prn"]
        values[prefix + "channel"] = sat["channel"]
        values[prefix + "start"] = int(sat.get("start", True))
        values[prefix + "cn0_dbhz"] = sat["cn0_dbhz"]
        values[prefix + "range0_ticks"] = sat["range_ms"] * TICKS_PER_MS
        values[prefix + "range1"] = -sat["doppler_hz"] / CARRIER_FREQ
        values[prefix + "range2"] = 0.5 * (-sat["doppler_rate_hz_s"] / CARRIER_FREQ) / TICK_RATE
        values[prefix + "carrier0_cycles"] = rng.random()
        values[prefix + "data_seed"] = rng.randrange(1, 1 << 40)
        values[prefix + "pred_error_ticks"] = sat.get("pred_error_ns", 0.0) / TICK_NS
        values[prefix + "weight"] = weights[index]
        values[prefix + "sigma_ns"] = sigmas[index]
    values.update(LOOP_REGISTERS)
    values["dll_k"] = dll_register(dll_bandwidth)
    values["lock_cfg"] = loop.get("lock_cfg", LOOP_REGISTERS["lock_cfg"])

    # C/N0 bound of the loop engine chapter, widened by three spreads of a single window
    if values["kind"] == KINDS["cn0"]:
        window_blocks = 1 << (LOOP_REGISTERS["cn0_cfg"] & 7)
        values["cn0_low_db"] = CN0_LOW_DB
        values["cn0_high_db"] = CN0_HIGH_DB
        for index, sat in enumerate(case["sats"]):
            values["sat{}_cn0_sigma_db".format(index)] = cn0_spread_db(sat["cn0_dbhz"], window_blocks,
                                                                       seed * 7919 + index)
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    write_scenarios(args.out, args.seed, "multi_*.json", scenario)


if __name__ == "__main__":
    main()
