#!/usr/bin/env python3
import argparse
import concurrent.futures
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

# ACQ_CFG, ACQ_IF and ACQ_DOPP at their reset values
CHANNEL = 0
SCALE = 3
ATTEMPTS = 4
HANDOVER = 1
IF_WORD = 0x4000_0000
CENTRE_DOPPLER = 0

# truth Doppler stays half a bin inside the outer bins
DOPPLER_SPAN_HZ = 4750.0
FREQ_OFFSET_SPAN = 2e-8
SAMPLE_TICKS = 5
HANDOVER_LEAD = 1024
TICK_MASK = (1 << 48) - 1

# engine timing in input samples at the nominal cadence
CAPTURE_SAMPLES = acq.DECIM * acq.MS_SAMPLES * SIZES["ms"]
SEARCH_SAMPLES = (2_792_979 + SAMPLE_TICKS - 1) // SAMPLE_TICKS
DWELL_SAMPLES = (25_107 + SAMPLE_TICKS - 1) // SAMPLE_TICKS
ATTEMPT_SAMPLES = 3_472_840 // SAMPLE_TICKS
# four attempts with a dwell and a handover each, and a margin
SAMPLES_PER_RUN = ATTEMPTS * ATTEMPT_SAMPLES + 70_000

# seeds of the figure and, kept apart, of the threshold derivation
FIGURE_SIGNAL_SEEDS = tuple(range(1001, 1011))
FIGURE_NOISE_SEEDS = tuple(range(2001, 2011))
DERIVE_SIGNAL_SEEDS = tuple(range(3001, 3101))
DERIVE_NOISE_SEEDS = tuple(range(4001, 4101))

# the requirement
FOUND_MIN = 9
FALSE_MAX = 1
CHIP_TOL = 0.5
BIN_TOL = acq.BIN_STEP
# false-detection probability per noise-only capture, over all attempts, aimed at by the thresholds
FALSE_ALARM = 0.01
# grid of the threshold search, 1/256 steps
RATIO_GRID = range(0x0100, 0x0181)
DWELL_GRID = range(0x0100, 0x0800)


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


def configuration(ratio, dwell, attempts=ATTEMPTS):
    return acq.Config(ch=CHANNEL, scale=SCALE, attempts=attempts, handover=HANDOVER,
                      if_word=IF_WORD, dopp=CENTRE_DOPPLER, ratio=ratio, dwell=dwell)


def sizes():
    return acq.Sizes(SIZES["groups"], SIZES["bins"], SIZES["ms"])


def truth_phase(truth, index):
    """True code phase in chips at live sample index."""
    return trajectory(truth).code_phase(index / SAMPLE_RATE) % acq.CHIPS


def cell_error(truth, chips, index, bin_index):
    """Code phase error in chips and Doppler error in NCO units of a cell, at live sample index."""
    error = (chips - truth_phase(truth, index) + acq.CHIPS / 2) % acq.CHIPS - acq.CHIPS / 2
    doppler = acq.bin_doppler(CENTRE_DOPPLER, bin_index, SIZES["bins"])
    return error, doppler - doppler_word(truth["apparent_hz"])


def judge(truth, record, dwell_bin):
    """Handover within half a chip and one bin of the truth."""
    error, doppler_error = cell_error(truth, record["chip"] + record["frac"] / 2 ** 32,
                                      record["index"], dwell_bin)
    return abs(error) <= CHIP_TOL and abs(doppler_error) <= BIN_TOL, error, doppler_error


def on_signal(truth, peak, index):
    """Main peak cell within half a chip and one bin of the truth at its capture."""
    error, doppler_error = cell_error(truth, peak["phase"] / 2, index, peak["bin"])
    return abs(error) <= CHIP_TOL and abs(doppler_error) <= BIN_TOL


# stimulus for the harness

def stimulus_run(item):
    number, truth, out = item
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
    return number


def figure_runs():
    runs = [run_truth(seed, True) for seed in FIGURE_SIGNAL_SEEDS]
    return runs + [run_truth(seed, False) for seed in FIGURE_NOISE_SEEDS]


