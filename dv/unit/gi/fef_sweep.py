#!/usr/bin/env python3
# ============================================================================
# fef_sweep.py : guard found across FEF parts, bit-exact model
# ============================================================================
"""Runs the bit-exact model of the guard-interval metric on the stimulus of
the metric case t2_fef_carry_1k over several seeds and FEF part lengths, and
counts the T2 frame in which the guard is found. The seed moves the start of
the search and the FEF length moves the symbol grid of each pair of frames
against the periods of the hypothesis, so together they cover the phases a
signal can take. Frame 2 is the second frame of the first pair that the
search sees whole, the earliest the run of section 3.1 of the guard-interval
unit specification can reach twelve hits."""
import argparse
import collections
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gi_metric_model as model  # noqa: E402
import run_metric  # noqa: E402


def frame_found(seed, fef_len):
    case = dict(run_metric.CASES["t2_fef_carry_1k"])
    case["seed"] = seed
    case["fef"] = (case["fef"][0], fef_len, case["fef"][2])
    longest = max((1 << l) + g for l, g in case["hyps"])
    en_at = longest + 16
    total = en_at + case["periods"] * longest
    kinds = []
    samples, p1_index = run_metric.make_signal(case, total, kinds)
    sidx0 = 0xFFFF0000
    dets = run_metric.detections(case, p1_index, en_at, total, sidx0)
    t2_log2 = 10
    _, found = model.run(samples, sidx0, en_at, case["hyps"], len(case["hyps"]), case["thr"],
                         case["avg"], case["dvbt"], t2_log2, dets)
    if found is None:
        return None
    at = (found[2] - sidx0) & model.MASK32
    return sum(1 for start, kind in zip(p1_index, kinds)
               if kind == "t2" and en_at <= start <= at)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--first", type=int, default=7700, help="shortest FEF part")
    parser.add_argument("--last", type=int, default=8788, help="longest FEF part")
    parser.add_argument("--step", type=int, default=32)
    args = parser.parse_args()
    counts = collections.Counter()
    for seed in range(1, args.seeds + 1):
        for fef_len in range(args.first, args.last + 1, args.step):
            frame = frame_found(seed, fef_len)
            label = "not found" if frame is None else f"found in frame {frame}"
            counts[label] += 1
            if frame != 2:
                print(f"FIGURE fef sweep seed {seed} FEF {fef_len}: guard {label}", flush=True)
    total = sum(counts.values())
    for label in sorted(counts, key=lambda k: (k == "not found", len(k), k)):
        print(f"FIGURE fef sweep guard {label}: {counts[label]} of {total}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
