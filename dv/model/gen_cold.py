#!/usr/bin/env python3
import argparse

import numpy as np

from gen_chain import DLL_BANDWIDTH_HZ, scenario, write_scenarios
from mwmodel.signal import SAMPLE_RATE

IF_WORD = 0x4000_0000
SAMPLE_TICKS = 5
HANDOVER_LEAD = 1024
TICK_MASK = (1 << 48) - 1
SIZES = dict(groups=16, bins=3, ms=2)


def doppler_word(hz):
    return int(round(hz / SAMPLE_RATE * 2 ** 32))


def cold_scenario(case, seed):
    values = scenario(case, seed)
    acquisition = case["acquisition"]
    values["aid_ref"] = case["oscillator"]["dac_center"] + acquisition["aid_ref_offset"]
    values.update(
        acq_groups=SIZES["groups"],
        acq_bins=SIZES["bins"],
        acq_ms=SIZES["ms"],
        acq_scale=acquisition["scale"],
        acq_attempts=acquisition["attempts"],
        acq_if=IF_WORD,
        acq_dopp=doppler_word(acquisition["host_doppler_hz"]),
        acq_ratio=acquisition["ratio"],
        acq_dwell=acquisition["dwell"],
        acq_probe=acquisition["probe"],
        acq_target_chip=float(acquisition["target_chip"]),
        dll_bandwidth_hz=DLL_BANDWIDTH_HZ,
    )
    values.update({"cadence_" + key: value for key, value in case.get("cadence", {}).items()})
    return values


def generate(out, seed):
    write_scenarios(out, seed, "cold_*.json", cold_scenario, prefix="chain_")


def read_capture(path):
    """Configuration, capture ticks and samples that the testbench fed during one search."""
    config = {}
    captures = []
    rows = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if len(words) == 1:
                rows.append(words[0])
            elif words[0].startswith("capture_"):
                captures.append((words[0].split("_")[2], int(words[1])))
            else:
                config[words[0]] = int(words[1])
    text = "".join(rows)
    if len(text) != config["samples"]:
        raise SystemExit(f"{path}: {len(text)} samples, header says {config['samples']}")
    samples = np.frombuffer(text.encode(), dtype=np.uint8) - ord("0")
    return config, captures, samples


def model_search(config, captures, samples, first_tick):
    """Replay one search on the model with the captures the testbench saw; False if they disagree."""
    from mwmodel import acq
    from mwmodel.signal import ca_code, code_words

    sizes = acq.Sizes(config["groups"], config["bins"], config["ms"])
    cfg = acq.Config(ch=config["channel"], scale=config["scale"], attempts=config["attempts"],
                     handover=config["handover"], if_word=config["if_word"], dopp=config["dopp"],
                     ratio=config["ratio"], dwell=config["dwell"])
    search = acq.Search(sizes, cfg, code_words(ca_code(config["prn"])))
    # the target channel's enable bit low during the search drops the handover
    search.touched = bool(config.get("touched", 0))
    aids = (config["carr_aid"], config["code_aid"])
    length = acq.DECIM * sizes.samples
    agrees = True

    def index_of(tick):
        offset = tick - first_tick
        if offset < 0 or offset % SAMPLE_TICKS:
            raise SystemExit(f"tick {tick} is not a recorded sample tick")
        return offset // SAMPLE_TICKS

    for kind, tick in captures:
        if search.next != kind:
            print(f"capture {kind} at tick {tick}, the model expects {search.next}")
            agrees = False
            break
        start = index_of(tick)
        codes = samples[start:start + length]
        if len(codes) != length:
            raise SystemExit(f"capture at tick {tick} runs past the recorded samples")
        step = search.main if kind == "main" else search.dwell
        passed = step(start, codes, tick, aids)
        print(f"{kind} capture at tick {tick} (sample {start}): {'passed' if passed else 'failed'}")
    if agrees and search.next == "handover":
        handover_tick = (config["start_tick"] - SAMPLE_TICKS * HANDOVER_LEAD) & TICK_MASK
        record = search.handover(index_of(handover_tick), handover_tick)
        print(f"handover sample at tick {handover_tick}: chip {record['chip']} fraction "
              f"{record['frac']:#010x}")
    elif search.next is not None:
        print(f"the search ended where the model expects a {search.next} step")
        agrees = False
    return search, agrees


def expect(capture_path, result_path):
    config, captures, samples = read_capture(capture_path)
    search, agrees = model_search(config, captures, samples, config["first_tick"])
    status = search.status()
    result = search.result
    values = dict(
        status=((1 << 1) | (status["detected"] << 2) | (status["handover"] << 4) | (status["ho_drop"] << 6) |
                (status["attempts"] << 8)),
        peak=result["peak"],
        second=result["second"],
        cell=result["peak_phase"] | (result["peak_bin"] << 16),
        noise=result["noise"],
        dwell_peak=result["dwell_peak"],
        dwell_cell=result["dwell_phase"] | ((result["dwell_bin"] & 0x3F) << 16),
        capt=result["capt_tick"],
        handover=status["handover"],
        record=int(bool(search.handovers)),
    )
    if search.handovers:
        record = search.handovers[-1]
        values.update(ho_carr=record["carr"], ho_code=record["code"], ho_chip=record["chip"],
                      ho_frac=record["frac"], ho_start=record["tick"], ho_tx=record["tx_tick"])
    with open(result_path, "w") as handle:
        handle.write(f"sequence {1 if agrees else 0}\n")
        for key, value in values.items():
            handle.write(f"{key} {value & ((1 << 64) - 1):x}\n")
            print(f"{key} {value}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--expect")
    parser.add_argument("--result")
    args = parser.parse_args()
    if args.expect:
        expect(args.expect, args.result)
    else:
        generate(args.out, args.seed)


if __name__ == "__main__":
    main()
