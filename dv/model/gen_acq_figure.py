#!/usr/bin/env python3
import argparse
import json
import math
import os
import sys

import numpy as np

from mwmodel import acq
from mwmodel.oscillator import Oscillator, TICKS_PER_SECOND
from mwmodel.signal import (CARRIER_FREQ, CHIP_RATE, SAMPLE_RATE, Trajectory, ca_code, code_words,
                            synthesize)

CN0_DBHZ = 38.0
SIZES = dict(groups=16, bins=21, ms=4)
SCALE = 3
IF_WORD = 0x4000_0000
CENTRE_DOPPLER = 0
# truth Doppler stays half a bin inside the outer bins
DOPPLER_SPAN_HZ = 4750.0
FREQ_OFFSET_SPAN = 2e-8
SAMPLES_PER_RUN = 800_000
SAMPLE_TICKS = 5
HANDOVER_LEAD = 1024
TICK_MASK = (1 << 48) - 1

# seeds of the figure and, kept apart, of the threshold derivation
FIGURE_SIGNAL_SEEDS = tuple(range(1001, 1011))
FIGURE_NOISE_SEEDS = tuple(range(2001, 2011))
DERIVE_SIGNAL_SEEDS = tuple(range(3001, 3021))
DERIVE_NOISE_SEEDS = tuple(range(4001, 4021))

# the requirement
FOUND_MIN = 9
FALSE_MAX = 1
CHIP_TOL = 0.5
BIN_TOL = acq.BIN_STEP
# false-alarm probability per noise-only capture aimed at by the recommended thresholds
FALSE_ALARM = 0.01


def doppler_word(hz):
    return int(round(hz / SAMPLE_RATE * 2 ** 32))


def run_truth(seed, signal):
    """Satellite and oscillator of one run, drawn from its seed."""
    rng = np.random.default_rng(seed)
    prn = int(rng.integers(1, 33))
    truth = dict(seed=seed, signal=int(signal), prn=prn, cn0_dbhz=CN0_DBHZ)
    oscillator = Oscillator(dict(freq_offset=float(rng.uniform(-FREQ_OFFSET_SPAN, FREQ_OFFSET_SPAN))),
                            seed)

    # mean fractional frequency over the run, from the oscillator's own increments
    run_ms = int(math.ceil(SAMPLES_PER_RUN / SAMPLE_RATE * 1e3))
    ticks = sum(oscillator.free_increment(1) for _ in range(run_ms)) / float(1 << 64)
    frequency = ticks / (run_ms * 1e-3 * TICKS_PER_SECOND)
    doppler = float(rng.uniform(-DOPPLER_SPAN_HZ, DOPPLER_SPAN_HZ))
    truth.update(
        frequency=frequency,
        doppler_hz=doppler,
        apparent_hz=doppler - CARRIER_FREQ * frequency,
        code_doppler_hz=doppler / 1540.0 - CHIP_RATE * frequency,
        chip0=float(rng.uniform(0.0, acq.CHIPS)),
        carrier0=float(rng.uniform()),
        bit_offset_ms=int(rng.integers(0, 20)),
        bits=[int(b) for b in rng.integers(0, 2, 64)],
        noise_seed=int(rng.integers(1, 1 << 40)),
    )
    return truth


def trajectory(truth):
    return Trajectory(truth["prn"], chip0=truth["chip0"], doppler=truth["apparent_hz"],
                      carrier_phase0=truth["carrier0"], code_doppler=truth["code_doppler_hz"],
                      cn0_dbhz=truth["cn0_dbhz"], bits=truth["bits"],
                      bit_offset_ms=truth["bit_offset_ms"])


def run_samples(truth, count=SAMPLES_PER_RUN):
    rng = np.random.default_rng(truth["noise_seed"])
    signals = [trajectory(truth)] if truth["signal"] else []
    return synthesize(signals, 0, count, rng)


def configuration(ratio, dwell):
    return acq.Config(ch=0, scale=SCALE, attempts=1, handover=1, if_word=IF_WORD,
                      dopp=CENTRE_DOPPLER, ratio=ratio, dwell=dwell)


