#!/usr/bin/env python3
# ============================================================================
# run_cell.py : builds the stimulus and runs tb_cell
# ============================================================================
import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", choices=["t2", "dvbt", "dvbt_part", "dvbt_lock", "dvbt_lock_edge",
                                           "disc"],
                        default="t2")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--cp-low", action="store_true",
                        help="lists with continual pilots at carriers 0, 1 and 2")
    parser.add_argument("--full-rate", action="store_true",
                        help="one beat a cycle, symbols back to back, no output stalls")
    args = parser.parse_args()
    name = f"{args.mode}_{'vl' if args.verilator else 'sim'}_{args.seed}"
    name += "_cplow" if args.cp_low else ""
    name += "_full" if args.full_rate else ""
    build = os.path.join(ROOT, "build/cell", name)
    data = os.path.join(build, "data")
    subprocess.run([sys.executable, os.path.join(ROOT, "dv/unit/cell/gen_cell.py"), "--mode",
                    args.mode, "--seed", str(args.seed), "--out", data]
                   + (["--cp-low"] if args.cp_low else []), check=True, cwd=ROOT)
    command = [os.path.join(ROOT, "tools/sim")] + (["--verilator"] if args.verilator else []) + [
        "--top", "tb_cell", "--build", build, "-f", "rtl/common/common.f", "-f",
        "rtl/macros/macros.f", "-f", "rtl/cell/cell.f", "dv/checkers/cell_chk.sv",
        "dv/unit/cell/tb_cell.sv", f"+dir={data}", f"+seed={args.seed}",
        f"+full_rate={int(args.full_rate)}"]
    proc = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    output = proc.stdout.decode(errors="replace")
    print(output)
    if proc.returncode != 0 or "TEST PASSED" not in output:
        print(f"simulation exit status {proc.returncode}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
