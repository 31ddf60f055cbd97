#!/usr/bin/env python3
# ============================================================================
# tools/synth_report.py : summary of one gatesyn run
# ============================================================================
"""Summarize the reports that tools/synth.tcl leaves in a build folder.

Exit status follows the slack that synthesis foretells for the layout: 0
when the clock is met, 1 when it is missed, and 2 when a report is missing
or a line of it cannot be read. The ends with negative slack in the timing
report (ideal clocks, no repair) are listed as the paths with least margin.
"""

import argparse
import re
import sys
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$")
START = re.compile(r"^Startpoint ([^,\s]+)")
CELL_LINE = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+ [\^v]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ -> \S+ \((\S+)\)")
ESTIMATE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def results(folder):
    values = {}
    for line in read(folder / "results.rpt"):
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$", line)
        if match:
            values[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in values:
            raise ReportError(f"{folder / 'results.rpt'}: no line '{key}'")
    return values


def endpoints(folder):
    ends = []
    for line in read(folder / "endpoints.rpt"):
        if not line.strip() or line.startswith("#"):
            continue
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{folder / 'endpoints.rpt'}: cannot read '{line}'")
        ends.append((match.group(1), float(match.group(2)), match.group(3) or ""))
    return ends


def paths(folder):
    found = []
    current = None
    for line in read(folder / "paths.rpt"):
        match = ENDPOINT.match(line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": "", "depth": 0}
            found.append(current)
            continue
        match = START.match(line)
        if match and current is not None:
            current["start"] = match.group(1)
            continue
        if current is not None and CELL_LINE.match(line):
            current["depth"] += 1
    return found


def estimate(folder):
    """Foretold slack in ps and the sentence that gives it."""
    log = folder / "synth.log"
    for line in read(log):
        match = ESTIMATE.search(line)
        if not match:
            continue
        text = match.group(4)
        met = re.search(r"is met with (\d+(?:\.\d+)?) ps to spare", text)
        if met:
            return float(met.group(1)), text
        missed = re.search(r"missed by (\d+(?:\.\d+)?) ps", text)
        if missed:
            return -float(missed.group(1)), text
        raise ReportError(f"{log}: cannot read the layout estimate '{text}'")
    raise ReportError(f"{log}: no layout estimate (FLOW-040)")


def family(name):
    """Register bus name without bit index and cell tag."""
    name = re.sub(r"\$.*$", "", name)
    name = re.sub(r"/\w+$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--paths", type=int, default=10)
    args = parser.parse_args()
    folder = args.folder

    try:
        values = results(folder)
        ends = endpoints(folder)
        worst = paths(folder)
        foretold, note = estimate(folder)
    except ReportError as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 2

    failing = [end for end in ends if end[1] < 0]
    print(f"block               {folder.name}")
    print(f"cells               {values['cells']}")
    print(f"registers           {values['registers']}")
    print(f"area (um2)          {values['area']}")
    print(f"foretold slack (ps) {foretold:.0f}")
    print(f"worst slack (ps)    {values['worst slack']} (ideal clocks, before repair)")
    print(f"total neg. (ps)     {values['total negative slack']}")
    print(f"negative ends       {len(failing)}{' or more' if ends and len(failing) == len(ends) else ''}")
    print(f"layout estimate     {note}")

    families = {}
    for end, slack, start in failing:
        key = (family(start), family(end))
        count, least = families.get(key, (0, 0.0))
        families[key] = (count + 1, min(least, slack))
    if families:
        print("\nnegative ends by register group (start -> end: ends, worst slack ps)")
        for (start, end), (count, least) in sorted(families.items(), key=lambda item: item[1][1]):
            print(f"  {start} -> {end}: {count}, {least:.1f}")

    print(f"\nworst paths (slack ps, logic depth, start -> end)")
    for path in worst[: args.paths]:
        print(f"  {path['slack']:9.1f} {path['depth']:4d}  {path['start']} -> {path['end']}")

    if values["worst slack"] == "none":
        print("synth report: no timed path", file=sys.stderr)
        return 2
    return 1 if foretold < 0 else 0


if __name__ == "__main__":
    sys.exit(main())
