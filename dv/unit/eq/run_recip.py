#!/usr/bin/env python3
# ============================================================================
# run_recip.py : reciprocal precision sweep
# ============================================================================
"""Runs tb_eq_recip over every leading-one position of a 32-bit input, 8,192
mantissas each, and checks the relative error of 1/x against 2^-16."""
import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
LIMIT = 2.0**-16


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--verilator", action="store_true")
    args = parser.parse_args()
    build = os.path.join(ROOT, "build", "eq", "recip" + ("_vl" if args.verilator else ""))
    cmd = [os.path.join(ROOT, "tools", "sim"), "--top", "tb_eq_recip", "--build", build,
           "rtl/eq/bol_eq_recip.v", "rtl/eq/bol_eq_recip_seed.v", "dv/unit/eq/tb_eq_recip.sv"]
    if args.verilator:
        cmd.insert(1, "--verilator")
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    lines = [line for line in proc.stdout.splitlines() if line.startswith("RESULT")]
    if proc.returncode != 0 or not lines:
        sys.stdout.write(proc.stdout[-2000:] + proc.stderr[-2000:])
        print("ERROR simulation failed")
        return 1
    _, checked, worst, mean, worst_x, bad = lines[0].split()
    worst, mean = float(worst), float(mean)
    print(f"FIGURE eq reciprocal relative error max {worst:.3e} (2^{__import__('math').log2(worst):.1f}), "
          f"mean {mean:.3e} over {checked} inputs (target 2^-16)")
    if int(checked) < 32 * 8192 or worst > LIMIT or int(bad) != 0:
        print(f"ERROR reciprocal: worst {worst:.3e} at x = {worst_x}, zero flag errors {bad}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