def sizes():
    return acq.Sizes(SIZES["groups"], SIZES["bins"], SIZES["ms"])


def truth_phase(truth, index):
    """True code phase in chips at live sample index."""
    return trajectory(truth).code_phase(index / SAMPLE_RATE) % acq.CHIPS


def judge(truth, record, dwell_bin):
    """Handover within half a chip and one bin of the truth."""
    chips = record["chip"] + record["frac"] / 2 ** 32
    error = (chips - truth_phase(truth, record["index"]) + acq.CHIPS / 2) % acq.CHIPS - acq.CHIPS / 2
    doppler = acq.bin_doppler(CENTRE_DOPPLER, dwell_bin, SIZES["bins"])
    doppler_error = doppler - doppler_word(truth["apparent_hz"])
    return abs(error) <= CHIP_TOL and abs(doppler_error) <= BIN_TOL, error, doppler_error


# stimulus for the harness

def write_stimulus(out):
    os.makedirs(out, exist_ok=True)
    runs = [run_truth(seed, True) for seed in FIGURE_SIGNAL_SEEDS]
    runs += [run_truth(seed, False) for seed in FIGURE_NOISE_SEEDS]
    for number, truth in enumerate(runs):
        codes = run_samples(truth).astype(np.uint64)
        packed = np.zeros(len(codes) // 16, dtype=np.uint64)
        for lane in range(16):
            packed |= codes[lane::16] << np.uint64(2 * lane)
        with open(os.path.join(out, f"run{number:02d}_samples.hex"), "w") as handle:
            handle.write("\n".join(f"{int(word):08x}" for word in packed))
            handle.write("\n")
        with open(os.path.join(out, f"run{number:02d}_code.hex"), "w") as handle:
            handle.write("\n".join(f"{word:08x}" for word in code_words(ca_code(truth["prn"]))))
            handle.write("\n")
    with open(os.path.join(out, "runs.json"), "w") as handle:
        json.dump(runs, handle, indent=1)
    print(f"{len(runs)} runs of {SAMPLES_PER_RUN} samples at {CN0_DBHZ} dB-Hz in {out}")


# model replay of one run

def replay(truth, samples, captures, ratio, dwell, start_tick=None, first_tick=0):
    """The model's search on the captures seen (kind, tick); ticks count from first_tick."""
    search = acq.Search(sizes(), configuration(ratio, dwell), code_words(ca_code(truth["prn"])))
    length = acq.DECIM * search.sizes.samples
    agrees = True
    for kind, tick in captures:
        if search.next != kind:
            agrees = False
            break
        index = (tick - first_tick) // SAMPLE_TICKS
        step = search.main if kind == "main" else search.dwell
        step(index, samples[index:index + length], tick, (0, 0))
    record = None
    if agrees and search.next == "handover" and start_tick is not None:
        tick = (start_tick - SAMPLE_TICKS * HANDOVER_LEAD) & TICK_MASK
        record = search.handover((tick - first_tick) // SAMPLE_TICKS, tick)
        record["index"] = (start_tick - first_tick) // SAMPLE_TICKS
    elif search.next is not None and search.next != "handover":
        agrees = False
    return search, record, agrees


# threshold derivation on the model alone

def derive(out, jobs):
    """Peak ratio P/Q and dwell ratio V N / noise of every run, with both tests passed."""
    import concurrent.futures
    os.makedirs(out, exist_ok=True)
    runs = [run_truth(seed, True) for seed in DERIVE_SIGNAL_SEEDS]
    runs += [run_truth(seed, False) for seed in DERIVE_NOISE_SEEDS]
    with concurrent.futures.ProcessPoolExecutor(jobs) as pool:
        rows = list(pool.map(derive_run, runs))
    with open(os.path.join(out, "derive.json"), "w") as handle:
        json.dump(rows, handle, indent=1)
    report_derivation(rows)


def derive_run(truth):
    samples = run_samples(truth, 2 * acq.DECIM * acq.MS_SAMPLES * SIZES["ms"] + 200_000)
    main = 0
    dwell = len(samples) - acq.DECIM * acq.MS_SAMPLES * SIZES["ms"] - 2 * HANDOVER_LEAD
    search, record, _ = replay(truth, samples, [("main", main * SAMPLE_TICKS),
                                                ("dwell", dwell * SAMPLE_TICKS)],
                               ratio=0, dwell=0, start_tick=(dwell + 2000) * SAMPLE_TICKS)
    result = search.result
    peak_ratio = result["peak"] / result["second"] if result["second"] else float("inf")
    dwell_ratio = result["dwell_peak"] * search.sizes.cells / result["noise"]
    row = dict(seed=truth["seed"], signal=truth["signal"], peak_ratio=peak_ratio,
               dwell_ratio=dwell_ratio)
    if truth["signal"]:
        record["index"] = dwell + 2000
        row["correct"], row["chip_error"], row["doppler_error"] = judge(truth, record,
                                                                         result["dwell_bin"])
    print(json.dumps(row), flush=True)
    return row


def cell_tail(threshold, ms):
    """Probability that a noise cell exceeds threshold times the floor: Gamma(ms, 1 / ms)."""
    x = ms * threshold
    return math.exp(-x) * sum(x ** i / math.factorial(i) for i in range(ms))


def recommend(rows):
    """Thresholds on the 1/256 grid from the model runs.

    The peak ratio keeps every correct signal detection of the model, 2 % below the
    smallest P/Q among them. The dwell threshold is the smallest whose false-alarm
    probability per noise-only capture is at most FALSE_ALARM: the fraction of model
    noise runs that pass the peak ratio times the chance that the largest of the
    nine dwell cells, each Gamma(MS, floor / MS), exceeds it. It is also kept above
    every model noise run.
    """
    noise = [row for row in rows if not row["signal"]]
    correct = [row for row in rows if row["signal"] and row["correct"]]
    ratio = int(math.floor(256 * 0.98 * min(row["peak_ratio"] for row in correct)))
    passing = sum(row["peak_ratio"] * 256 >= ratio for row in noise) / len(noise)
    dwell = 256
    while (passing * (1 - (1 - cell_tail(dwell / 256, SIZES["ms"])) ** 9) > FALSE_ALARM or
           dwell <= 256 * max(row["dwell_ratio"] for row in noise)):
        dwell += 1
    return ratio, dwell, passing


def report_derivation(rows):
    noise = [row for row in rows if not row["signal"]]
    signal = [row for row in rows if row["signal"]]
    for row in sorted(rows, key=lambda r: (r["signal"], r["dwell_ratio"])):
        print(json.dumps(row))
    print("noise-only: %d runs, peak ratio max %.4f, dwell ratio max %.3f" % (
        len(noise), max(r["peak_ratio"] for r in noise), max(r["dwell_ratio"] for r in noise)))
    print("signal: %d runs, %d correct cells, peak ratio of correct cells min %.4f, dwell ratio "
          "of correct cells min %.3f" % (
              len(signal), sum(r["correct"] for r in signal),
              min(r["peak_ratio"] for r in signal if r["correct"]),
              min(r["dwell_ratio"] for r in signal if r["correct"])))
    ratio, dwell, passing = recommend(rows)
    found = sum(r["correct"] and r["peak_ratio"] * 256 >= ratio and r["dwell_ratio"] * 256 > dwell
                for r in signal)
    false = sum(r["peak_ratio"] * 256 >= ratio and r["dwell_ratio"] * 256 > dwell for r in noise)
    print("RECOMMEND ratio 0x%04x (%.4f) dwell 0x%04x (%.4f): %.0f%% of noise runs pass the peak "
          "test; on the model runs %d of %d signals found, %d of %d noise runs detected" % (
              ratio, ratio / 256, dwell, dwell / 256, 100 * passing, found, len(signal), false,
              len(noise)))


# figure from the harness log, every result checked against the model

def read_log(path):
    runs = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0] != "RUN":
                continue
            fields = dict(word.split("=", 1) for word in words[2:])
            runs[int(words[1])] = {key: int(value, 0) for key, value in fields.items()}
    return runs


def check(out, ratio, dwell):
    with open(os.path.join(out, "runs.json")) as handle:
        truths = json.load(handle)
    logged = {}
    for name in sorted(os.listdir(out)):
        if name.startswith("run") and name.endswith(".log"):
            logged.update(read_log(os.path.join(out, name)))
    failures = 0
    found = 0
    false_detections = 0
    for number, truth in enumerate(truths):
        if number not in logged:
            print(f"run {number}: no result in the logs")
            failures += 1
            continue
        seen = logged[number]
        captures = [("main", seen["main_tick"])]
        if seen.get("dwell_tick", -1) >= 0:
            captures.append(("dwell", seen["dwell_tick"]))
        samples = run_samples(truth)
        search, record, agrees = replay(truth, samples, captures, ratio, dwell,
                                        seen["ho_tick"] if seen["ho_valid"] else None,
                                        seen["first_tick"])
        result = search.result
        expected = dict(peak=result["peak"], second=result["second"], noise=result["noise"],
                        peak_phase=result["peak_phase"], peak_bin=result["peak_bin"],
                        detected=search.detected, attempts=search.attempts)
        if len(captures) > 1:
            expected.update(dwell_peak=result["dwell_peak"], dwell_phase=result["dwell_phase"],
                            dwell_bin=result["dwell_bin"])
        if record is not None:
            expected.update(ho_chip=record["chip"], ho_frac=record["frac"], ho_carr=record["carr"],
                            ho_code=record["code"], ho_tx=record["tx_tick"])
        mismatches = [f"{key} {seen.get(key)} model {value}" for key, value in expected.items()
                      if seen.get(key) != value]
        if not agrees:
            mismatches.append("captures do not follow the model's decisions")
        if seen["ho_valid"] != (record is not None):
            mismatches.append(f"handover {seen['ho_valid']} model {int(record is not None)}")
        if mismatches:
            failures += 1
            print(f"run {number} seed {truth['seed']}: RTL differs from the model: " + "; ".join(mismatches))
        verdict = "no detection"
        if seen["detected"] and truth["signal"] and record is not None:
            correct, chip_error, doppler_error = judge(truth, record, seen["dwell_bin"])
            found += int(correct)
            verdict = "%s (code %+.3f chips, Doppler %+.1f Hz)" % (
                "found" if correct else "wrong cell", chip_error,
                doppler_error * SAMPLE_RATE / 2 ** 32)
        elif seen["detected"]:
            verdict = "detection"
            false_detections += int(not truth["signal"])
        print(f"run {number:2d} seed {truth['seed']} {'signal' if truth['signal'] else 'noise '}: "
              f"P/Q {seen['peak'] / max(seen['second'], 1):.3f} "
              f"V/floor {seen.get('dwell_peak', 0) * search.sizes.cells / max(seen['noise'], 1):.3f} "
              f"{verdict}")
    signals = sum(truth["signal"] for truth in truths)
    noises = len(truths) - signals
    met = found >= FOUND_MIN and false_detections <= FALSE_MAX
    print(f"FIGURE acquisition at {CN0_DBHZ} dB-Hz: {found} of {signals} signals found within "
          f"{CHIP_TOL} chip and one bin, {false_detections} detections in {noises} noise-only "
          f"captures (ratio 0x{ratio:04x}, dwell 0x{dwell:04x}); target at least {FOUND_MIN} and "
          f"at most {FALSE_MAX}: {'met' if met else 'missed'}")
    if failures:
        print(f"{failures} runs differ from the model or are missing")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=("stimulus", "derive", "report", "check"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--ratio", type=lambda text: int(text, 0), default=0x0180)
    parser.add_argument("--dwell", type=lambda text: int(text, 0), default=0x0300)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.step == "stimulus":
        write_stimulus(args.out)
    elif args.step == "derive":
        derive(args.out, args.jobs)
    elif args.step == "report":
        with open(os.path.join(args.out, "derive.json")) as handle:
            report_derivation(json.load(handle))
    else:
        return check(args.out, args.ratio, args.dwell)
    return 0


if __name__ == "__main__":
    sys.exit(main())
