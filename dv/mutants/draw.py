#!/usr/bin/env python3
# ============================================================================
# draw.py : draws the mutant lines and writes the mutant table
# ============================================================================
"""Draws RTL lines with shuf from a fixed random source, half of them from
control logic, and gives each the first fault of the fixed operator list that
applies to it. The table is written once. A later draw (--add) only appends
rows, taking them from the class that is short of half of --count, among lines
not yet in the table, with the seed raised by the id of the first new row.

Mutants are deliberate test bugs. Each is applied to a copy of the tree by
run.py, never to the product.
"""
import argparse
import csv
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.csv")
UNITS = ["adc", "rsmp", "p1", "gi", "fft", "trk", "chest", "eq", "cell", "ctl", "csr"]

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)(?=[A-Za-z_(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(\w*state\w*|\w*valid\w*|\w*ready\w*|\w*req\w*|\w*ack\w*|\w*gnt\w*|\w*busy\w*|"
    r"\w*pend\w*|\w*first\w*|\w*last\w*|\w*count\w*|\w*cnt\w*|\w*done\w*|\w*start\w*|"
    r"\w*_en\w*|\w*flush\w*|\w*drop\w*|\w*bank\w*|\w*room\w*)\b")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire\s*\[|reg\s*\[|module|\.|\)|genvar)")


def masked(code):
    """The line with bit ranges, indices and replication counts blanked, so a
    fault lands on logic and not on a width."""
    out = list(code)
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth:
            out[index] = " "
        if char == "]" and depth:
            depth -= 1
    text = "".join(out)
    for match in re.finditer(r"\{\s*\([^{}]*\)\s*\{|\{\s*[\w\s*+-]+\{", text):
        text = text[:match.start()] + " " * (match.end() - match.start()) + text[match.end():]
    return text


DECLARATION = re.compile(r"^\s*(reg|wire|logic|integer)\b[^=]*;\s*$")


def candidates():
    control, datapath = [], []
    for unit in UNITS:
        for path in sorted(glob.glob(os.path.join(ROOT, "rtl", unit, "*.v"))):
            rel = os.path.relpath(path, ROOT)
            with open(path) as handle:
                text = handle.read()
            # generated constant tables hold no hand-written logic
            if "generated" in "\n".join(text.splitlines()[:4]).lower():
                continue
            for number, line in enumerate(text.splitlines(), 1):
                code = line.split("//")[0]
                if not code.strip() or SKIP.match(code) or "$" in code or DECLARATION.match(code):
                    continue
                if not any(re.search(pattern, masked(code)) for _, pattern, _ in OPERATORS):
                    continue
                row = f"{rel}:{number}"
                (control if CONTROL_WORDS.search(code) else datapath).append(row)
    return control, datapath


def shuf(rows, count, seed):
    source = os.path.join(ROOT, "build", "mutants", f"random_{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(bytes((seed * 7919 + i * 104729) % 251 for i in range(1 << 16)))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(rows) + "\n", capture_output=True, text=True, check=True)
    return out.stdout.split()


def mutate(line):
    for name, pattern, replacement in OPERATORS:
        code = line.split("//")[0]
        match = re.search(pattern, masked(code))
        if match:
            return name, code[:match.start()] + replacement + code[match.end():] + line[len(code):]
    return None, None


def table_row(index, row, kind):
    path, number = row.rsplit(":", 1)
    with open(os.path.join(ROOT, path)) as source:
        line = source.read().splitlines()[int(number) - 1]
    name, new = mutate(line)
    unit = path.split("/")[1]
    return [f"M{index:02d}", path, number, kind, name, line.strip(), new.strip(), f"{unit}_*"]


def add(args):
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["old"]) for row in rows}
    control, datapath = candidates()
    first = max(int(row["id"][1:]) for row in rows) + 1
    drawn = []
    for kind, pool in (("control", control), ("datapath", datapath)):
        share = args.count // 2 if kind == "control" else args.count - args.count // 2
        short = share - sum(1 for row in rows if row["class"] == kind)
        if short <= 0:
            continue
        fresh = []
        for row in pool:
            path, number = row.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as source:
                line = source.read().splitlines()[int(number) - 1]
            if (path, line.strip()) not in taken:
                fresh.append(row)
        drawn += [(row, kind) for row in shuf(fresh, short, args.seed + first + len(drawn))]
    if not drawn:
        sys.exit(f"mutants.csv already holds {args.count} rows in balance")
    with open(TABLE, "a", newline="") as handle:
        writer = csv.writer(handle)
        for offset, (row, kind) in enumerate(drawn):
            writer.writerow(table_row(first + offset, row, kind))
    print(f"appended {len(drawn)} rows to {TABLE} from M{first:02d}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--add", action="store_true",
                        help="append rows to the existing table up to --count")
    args = parser.parse_args()
    if args.add:
        if not os.path.exists(TABLE):
            sys.exit("mutants.csv is missing: make the first draw without --add")
        add(args)
        return
    if os.path.exists(TABLE):
        sys.exit("mutants.csv exists: the draw is made once; later draws only append rows (--add)")
    control, datapath = candidates()
    half = args.count // 2
    drawn = [(row, "control") for row in shuf(control, half, args.seed)]
    drawn += [(row, "datapath") for row in shuf(datapath, args.count - half, args.seed + 1)]
    with open(TABLE, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "file", "line", "class", "operator", "old", "new", "test"])
        for index, (row, kind) in enumerate(drawn, 1):
            writer.writerow(table_row(index, row, kind))
    print(f"wrote {TABLE} with {len(drawn)} rows")


if __name__ == "__main__":
    main()
