#!/usr/bin/env python3
import argparse
import os
import random
import re
import subprocess
import tempfile

HEADER = ("# Deliberate test bugs: each row is a one-line fault planted in a copy of rtl/ by run.py,\n"
          "# never in the design. Rows come from draw.py or from faults found at the ports, and are only\n"
          "# ever added.\n"
          "id\tfile\tline\told\tnew\ttest\tkind\n")
SKIP = re.compile(r"^\s*(//|`|\(\*|module\b|endmodule\b|input\b|output\b|inout\b|wire\b|reg\b|integer\b|"
                  r"localparam\b|parameter\b|genvar\b|begin\b|end\b|else\s*begin\s*$|endcase\b|"
                  r"endgenerate\b|generate\b|default\s*:\s*begin\b|\)|\);)")
CONTROL = re.compile(r"\b(if|case|state\w*|\w*_valid\w*|\w*_ready\w*|\w*_en\w*|rst_n)\b")


def operators():
    # fixed list of faults, tried in a drawn order
    def invert_condition(text):
        return re.sub(r"\bif \((.*)\)", r"if (!(\1))", text, count=1)

    def in_width(text, position):
        # part selects and replication counts size a word; a fault there is mostly a no-op
        prefix = text[:position]
        opening = prefix.rfind("{(")
        return prefix.count("[") != prefix.count("]") or (opening >= 0 and ")" not in prefix[opening:])

    def swap_add_subtract(text):
        for match in re.finditer(r" ([+-]) ", text):
            if not in_width(text, match.start()):
                swapped = " - " if match.group(1) == "+" else " + "
                return text[:match.start()] + swapped + text[match.end():]
        return text

    def change_comparison(text):
        table = {"==": "!=", "!=": "==", "<=": "<", ">=": ">", "<": "<=", ">": ">="}
        return re.sub(r"(?<![<>=!])(==|!=|>=|(?<!<)<(?![<=])|(?<!-)>(?![>=]))",
                      lambda m: table[m.group(1)], text, count=1)

    def off_by_one(text):
        for match in re.finditer(r"(?<![\w'.])(\d+)(?![\w'.])", text):
            if not in_width(text, match.start()):
                return text[:match.start()] + str(int(match.group(1)) + 1) + text[match.end():]
        return text

    def flip_reset_value(text):
        return re.sub(r"<= (\d*)'(b|d|h)?([01])\b",
                      lambda m: f"<= {m.group(1)}'{m.group(2) or ''}{1 - int(m.group(3))}", text, count=1)

    def drop_term(text):
        return re.sub(r" (&&|\|\||&|\||\^) [\w.\[\]:']+", "", text, count=1)

    return [invert_condition, swap_add_subtract, change_comparison, off_by_one, flip_reset_value, drop_term]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+", help="rtl/FILE.v=TEST")
    parser.add_argument("--count", type=int, required=True, help="rows for each unit")
    parser.add_argument("--kind", choices=["control", "data"], help="draw only lines of this kind")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    if not os.path.exists(args.table):
        with open(args.table, "w") as handle:
            handle.write(HEADER)
    with open(args.table) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")][1:]
    taken = {(row[1], row[2]) for row in rows}
    # rows whose line is gone leave the table, so the next id follows the highest one
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1

    with tempfile.TemporaryDirectory() as scratch:
        source = os.path.join(scratch, "random")
        with open(source, "w") as handle:
            handle.write("moonwort mutants\n" * 65536)
        for unit in args.units:
            path, test = unit.split("=")
            with open(path) as handle:
                lines = handle.read().split("\n")
            candidates = [f"{number}" for number, text in enumerate(lines, 1)
                          if text.strip() and not SKIP.match(text) and (path, str(number)) not in taken
                          and (args.kind is None
                               or (args.kind == "control") == bool(CONTROL.search(text)))]
            listing = os.path.join(scratch, "lines")
            with open(listing, "w") as handle:
                handle.write("\n".join(candidates) + "\n")
            order = subprocess.run(["shuf", f"--random-source={source}", listing], check=True,
                                   capture_output=True, text=True).stdout.split()
            drawn = 0
            for number in order:
                if drawn == args.count:
                    break
                old = lines[int(number) - 1].strip()
                faults = operators()
                random.Random(f"{path}:{number}").shuffle(faults)
                for fault in faults:
                    new = fault(old)
                    if new != old:
                        kind = "control" if CONTROL.search(old) else "data"
                        rows.append([f"m{next_id:03d}", path, number, old, new, test, kind])
                        with open(args.table, "a") as handle:
                            handle.write("\t".join(rows[-1]) + "\n")
                        next_id += 1
                        drawn += 1
                        break
            if drawn < args.count:
                print(f"{path}: only {drawn} lines could take a fault")


if __name__ == "__main__":
    main()