def write_stimulus(out, jobs):
    os.makedirs(out, exist_ok=True)
    runs = figure_runs()
    with concurrent.futures.ProcessPoolExecutor(jobs) as pool:
        list(pool.map(stimulus_run, [(number, truth, out) for number, truth in enumerate(runs)]))
    with open(os.path.join(out, "runs.json"), "w") as handle:
        json.dump(runs, handle, indent=1)
    print(f"{len(runs)} runs of {SAMPLES_PER_RUN} samples at {CN0_DBHZ} dB-Hz in {out}")


def read_samples(path):
    """Live sample codes of a harness stimulus file, in feed order."""
    with open(path) as handle:
        packed = np.array([int(word, 16) for word in handle.read().split()], dtype=np.uint64)
    codes = np.zeros((len(packed), 16), dtype=np.uint8)
    for lane in range(16):
        codes[:, lane] = (packed >> np.uint64(2 * lane)) & np.uint64(3)
    return codes.reshape(-1)


# threshold derivation on the model alone

def derive(out, jobs):
    """Per-attempt statistics of the model on seeds apart from the figure's."""
    os.makedirs(out, exist_ok=True)
    runs = [run_truth(seed, True) for seed in DERIVE_SIGNAL_SEEDS]
    runs += [run_truth(seed, False) for seed in DERIVE_NOISE_SEEDS]
    with concurrent.futures.ProcessPoolExecutor(jobs) as pool:
        rows = [row for rows in pool.map(derive_run, runs) for row in rows]
    with open(os.path.join(out, "derive.json"), "w") as handle:
        json.dump(rows, handle, indent=1)
    report_derivation(rows)


class QuickSearch(acq.Search):
    """The model's search with the main search done by FFT, for the derivation only.

    Every pass of the main search correlates the capture with the replica at
    all 2,046 half-chip phases, which is a circular correlation per
    millisecond. The sums are integers well inside double precision, so the
    cells, the peak and the noise sum are those of the model; derive() checks
    that on its first attempts.
    """

    def main(self, start, codes, tick, aids):
        assert self.next == "main" and self.sizes.phases == acq.HALF_CHIPS
        self.attempts += 1
        capture = self._capture(start, codes, tick, aids)
        self.main_capture = capture
        sizes = self.sizes
        i_smp, q_smp = capture["smp"]
        replica = np.fft.rfft(self.rep.astype(np.float64))
        cells = np.zeros((sizes.bins, acq.HALF_CHIPS), dtype=np.int64)
        for b in range(sizes.bins):
            word = acq.wipe_word(acq.bin_doppler(self.cfg.dopp, b, sizes.bins))
            for wiped in acq.wipe(i_smp, q_smp, word):
                spectrum = np.conj(np.fft.rfft(wiped.reshape(sizes.ms, acq.MS_SAMPLES).astype(np.float64),
                                               axis=1))
                sums = np.rint(np.fft.irfft(spectrum * replica, n=acq.MS_SAMPLES, axis=1))
                cells[b] += (acq.hold(sums.astype(np.int64)) ** 2).sum(axis=0)
        self.cells = cells
        noise = int(cells.sum()) & acq.mask(48)
        values = cells.max(axis=0)
        tags = cells.argmax(axis=0)
        peak = acq.peak_search([int(v) for v in values], [int(t) for t in tags])
        peak["noise"] = noise
        self.peaks.append(peak)
        self.last_peak = peak
        self.noise = noise
        self.result.update(peak=peak["value"], second=peak["second"], peak_phase=peak["phase"],
                           peak_bin=peak["bin"], noise=noise)
        passed = peak["value"] * 256 >= self.cfg.ratio * peak["second"]
        peak["passed"] = passed
        if passed:
            self.next = "dwell"
        else:
            self._fail()
        return passed


