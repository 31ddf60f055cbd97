#!/usr/bin/env python3
# ============================================================================
# coverage.py : line and branch coverage of the RTL over the test suite
# ============================================================================
"""Runs every registered test built with coverage, merges the data and
reports line and branch coverage of the files under rtl/ (the PDK macro
models excluded). Lines listed in dv/coverage_exclusions.txt, each with its
reason, are left out of both counts. The run fails below 90 % of either,
when no coverage data was written, when a file of rtl/bol_demod.f was not
compiled by any test of the run, and when a test failed in the coverage
build other than one listed in dv/known_issues.txt.

The formal proofs run no simulation and the mutant rows simulate mutated
copies of the RTL, so neither is part of the run. Tests run in parallel on
as many jobs as the processors the script may use (its CPU affinity, so
taskset limits it), or on --jobs.
"""
import argparse
import collections
import glob
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
OUT = os.path.join(ROOT, "build", "coverage")
TARGET = 90.0
SKIPPED = ("formal_*", "mutant_*")


def default_jobs():
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except AttributeError:
        return max(1, os.cpu_count() or 1)


def load_exclusions():
    excluded = {}
    path = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    where, _, reason = line.partition("|")
                    if not reason.strip():
                        sys.exit(f"coverage exclusion without a reason: {line}")
                    excluded[where.strip()] = reason.strip()
    return excluded


def design_files(path):
    """RTL files of the design's file list, the macro models left out."""
    files = []
    with open(os.path.join(ROOT, path)) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            files += design_files(words[index + 1])
            index += 1
        elif not word.startswith(("-", "+", "//")):
            files.append(os.path.relpath(os.path.realpath(os.path.join(ROOT, word)), ROOT))
        index += 1
    return [name for name in files if not name.startswith("rtl/macros/")]


def parse_info(path, excluded):
    lines = collections.defaultdict(dict)
    current = None
    with open(path) as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                name = os.path.relpath(os.path.realpath(raw[3:]), ROOT)
                keep = name.startswith("rtl/") and not name.startswith("rtl/macros/")
                current = name if keep else None
            elif current and raw.startswith("DA:"):
                number, count = raw[3:].split(",")[:2]
                if f"{current}:{number}" not in excluded:
                    lines[current][number] = max(lines[current].get(number, 0), int(count))
    return lines


def parse_branches(files, excluded):
    """Branch arms from the raw data, one per source place whatever the
    instance or testbench that held it.

    The merged info file numbers no arm, so the arms of one line from
    several testbenches cannot be told apart there. Each point of the data
    files is a quoted list of fields, each led by byte 1 and its letter or
    name and byte 2 (f file, l line, n column, t type, o arm, h instance),
    followed by its count.
    """
    branches = collections.defaultdict(dict)
    for path in files:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for raw in handle:
                if not raw.startswith("C '"):
                    continue
                body, _, count = raw.rstrip("\n").rpartition("' ")
                fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if item)
                if fields.get("t") != "branch":
                    continue
                name = os.path.relpath(os.path.realpath(os.path.join(ROOT, fields["f"])), ROOT)
                if not name.startswith("rtl/") or name.startswith("rtl/macros/"):
                    continue
                if f"{name}:{fields['l']}" in excluded:
                    continue
                key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
                branches[name][key] = max(branches[name].get(key, 0), int(count))
    return branches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", default="*")
    parser.add_argument("--jobs", type=int, default=default_jobs())
    parser.add_argument("--skip", action="append", default=[],
                        help="glob of test names left out, may be repeated")
    parser.add_argument("--keep", action="store_true",
                        help="add to the data of earlier runs instead of clearing it")
    parser.add_argument("--no-run", action="store_true", help="merge existing data only")
    args = parser.parse_args()
    data_dir = os.path.join(OUT, "dat")
    run_failed = False
    if not args.no_run:
        if not args.keep:
            subprocess.run(["rm", "-rf", data_dir])
        os.makedirs(data_dir, exist_ok=True)
        env = dict(os.environ, SIM_COVERAGE="1", COVERAGE_DIR=data_dir)
        command = [sys.executable, os.path.join(ROOT, "dv/run_tests.py"), "--test", args.test,
                   "--jobs", str(args.jobs)]
        for pattern in SKIPPED + tuple(args.skip):
            command += ["--skip", pattern]
        run_failed = subprocess.run(command, env=env, cwd=ROOT).returncode != 0
    files = sorted(glob.glob(os.path.join(data_dir, "*.dat")))
    if not files:
        print("coverage: no coverage data was written")
        return 1
    info = os.path.join(OUT, "merged.info")
    subprocess.run(["verilator_coverage", "--write-info", info] + files, check=True,
                   stdout=subprocess.DEVNULL)
    excluded = load_exclusions()
    lines = parse_info(info, excluded)
    branches = parse_branches(files, excluded)
    total_lines = hit_lines = total_branches = hit_branches = 0
    print(f"{'file':44s} {'lines':>12s} {'branches':>12s}")
    for name in sorted(set(lines) | set(branches)):
        line_total = len(lines[name])
        line_hit = sum(1 for c in lines[name].values() if c > 0)
        branch_total = len(branches[name])
        branch_hit = sum(1 for c in branches[name].values() if c > 0)
        total_lines += line_total
        hit_lines += line_hit
        total_branches += branch_total
        hit_branches += branch_hit
        print(f"{name:44s} {line_hit:5d}/{line_total:<6d} {branch_hit:5d}/{branch_total:<6d}")
    # A design file with no point was not compiled by the run, or holds no
    # statement that the simulator counts (a file of instances alone).
    unmeasured = sorted(set(design_files("rtl/bol_demod.f")) - set(lines) - set(branches))
    for name in unmeasured:
        print(f"{name:44s} not measured, no coverage point from the run")
    line_pct = 100.0 * hit_lines / max(total_lines, 1)
    branch_pct = 100.0 * hit_branches / max(total_branches, 1)

    # totals of each unit, the folder under rtl/
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name in set(lines) | set(branches):
        parts = name.split("/")
        unit = parts[1] if len(parts) > 2 else "top"
        units[unit][0] += sum(1 for c in lines[name].values() if c > 0)
        units[unit][1] += len(lines[name])
        units[unit][2] += sum(1 for c in branches[name].values() if c > 0)
        units[unit][3] += len(branches[name])
    print()
    print(f"{'unit':12s} {'lines':>18s} {'branches':>18s}")
    for unit in sorted(units):
        line_hit, line_total, branch_hit, branch_total = units[unit]
        print(f"FIGURE coverage unit {unit:8s} lines {100.0 * line_hit / max(line_total, 1):5.1f} % "
              f"({line_hit}/{line_total}) branches "
              f"{100.0 * branch_hit / max(branch_total, 1):5.1f} % ({branch_hit}/{branch_total})")
    print(f"FIGURE coverage lines {line_pct:.1f} % branches {branch_pct:.1f} % (target {TARGET:.0f})")
    if unmeasured:
        print(f"coverage: {len(unmeasured)} design files not measured, so the figures are incomplete")
    if run_failed:
        print("coverage: tests failed in the coverage build, so the figures are incomplete")
    if unmeasured or run_failed:
        return 1
    return 0 if line_pct >= TARGET and branch_pct >= TARGET else 1


if __name__ == "__main__":
    sys.exit(main())
