#!/usr/bin/env python3
# ============================================================================
# run_cp_full.py : tracking estimates with a full CP memory
# ============================================================================
"""Runs the estimate test of run.py with a continual-pilot table of exactly
as many carriers as the CP memory holds, 2^(MAX_FFT_LOG2 - 5) at the
testbench's MAX_FFT_LOG2 of 15. The memory is full but does not overflow, so
every symbol must give its estimate.

Options other than --cp-count go to run.py unchanged.
"""
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import run as trk  # noqa: E402

TB_MAX_FFT_LOG2 = 15
CP_MEMORY = 1 << (TB_MAX_FFT_LOG2 - 5)


def full_table(count):
    """CP positions drawn from a fixed seed, first and last carrier excluded."""
    def positions(log2n, ext=False, pp=0):
        ktot = trk.bol_tables.k_total(log2n, ext)
        rng = np.random.default_rng(0x4346_0000 + log2n)
        pool = np.arange(1, ktot - 1)
        return np.sort(rng.choice(pool, count, replace=False)).astype(int)
    return positions


def main():
    count = CP_MEMORY
    argv = []
    args = iter(sys.argv[1:])
    for item in args:
        if item == "--cp-count":
            count = int(next(args))
        elif item.startswith("--cp-count="):
            count = int(item.split("=", 1)[1])
        else:
            argv.append(item)
    # every caller of the table in the model and the table writer sees this set
    trk.bol_tables.cp_positions = full_table(count)
    print(f"FIGURE trk CP table of {count} carriers, CP memory of {CP_MEMORY} entries")
    sys.argv = [sys.argv[0]] + argv
    return trk.main()


if __name__ == "__main__":
    sys.exit(main())
