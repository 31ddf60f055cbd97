#!/usr/bin/env python3
# ============================================================================
# run_cir_size.py : channel estimator at 2K, impulse-response size 1,024
# ============================================================================
"""Runs tb_chest on a short 2K frame with Dx 3, whose 569 columns need an
impulse-response transform of 1,024 points, the first size above the 512-point
minimum. The stimulus, reference and checks are those of run.py. The frame
is kept to a P2 and two data symbols, because each new symbol makes the
simulator evaluate the transform-size search again.
"""
import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import chest_model as cm  # noqa: E402
import run as chest  # noqa: E402

def scenario(seed):
    cfg = cm.make_cfg(log2n=11, dx=3, dy=4, ldata=2, fc=0)
    sc = chest.Scenario("cir_size_2k", cfg, seed)
    sc.setup()
    sc.frame_symbols(gap=40)
    sc.drain()
    return sc


def main():
    parser = argparse.ArgumentParser(description="bol_chest impulse-response size test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--verilator", action="store_true")
    args = parser.parse_args()

    name = "cir_size_2k" + ("_vl" if args.verilator else "")
    sc = scenario(args.seed)
    out, _ = chest.simulate(sc, "cir_size_2k", args.seed, args.verilator)
    if out is None:
        return 1
    segments, cirs, info = chest.parse_output(out)
    failures, figures = chest.check(sc, segments, [])
    sizes = sorted({1 << cm.tag_field(tag, "LOG2", 4) for tag, _ in cirs[0]})
    print("FIGURE chest %s CIR sizes %s, estimate against reference %.1f dB, worst %.1f LSB"
          % (name, sizes, figures["rtl_vs_ref_db"], figures["max_err"]))
    # the column comparison needs jobs of the expected size
    if sizes != [1024]:
        failures.append("CIR sizes %s, expected 1024 only" % sizes)
    else:
        failures += chest.check_cir(sc, cirs, [])
    for failure in failures[:20]:
        print("ERROR", failure)
    if failures or figures["symbols"] == 0:
        print("TEST FAILED: %d errors" % len(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
