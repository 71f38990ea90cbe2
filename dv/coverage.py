#!/usr/bin/env python3
import argparse
import fnmatch
import json
import os
import re
import subprocess
import sys

KNOWN_ISSUE = re.compile(r"^- ``([^`]+)``:")


COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(?:cover\s+property\b.*)?$")
MODULE = re.compile(r"^\s*module\s+(\w+)")
ENDMODULE = re.compile(r"^\s*endmodule\b")


def read_exclusions(path):
    rules, covers = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                sys.exit(f"{path}:{number}: an exclusion needs a reason")
            if words[0].startswith("cover:"):
                covers.append(words[0][len("cover:"):])
                continue
            pattern, lines = words[0], None
            if ":" in pattern:
                pattern, span = pattern.split(":")
                first, _, last = span.partition("-")
                lines = (int(first), int(last or first))
            rules.append((pattern, lines))
    return rules, covers


# cover points declared in the checkers, by file and label, so that a point missing from the data fails
def declared_covers(folder):
    points = {}
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        module, label = None, None
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                match = MODULE.match(line)
                if match:
                    module = match.group(1)
                elif ENDMODULE.match(line):
                    module = None
                match = COVER_LABEL.match(line)
                if match:
                    label = match.group(1)
                if label and "cover property" in line:
                    if module is None or (path, label) in points:
                        sys.exit(f"{path}:{number}: cover point {label} outside a module or not unique")
                    points[(path, label)] = f"{module}.{label}"
                    label = None
                elif label and line.strip() and not match:
                    label = None
    return points


# units by file name, first match wins
UNITS = [
    ("time base", ("mw_timebase",)),
    ("PPS and DAC SPI", ("mw_pps", "mw_dac_spi")),
    ("acquisition", ("mw_acq",)),
    ("tracking bank", ("mw_track",)),
    ("loop engine", ("mw_loop", "mw_cn0_table")),
    ("time solution", ("mw_time_solution", "mw_sol_", "mw_div_iter")),
    ("disciplining loop", ("mw_discipline", "mw_disc_")),
    ("registers", ("mw_regs",)),
    ("dump FIFO", ("mw_dump_fifo",)),
    ("RAM wrappers", ("mw_ram_",)),
    ("top", ("mw_gpsdo_top",)),
]


