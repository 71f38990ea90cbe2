#!/usr/bin/env python3
import argparse
import fnmatch
import json
import os
import subprocess
import sys


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                sys.exit(f"{path}:{number}: an exclusion needs a reason")
            pattern, lines = words[0], None
            if ":" in pattern:
                pattern, span = pattern.split(":")
                first, _, last = span.partition("-")
                lines = (int(first), int(last or first))
            rules.append((pattern, lines))
    return rules


def excluded(rules, path, line):
    for pattern, lines in rules:
        if fnmatch.fnmatch(path, pattern) and (lines is None or lines[0] <= line <= lines[1]):
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.results) as handle:
        results = json.load(handle)
    data = [os.path.join(result["out"], "coverage.dat") for result in results]
    missing = [path for path in data if not os.path.exists(path)]
    if not data or missing:
        sys.exit("coverage data missing: " + " ".join(missing or ["no test ran"]))
    info = os.path.join(args.out, "merged.info")
    subprocess.run(["verilator_coverage", "--write-info", info] + data, check=True)
    rules = read_exclusions(args.exclude)

    # line and branch counts of rtl/
    lines, branches = {}, {}
    source = None
    with open(info) as handle:
        for record in handle:
            record = record.strip()
            if record.startswith("SF:"):
                source = os.path.relpath(record[3:])
            elif source is None or not source.startswith("rtl/"):
                continue
            elif record.startswith("DA:"):
                number, count = record[3:].split(",")[:2]
                if not excluded(rules, source, int(number)):
                    key = (source, int(number))
                    lines[key] = lines.get(key, 0) + int(count)
            elif record.startswith("BRDA:"):
                number, block, branch, count = record[5:].split(",")
                if not excluded(rules, source, int(number)):
                    key = (source, int(number), block, branch)
                    hits = 0 if count == "-" else int(count)
                    branches[key] = branches.get(key, 0) + hits
    if not lines:
        sys.exit("no rtl/ lines in the coverage data")

    failed = False
    for name, table in (("line", lines), ("branch", branches)):
        total = len(table)
        hit = sum(1 for count in table.values() if count > 0)
        percent = 100.0 * hit / total if total else 100.0
        print(f"{name} coverage of rtl/: {hit}/{total} = {percent:.1f}% (minimum {args.min:.0f}%)")
        failed |= percent < args.min
    with open(os.path.join(args.out, "missed.txt"), "w") as handle:
        for key, count in sorted(lines.items()):
            if count == 0:
                handle.write(f"{key[0]}:{key[1]} line\n")
        for key, count in sorted(branches.items()):
            if count == 0:
                handle.write(f"{key[0]}:{key[1]} branch {key[3]}\n")
    print("missed lines and branches: " + os.path.join(args.out, "missed.txt"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
