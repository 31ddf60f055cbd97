#!/usr/bin/env python3
# ============================================================================
# p2_sweep.py : false decisions of the P2 guard rule, float receiver
# ============================================================================
"""Counts the outcomes of the decision on the P2 guard (guard-interval unit
specification, section 3.5) in the float receiver over many stimuli of the
metric testbench: every T2 guard of 16K and 32K on AWGN at 0 and plus and
minus 60 ppm, and with a 0 dB echo inside the guard at several delays, the
P1 timing placed between the two paths. A decision of another guard than
the one sent is a false decision. The float rule is the one the bit-exact
model and the design are checked against in the metric tests, without the
quantization of the sums."""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import bol_rx  # noqa: E402
import run_metric  # noqa: E402


def one(log2n, gi, seed, ppm=0.0, echo=None):
    case = run_metric.p2_case(log2n, gi, seed, ppm=ppm, echo=echo)
    n = 1 << log2n
    total = 4 * (n + gi) + 2 * 2048
    samples, p1_index = run_metric.make_signal(case, total)
    late = echo[0] // 2 if echo else 0
    for start in p1_index:
        if start + 2048 + n + 8192 < len(samples):
            return bol_rx.guard_p2(samples.astype(complex), start + late, log2n)
    return "none"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", type=int, default=10)
    args = parser.parse_args()
    total_wrong = 0
    rows = []
    for log2n, guards in ((14, run_metric.GUARDS_16K), (15, run_metric.GUARDS_32K)):
        for gi in guards:
            for label, ppm, frac in (("awgn", 0.0, None), ("p60", 60.0, None),
                                     ("m60", -60.0, None), ("echo25", 0.0, 0.25),
                                     ("echo50", 0.0, 0.5), ("echo90", 0.0, 0.9)):
                found = refused = wrong = 0
                for seed in range(args.seeds):
                    echo = (max(int(gi * frac), 1), 1.0) if frac else None
                    g = one(log2n, gi, 1000 + seed, ppm, echo)
                    if g == "none":
                        print(f"ERROR {log2n} {gi} {label} seed {seed}: no P1 in the stimulus")
                        return 1
                    if g is None:
                        refused += 1
                    elif g == gi:
                        found += 1
                    else:
                        wrong += 1
                total_wrong += wrong
                rows.append((1 << log2n, gi, label, found, refused, wrong))
                print(f"FIGURE p2 sweep {1 << log2n} guard {gi} {label}: found {found}, "
                      f"refused {refused}, false {wrong} of {args.seeds}", flush=True)
    print(f"FIGURE p2 sweep false decisions {total_wrong} of {len(rows) * args.seeds}")
    if total_wrong:
        print(f"TEST FAILED with {total_wrong} errors")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