def unit_of(path):
    name = os.path.basename(path)
    for unit, prefixes in UNITS:
        if name.startswith(prefixes):
            return unit
    return "other"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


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
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--checkers", default="rtl/chk")
    args = parser.parse_args()

    with open(args.results) as handle:
        results = json.load(handle)

    # only passing tests count; a failing test that is not a known issue fails the run
    known = set()
    if os.path.exists(args.known):
        with open(args.known) as handle:
            known = {match.group(1) for match in map(KNOWN_ISSUE.match, handle) if match}
    data, missing, left_out = [], [], []
    for result in results:
        path = os.path.join(result["out"], "coverage.dat")
        if result.get("status") == "PASS" and os.path.exists(path):
            data.append(path)
        elif result["name"] in known:
            left_out.append(result["name"])
        else:
            missing.append(f"{result['name']} ({result.get('status', 'no status')})")
    if not data:
        sys.exit("coverage data missing: no test passed")
    info = os.path.join(args.out, "merged.info")
    subprocess.run(["verilator_coverage", "--write-info", info] + data, check=True)
    rules, cover_rules = read_exclusions(args.exclude)

    # line counts of rtl/ from the merged data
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

    # branch arms from the raw data, one per file, line, column and kind over every instance,
    # because the merged listing counts each instance of a statement as a branch of its line;
    # cover points summed over every instance and test, by checker module and label
    covers = {}
    for path in data:
        with open(path, errors="replace") as handle:
            for record in handle:
                if not record.startswith("C '"):
                    continue
                text, _, count = record.rstrip("\n").rpartition("' ")
                fields = dict(item.split("\x02", 1) for item in text[3:].split("\x01") if item)
                source = os.path.relpath(fields.get("f", ""))
                if fields.get("t") == "user" and source.startswith(args.checkers.rstrip("/") + "/"):
                    key = (source, fields.get("o", ""))
                    covers[key] = covers.get(key, 0) + int(count)
                    continue
                if fields.get("t") != "branch" or not source.startswith("rtl/"):
                    continue
                if not excluded(rules, source, int(fields["l"])):
                    key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                    branches[key] = branches.get(key, 0) + int(count)
    if not lines:
        sys.exit("no rtl/ lines in the coverage data")

    # per file and per unit
    counts = {}
    for table, column in ((lines, 0), (branches, 2)):
        for key, count in table.items():
            entry = counts.setdefault(key[0], [0, 0, 0, 0])
            entry[column] += 1
            entry[column + 1] += int(count > 0)
    units = {}
    for path, entry in counts.items():
        total = units.setdefault(unit_of(path), [0, 0, 0, 0])
        for index in range(4):
            total[index] += entry[index]
    report = []
    for title, table in (("unit", units), ("file", counts)):
        report.append(f"{title:<28} {'lines':>16} {'branches':>16}")
        for name, (line_total, line_hit, branch_total, branch_hit) in sorted(
                table.items(), key=lambda item: percent(item[1][1], item[1][0])):
            report.append(f"{name:<28} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
                          f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
        report.append("")
    with open(os.path.join(args.out, "units.txt"), "w") as handle:
        handle.write("\n".join(report))
    print("\n".join(report[:len(units) + 1]))

    failed = False
    for name, table in (("line", lines), ("branch", branches)):
        total = len(table)
        hit = sum(1 for count in table.values() if count > 0)
        print(f"{name} coverage of rtl/: {hit}/{total} = {percent(hit, total):.1f}% "
              f"(minimum {args.min:.0f}%)")
        failed |= percent(hit, total) < args.min
    with open(os.path.join(args.out, "missed.txt"), "w") as handle:
        for key, count in sorted(lines.items()):
            if count == 0:
                handle.write(f"{key[0]}:{key[1]} line\n")
        for key, count in sorted(branches.items()):
            if count == 0:
                handle.write(f"{key[0]}:{key[1]} branch {key[3]}\n")
    print("missed lines and branches: " + os.path.join(args.out, "missed.txt"))
    print("figures per file: " + os.path.join(args.out, "units.txt"))

    # cover points: every declared point must appear in the data, and a point never hit fails
    # unless an exclusion names it
    declared = declared_covers(args.checkers)
    if not declared:
        print(f"no cover points declared in {args.checkers}")
        failed = True
    report, unread, missed, waived = [], [], [], []
    for key in sorted(set(declared) | set(covers)):
        name = declared.get(key, f"{key[0]}:{key[1]}")
        waiver = any(fnmatch.fnmatch(name, pattern) for pattern in cover_rules)
        if key not in covers:
            unread.append(name)
            report.append(f"{name:<48} {'no data':>10}")
            continue
        if key not in declared:
            unread.append(name)
        count = covers[key]
        note = ""
        if count == 0:
            (waived if waiver else missed).append(name)
            note = " excluded" if waiver else " MISSED"
        report.append(f"{name:<48} {count:>10}{note}")
    with open(os.path.join(args.out, "covers.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    hit = sum(1 for key in declared if covers.get(key, 0) > 0)
    print(f"cover points hit: {hit}/{len(declared)}, {len(waived)} excluded, {len(missed)} missed, "
          f"{len(unread)} not read")
    if unread:
        print("cover points not read: " + " ".join(unread))
    if missed:
        print("cover points never hit: " + " ".join(missed))
    failed |= bool(unread) or bool(missed)
    if left_out:
        print("known issues, not counted: " + " ".join(left_out))
    if missing:
        print(f"partial figure: {len(missing)} of {len(results)} tests gave no data: " +
              " ".join(missing))
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
