#!/usr/bin/env python3
# ============================================================================
# run.py : run every SymbiYosys proof and report one line each
# ============================================================================
"""Runs the proofs under dv/formal with SymbiYosys, at most three at a time.

A proof passes only when SymbiYosys reports PASS. FAIL, UNKNOWN (an induction
that did not close), ERROR, a time-out or a missing status file are failures.
The script prints TEST PASSED and exits 0 only when every proof passed.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
BUILD = os.path.join(ROOT, "build", "formal")

# name, sby file, task, what a PASS means
PROOFS = [
    ("cell_mux_nch2", "cell_mux.sby", "nch2", "proof"),
    ("cell_mux_nch4", "cell_mux.sby", "nch4", "proof"),
    ("cell_mux_cover", "cell_mux.sby", "cover", "cover"),
    ("adc_fifo", "adc_fifo.sby", "prove", "proof"),
    ("adc_fifo_cover", "adc_fifo.sby", "cover", "cover"),
    ("csr_banks", "csr_banks.sby", "prove", "proof"),
    ("csr_banks_cover", "csr_banks.sby", "cover", "cover"),
    ("fft_sched_safety", "fft_sched.sby", "safety", "proof"),
    ("fft_sched_wait", "fft_sched.sby", "wait", "bounded"),
    ("fft_sched_wait_steady", "fft_sched.sby", "wait_steady", "proof"),
    ("fft_sched_slot_class", "fft_sched.sby", "slot_class", "bounded"),
    ("fft_sched_cover", "fft_sched.sby", "cover", "cover"),
    ("gi_ring", "gi_ring.sby", "prove", "proof"),
    ("gi_ring_cover", "gi_ring.sby", "cover", "cover"),
]


def option(sby_text, task, key):
    """Value of an [options] line for the task, task-prefixed lines first."""
    section = re.search(r"^\[options\]\n(.*?)(?=^\[|\Z)", sby_text, re.M | re.S)
    if not section:
        return None
    plain = None
    for line in section.group(1).splitlines():
        match = re.match(r"^(?:([\w ]+):\s*)?(\w+)\s+(.*)$", line.strip())
        if not match or match.group(2) != key:
            continue
        if match.group(1) is None:
            plain = match.group(3)
        elif task in match.group(1).split():
            return match.group(3)
    return plain


def engine(sby_text, task):
    section = re.search(r"^\[engines\]\n(.*?)(?=^\[|\Z)", sby_text, re.M | re.S)
    if not section:
        return "?"
    plain = None
    for line in section.group(1).splitlines():
        line = line.strip()
        if not line:
            continue
        match = re.match(r"^([\w ]+):\s*(.*)$", line)
        if match and not match.group(2).startswith("-"):
            if task in match.group(1).split():
                return match.group(2)
        else:
            plain = line
    return plain or "?"


def run_one(entry, timeout):
    name, sby, task, kind = entry
    workdir = os.path.join(BUILD, name)
    with open(os.path.join(HERE, sby)) as handle:
        text = handle.read()
    mode = option(text, task, "mode") or "?"
    depth = option(text, task, "depth") or "20"
    start = time.time()
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        proc = subprocess.run(
            ["sby", "-f", "-d", workdir, sby, task],
            cwd=HERE, env=env, capture_output=True, text=True, timeout=timeout)
        log = proc.stdout + proc.stderr
        timed_out = False
    except subprocess.TimeoutExpired as err:
        log = (err.stdout or b"").decode(errors="replace") if isinstance(err.stdout, bytes) \
            else (err.stdout or "")
        timed_out = True
    seconds = time.time() - start

    status = "TIMEOUT" if timed_out else None
    if status is None:
        path = os.path.join(workdir, "status")
        if os.path.exists(path):
            with open(path) as handle:
                words = handle.read().split()
            status = words[0] if words else "NO-STATUS"
        else:
            status = "NO-STATUS"

    detail = []
    failed = re.findall(r"failed assertion (\S+)", log)
    if failed:
        detail.append("failed " + ",".join(sorted(set(f.split(".", 1)[-1] for f in failed))))
    unreached = re.findall(r"summary:\s+(\S+) at \S+\.sv:[\d.-]+$", log.split("unreached cover statements:")[-1], re.M) \
        if "unreached cover statements:" in log else []
    if unreached:
        detail.append("unreached " + ",".join(sorted(set(unreached))))
    if status == "PASS" and kind == "proof":
        how = re.search(r"successful proof by (k-induction|PDR)", log)
        if how:
            detail.append("by " + how.group(1))
        elif "abc pdr" in engine(text, task):
            detail.append("by PDR")
    if status == "PASS" and kind == "bounded":
        detail.append("bounded, no failure to depth " + depth)
    passed = status == "PASS"
    line = "%-24s %-8s %-6s %-18s depth %-3s %6.1f s  %s" % (
        name, status, mode, engine(text, task), depth, seconds, "; ".join(detail))
    return passed, line.rstrip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--proof", action="append", help="run only this proof (repeatable)")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=240, help="seconds per proof")
    args = parser.parse_args()

    chosen = [p for p in PROOFS if not args.proof or p[0] in args.proof]
    unknown = set(args.proof or []) - set(p[0] for p in PROOFS)
    if unknown or not chosen:
        print("run.py: no such proof: %s" % ", ".join(sorted(unknown)) if unknown else
              "run.py: nothing to run")
        return 2

    os.makedirs(BUILD, exist_ok=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(args.jobs, 3))) as pool:
        futures = {pool.submit(run_one, p, args.timeout): p[0] for p in chosen}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

    failures = 0
    for name, *_ in chosen:
        passed, line = results[name]
        print(line, flush=True)
        failures += 0 if passed else 1

    if failures:
        print("TEST FAILED: %d of %d proofs did not pass" % (failures, len(chosen)))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
