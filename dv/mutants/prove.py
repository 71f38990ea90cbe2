#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys


def read_rows(path):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def prove(row, args, root):
    config = os.path.join(root, "dv/mutants/equiv", row["id"] + ".eqy")
    if not os.path.exists(config):
        return "NO CONFIG"
    work = os.path.abspath(os.path.join(args.build_dir, row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # the unit as it stands and a copy with the row planted
    with open(os.path.join(root, row["file"])) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "GONE"
    with open(os.path.join(work, "gold.v"), "w") as handle:
        handle.write("\n".join(lines))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(os.path.join(work, "gate.v"), "w") as handle:
        handle.write("\n".join(lines))
    with open(config) as handle:
        text = handle.read().replace("@RTL@", os.path.join(root, "rtl"))
    with open(os.path.join(work, "job.eqy"), "w") as handle:
        handle.write(text)

    with open(os.path.join(work, "eqy.log"), "w") as log:
        result = subprocess.run(["eqy", "-j", str(args.jobs), "-f", "job.eqy"], cwd=work,
                                stdout=log, stderr=subprocess.STDOUT)
    # eqy marks its result with an empty file named after it
    if result.returncode == 0 and os.path.exists(os.path.join(work, "job", "PASS")):
        return "EQUIVALENT"
    return "NOT PROVED"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build-dir", default="build/equiv")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    root = os.getcwd()
    rows = {row["id"]: row for row in read_rows(args.table)}
    bad = 0
    for ident in args.ids:
        outcome = prove(rows[ident], args, root) if ident in rows else "NO ROW"
        bad += outcome != "EQUIVALENT"
        print(f"{ident} {outcome}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
