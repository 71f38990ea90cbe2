#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import os
import shutil
import subprocess
import sys

SHARED = ["dv", "doc", "syn", "tools", "Makefile"]


def read_rows(path):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def run_mutant(row, args, root):
    copy = os.path.abspath(os.path.join(args.build_dir, row["id"]))
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(copy, "rtl"))
    for name in SHARED:
        if os.path.exists(os.path.join(root, name)):
            os.symlink(os.path.join(root, name), os.path.join(copy, name))

    # plant the fault
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved; it counts only where its text is still unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "GONE"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    results = os.path.join(copy, "results.json")
    subprocess.run([sys.executable, os.path.join(root, "dv/run_tests.py"), "--root", copy, "--jobs", "1",
                    "--only", row["test"], "--timeout", str(args.timeout), "--results", results],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if not os.path.exists(results):
        return row, "NO RESULT"
    with open(results) as handle:
        status = json.load(handle)[0]["status"]
    # only a failure by the testbench's own checks or watchdog is a kill
    return row, {"FAIL": "KILLED", "PASS": "SURVIVED"}.get(status, status)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--waived", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--timeout", type=float, default=600)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    root = os.getcwd()
    units = args.units.split()
    rows = [row for row in read_rows(args.table)
            if os.path.splitext(os.path.basename(row["file"]))[0] in units]
    if not rows:
        sys.exit("mutants: no row belongs to an enabled unit (MUTANT_UNITS)")
    waived = {}
    if os.path.exists(args.waived):
        for line in open(args.waived):
            words = line.split(None, 1)
            if words and not words[0].startswith("#"):
                if len(words) < 2:
                    sys.exit(f"mutants: waiver of {words[0]} has no reason")
                waived[words[0]] = words[1].strip()

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_mutant(row, args, root), rows))
    bad = 0
    for row, outcome in outcomes:
        note = ""
        if outcome == "SURVIVED" and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif outcome != "KILLED":
            bad += 1
        print(f"{row['id']} {outcome:9} {row['file']}:{row['line']} {row['test']}{note}")
    killed = sum(1 for _, outcome in outcomes if outcome == "KILLED")
    print(f"{killed} killed, {bad} not killed and not waived, of {len(outcomes)}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
