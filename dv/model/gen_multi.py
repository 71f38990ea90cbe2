#!/usr/bin/env python3
import argparse
import math
import random

from gen_chain import (BIAS_SIGMAS, LOOP_REGISTERS, NOISE_MARGIN, TICK_RATE, TICKS_PER_MS, WATCHDOG_CLOCKS,
                       aid_gain, disciplining_gains, dll_sigma_ns, write_scenarios)
from mwmodel.signal import CARRIER_FREQ

TICK_NS = 1e9 / TICK_RATE
KINDS = dict(plain=0, late_write=1, single_move=2, single_reuse=3, outage=4, steer=5)
WEIGHT_MAX = 1000


def ticks16(ns):
    """ns as unsigned ticks with 16 fractional bits, the format of MEDIAN_THRESH and SLEW_LIMIT."""
    return int(round(ns / TICK_NS * 65536))


def scenario(case, seed):
    rng = random.Random(seed * 104729 + len(case["sats"]))
    osc = case["oscillator"]
    timing = case["timing"]
    loop = case["loop"]
    run = case["run"]
    kp, ki = disciplining_gains(osc["dac_gain"], loop["time_constant_s"], loop["damping"],
                                timing["period_ms"])
    sigmas = [dll_sigma_ns(sat["cn0_dbhz"]) for sat in case["sats"]]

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
    )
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
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    write_scenarios(args.out, args.seed, "multi_*.json", scenario)


if __name__ == "__main__":
    main()