def derive_run(truth):
    """Four attempts of one run, each searched and dwelled with both tests passed.

    The captures lie where the engine takes them at the nominal cadence, an
    attempt apart, so the attempts see independent noise.
    """
    samples = run_samples(truth)
    words = code_words(ca_code(truth["prn"]))
    rows = []
    for attempt in range(ATTEMPTS):
        main = 100 + attempt * ATTEMPT_SAMPLES
        dwell = main + CAPTURE_SAMPLES + SEARCH_SAMPLES
        handover = dwell + CAPTURE_SAMPLES + DWELL_SAMPLES
        codes = samples[main:main + CAPTURE_SAMPLES]
        search = QuickSearch(sizes(), configuration(0, 0, 1), words)
        search.main(main, codes, main * SAMPLE_TICKS, (0, 0))
        if attempt == 0 and truth["seed"] in (DERIVE_SIGNAL_SEEDS[0], DERIVE_NOISE_SEEDS[0]):
            reference = acq.Search(sizes(), configuration(0, 0, 1), words)
            reference.main(main, codes, main * SAMPLE_TICKS, (0, 0))
            if reference.result != search.result:
                raise RuntimeError(f"seed {truth['seed']}: FFT search {search.result}, model "
                                   f"{reference.result}")
        search.dwell(dwell, samples[dwell:dwell + CAPTURE_SAMPLES], dwell * SAMPLE_TICKS, (0, 0))
        result = search.result
        peak_ratio = result["peak"] / result["second"] if result["second"] else float("inf")
        dwell_ratio = result["dwell_peak"] * search.sizes.cells / result["noise"]
        row = dict(seed=truth["seed"], signal=truth["signal"], attempt=attempt + 1,
                   peak_ratio=peak_ratio, dwell_ratio=dwell_ratio)
        if truth["signal"]:
            record = search.handover(handover, handover * SAMPLE_TICKS)
            record["index"] = handover + HANDOVER_LEAD
            row["peak_on_signal"] = on_signal(truth, search.last_peak, main)
            row["correct"], row["chip_error"], row["doppler_error"] = judge(truth, record,
                                                                             result["dwell_bin"])
        else:
            # cells of the main search above each dwell threshold of the grid, for the tail
            cells = np.sort(search.cells.reshape(-1))
            scale = search.sizes.cells * 256
            bounds = [(dwell_word * result["noise"]) // scale for dwell_word in DWELL_GRID]
            row["cells"] = len(cells)
            row["cells_above"] = [int(len(cells) - np.searchsorted(cells, bound, side="right"))
                                  for bound in bounds]
        print(json.dumps({key: value for key, value in row.items() if key != "cells_above"}),
              flush=True)
        rows.append(row)
    return rows


def gamma_tail(threshold, ms):
    """Probability that a noise cell exceeds threshold times the floor: Gamma(ms, 1 / ms)."""
    x = ms * threshold
    return math.exp(-x) * sum(x ** i / math.factorial(i) for i in range(ms))


def cell_tails(noise):
    """Per dwell word of the grid, the larger of the Gamma tail and the tail of the model's cells."""
    total = sum(row["cells"] for row in noise)
    tails = {}
    for position, dwell in enumerate(DWELL_GRID):
        measured = sum(row["cells_above"][position] for row in noise) / total
        tails[dwell] = (max(gamma_tail(dwell / 256, SIZES["ms"]), measured), measured)
    return tails


def false_chance(passing, tail):
    """False detection per noise-only capture over every attempt, from one attempt's chance."""
    attempt = passing * (1 - (1 - tail) ** 9)
    return 1 - (1 - attempt) ** ATTEMPTS, attempt


def found_chance(detect, wrong):
    """Detection of the right cell on the final decision, from one attempt's outcomes."""
    retry = 1 - detect - wrong
    return detect * sum(retry ** k for k in range(ATTEMPTS))


def evaluate(rows, tails, ratio):
    """Smallest allowed dwell word for a ratio word, and the chances that follow."""
    noise = [row for row in rows if not row["signal"]]
    signal = [row for row in rows if row["signal"]]
    passing = sum(row["peak_ratio"] * 256 >= ratio for row in noise) / len(noise)
    floor_noise = max(row["dwell_ratio"] for row in noise)
    for dwell in DWELL_GRID:
        chance, attempt = false_chance(passing, tails[dwell][0])
        if chance <= FALSE_ALARM and dwell > 256 * floor_noise:
            break
    else:
        raise RuntimeError(f"no dwell word on the grid meets the false-detection aim at ratio {ratio:#x}")
    passed = [row for row in signal if row["peak_ratio"] * 256 >= ratio and row["dwell_ratio"] * 256 > dwell]
    detect = sum(row["correct"] for row in passed) / len(signal)
    wrong = sum(not row["correct"] for row in passed) / len(signal)
    return dict(ratio=ratio, dwell=dwell, passing=passing, false_attempt=attempt, false_run=chance,
                detect=detect, wrong=wrong, found=found_chance(detect, wrong),
                tail=tails[dwell][0], measured_tail=tails[dwell][1])


def recommend(rows):
    """Thresholds on the 1/256 grid from the model attempts.

    For every ratio word of the grid the dwell word is the smallest whose
    false-detection chance per noise-only capture over all attempts is at most
    FALSE_ALARM and which lies above every model noise attempt. One attempt's
    false detection is the fraction of model noise attempts that pass the peak
    test times the chance that the largest of the nine dwell cells exceeds the
    dwell threshold, each cell taken from the larger of the Gamma(MS, floor / MS)
    tail and the tail of the main-search cells of the model noise attempts. The
    pair kept is the one with the highest chance of finding a signal on the final
    decision, estimated from the outcomes of the model signal attempts, the lower
    ratio on a tie.
    """
    tails = cell_tails([row for row in rows if not row["signal"]])
    best = None
    for ratio in RATIO_GRID:
        candidate = evaluate(rows, tails, ratio)
        if best is None or candidate["found"] > best["found"] + 1e-12:
            best = candidate
    return best


def binomial_at_least(count, runs, chance):
    return sum(math.comb(runs, k) * chance ** k * (1 - chance) ** (runs - k)
               for k in range(count, runs + 1))


def report_derivation(rows):
    noise = [row for row in rows if not row["signal"]]
    signal = [row for row in rows if row["signal"]]
    for row in sorted(rows, key=lambda r: (r["signal"], r["dwell_ratio"])):
        print(json.dumps({key: value for key, value in row.items() if key != "cells_above"}))
    print("noise-only: %d attempts, peak ratio max %.4f, dwell ratio max %.3f" % (
        len(noise), max(r["peak_ratio"] for r in noise), max(r["dwell_ratio"] for r in noise)))
    print("signal: %d attempts, main peak on the signal in %d, %d correct cells, peak ratio of "
          "correct cells min %.4f, dwell ratio of correct cells min %.3f" % (
              len(signal), sum(r["peak_on_signal"] for r in signal), sum(r["correct"] for r in signal),
              min(r["peak_ratio"] for r in signal if r["correct"]),
              min(r["dwell_ratio"] for r in signal if r["correct"])))
    best = recommend(rows)
    print("per attempt: %.1f%% of noise attempts pass the peak test, dwell cell tail %.2e "
          "(model cells %.2e), false detection %.2e; signal found %.3f, wrong cell %.3f" % (
              100 * best["passing"], best["tail"], best["measured_tail"], best["false_attempt"],
              best["detect"], best["wrong"]))
    print("over %d attempts: found %.3f, false detection %.4f per noise-only capture; chance of "
          "at least %d of 10 found %.2f, of at most %d of 10 false detections %.3f" % (
              ATTEMPTS, best["found"], best["false_run"], FOUND_MIN,
              binomial_at_least(FOUND_MIN, 10, best["found"]), FALSE_MAX,
              1 - binomial_at_least(FALSE_MAX + 1, 10, best["false_run"])))
    print("RECOMMEND ratio 0x%04x (%.4f) dwell 0x%04x (%.4f)" % (
        best["ratio"], best["ratio"] / 256, best["dwell"], best["dwell"] / 256))


# figure from the harness logs, every attempt checked against the model

def read_logs(out):
    """Harness records by run: its captures, attempts and final line."""
    runs = {}
    for name in sorted(os.listdir(out)):
        if not (name.startswith("harness") and name.endswith(".log")):
            continue
        with open(os.path.join(out, name)) as handle:
            for line in handle:
                words = line.split()
                if not words or words[0] not in ("CAPTURE", "ATTEMPT", "RUN"):
                    continue
                number = int(words[1])
                fields = {key: int(value, 0) for key, value in
                          (word.split("=", 1) for word in words[2:])}
                entry = runs.setdefault(number, dict(captures=[], attempts=[], final=None))
                if words[0] == "CAPTURE":
                    entry["captures"].append(fields)
                elif words[0] == "ATTEMPT":
                    entry["attempts"].append(fields)
                else:
                    entry["final"] = fields
    return runs


MAIN_FIELDS = ("peak", "second", "noise", "peak_phase", "peak_bin")
DWELL_FIELDS = ("dwell_peak", "dwell_phase", "dwell_bin")
HANDOVER_FIELDS = dict(ho_ch="ch", ho_chip="chip", ho_frac="frac", ho_carr="carr", ho_code="code",
                       ho_tx="tx_tick", ho_tick="tick")


def compare(what, seen, expected, mismatches):
    for key, value in expected.items():
        if seen.get(key) != value:
            mismatches.append(f"{what} {key} {seen.get(key)} model {value}")


def check_run(item):
    """Model replay of one run on the captures the RTL made, and its verdict."""
    number, truth, seen, out, ratio, dwell = item
    lines = []
    mismatches = []
    samples = read_samples(os.path.join(out, f"run{number:02d}_samples.hex"))
    final = seen["final"]
    first_tick = final["first_tick"]
    search = acq.Search(sizes(), configuration(ratio, dwell), code_words(ca_code(truth["prn"])))
    expected_attempts = []
    diagnostics = []
    for capture in seen["captures"]:
        kind = "dwell" if capture["state"] == 3 else "main"
        offset = capture["tick"] - first_tick
        index = offset // SAMPLE_TICKS
        if capture["state"] not in (1, 3) or offset % SAMPLE_TICKS or index < 0:
            mismatches.append(f"capture at tick {capture['tick']} in state {capture['state']}")
            break
        if search.next != kind:
            mismatches.append(f"a {kind} capture where the model takes {search.next or 'none'}")
            break
        if index + CAPTURE_SAMPLES > len(samples):
            mismatches.append(f"capture at sample {index} past the stimulus")
            break
        codes = samples[index:index + CAPTURE_SAMPLES]
        if kind == "main":
            search.main(index, codes, capture["tick"], (0, 0))
            peak = search.last_peak
            expected = {key: search.result[key] for key in MAIN_FIELDS}
            expected.update({key: 0 for key in DWELL_FIELDS})
            expected_attempts.append(expected)
            diagnostics.append(dict(ratio=peak["value"] / max(peak["second"], 1), dwell=None,
                                    on_signal=truth["signal"] and on_signal(truth, peak, index)))
        else:
            search.dwell(index, codes, capture["tick"], (0, 0))
            expected_attempts[-1].update({key: search.result[key] for key in DWELL_FIELDS})
            diagnostics[-1]["dwell"] = search.result["dwell_peak"] * search.sizes.cells / \
                search.noise
        if capture["attempt"] != search.attempts:
            mismatches.append(f"capture {capture['tick']} in attempt {capture['attempt']}, model "
                              f"attempt {search.attempts}")

    # every attempt's results, bit for bit
    if len(seen["attempts"]) != len(expected_attempts):
        mismatches.append(f"{len(seen['attempts'])} attempts logged, model {len(expected_attempts)}")
    for attempt, expected in zip(seen["attempts"], expected_attempts):
        compare(f"attempt {attempt['attempt']}", attempt, expected, mismatches)

    # final decision and handover record
    record = None
    if search.next == "handover" and final["ho_valid"]:
        tick = (final["ho_tick"] - SAMPLE_TICKS * HANDOVER_LEAD) & TICK_MASK
        record = search.handover((tick - first_tick) // SAMPLE_TICKS, tick)
        record["index"] = (final["ho_tick"] - first_tick) // SAMPLE_TICKS
        compare("handover", final, {key: record[name] for key, name in HANDOVER_FIELDS.items()},
                mismatches)
    elif search.next is not None:
        mismatches.append(f"the search ended where the model takes {search.next}")
    if final["ho_valid"] and record is None:
        mismatches.append("a handover the model does not make")
    expected_final = dict(detected=search.detected, attempts=search.attempts,
                          ho_valid=int(record is not None))
    if expected_attempts:
        expected_final.update(expected_attempts[-1])
    compare("final", final, expected_final, mismatches)

    found = 0
    false_detection = 0
    verdict = "no detection"
    if final["detected"] and truth["signal"] and record is not None:
        correct, chip_error, doppler_error = judge(truth, record, final["dwell_bin"])
        found = int(correct)
        verdict = "%s (code %+.3f chips, Doppler %+.1f Hz)" % (
            "found" if correct else "wrong cell", chip_error, doppler_error * SAMPLE_RATE / 2 ** 32)
    elif final["detected"]:
        verdict = "detection"
        false_detection = int(not truth["signal"])
    steps = []
    for diagnostic in diagnostics:
        text = "P/Q %.3f" % diagnostic["ratio"]
        if truth["signal"]:
            text += " on" if diagnostic["on_signal"] else " off"
        if diagnostic["dwell"] is not None:
            text += " V/floor %.3f" % diagnostic["dwell"]
        steps.append(text)
    lines.append(f"run {number:2d} seed {truth['seed']} {'signal' if truth['signal'] else 'noise '}: "
                 f"{final['attempts']} attempts [{'; '.join(steps)}] {verdict}, "
                 f"{final['clocks']} clocks")
    if mismatches:
        lines.append(f"run {number} seed {truth['seed']}: RTL differs from the model: " +
                     "; ".join(mismatches))
    return lines, bool(mismatches), found, false_detection, len(expected_attempts)


def check(out, ratio, dwell, jobs):
    with open(os.path.join(out, "runs.json")) as handle:
        truths = json.load(handle)
    logged = read_logs(out)
    failures = 0
    items = []
    for number, truth in enumerate(truths):
        if number not in logged or logged[number]["final"] is None:
            print(f"run {number}: no result in the logs")
            failures += 1
            continue
        items.append((number, truth, logged[number], out, ratio, dwell))
    found = 0
    false_detections = 0
    attempts = 0
    with concurrent.futures.ProcessPoolExecutor(jobs) as pool:
        for lines, failed, run_found, run_false, run_attempts in pool.map(check_run, items):
            for line in lines:
                print(line, flush=True)
            failures += int(failed)
            found += run_found
            false_detections += run_false
            attempts += run_attempts
    signals = sum(truth["signal"] for truth in truths)
    noises = len(truths) - signals
    met = found >= FOUND_MIN and false_detections <= FALSE_MAX
    print(f"FIGURE acquisition at {CN0_DBHZ} dB-Hz, up to {ATTEMPTS} attempts: {found} of {signals} "
          f"signals found within {CHIP_TOL} chip and one bin, {false_detections} detections in "
          f"{noises} noise-only captures (ratio 0x{ratio:04x}, dwell 0x{dwell:04x}, {attempts} "
          f"attempts checked); target at least {FOUND_MIN} and at most {FALSE_MAX}: "
          f"{'met' if met else 'missed'}")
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
        write_stimulus(args.out, args.jobs)
    elif args.step == "derive":
        derive(args.out, args.jobs)
    elif args.step == "report":
        with open(os.path.join(args.out, "derive.json")) as handle:
            report_derivation(json.load(handle))
    else:
        return check(args.out, args.ratio, args.dwell, args.jobs)
    return 0


if __name__ == "__main__":
    sys.exit(main())
