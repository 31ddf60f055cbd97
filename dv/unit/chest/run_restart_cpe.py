#!/usr/bin/env python3
# ============================================================================
# run_restart_cpe.py : restart while a symbol still waits for its CPE
# ============================================================================
"""Right after reset a P2 symbol is unloaded and its CPE pulse is held back,
so no CPE has been received when a restart follows. The restart gives the
waiting symbol the last CPE received, which is zero, and a frame of the new
generation follows. The P2 cells are generated without a common phase, so
the reference sees the CPE the unit must use.

The checks of run.py apply to every beat and CIR job, and the bound checker
chest_cpe_chk compares the CPE of every equalization pass with the CPE the
symbol received or, for a symbol released by a restart, with the last CPE
received before it.
"""
import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import chest_model as cm  # noqa: E402
import run as chest  # noqa: E402

class HeldScenario(chest.Scenario):
    """Symbols of the first unloads carry no common phase."""

    def __init__(self, name, cfg, seed, held):
        super().__init__(name, cfg, seed)
        self.held = held

    def symbol(self, stype, sym, gap=40, exp=None, push=True, cut=-1):
        if self.held > 0:
            self.held -= 1
            self.cpe = 0
            self.woff = 0
            if exp is None:
                exp = int(self.rng.integers(3, 5))
            symbol = cm.make_symbol(self.rng, self.cfg, self.channel, stype, self.frame % 256,
                                    sym, self.time, exp, 0, 0, self.gen)
            self.time += 1
            self.emit(chest.OP_UNLOAD, "%x" % symbol["tag"], exp, len(symbol["cells"]),
                      symbol["cpe"], gap, cut)
            for k, re, im in symbol["cells"]:
                self.lines.append("%d %d %d" % (k, re, im))
            if push:
                self.ref.unload(symbol)
            return symbol
        return super().symbol(stype, sym, gap, exp, push, cut)


def scenario(seed):
    cfg = cm.make_cfg(dx=6, dy=4, ldata=8, fc=1)
    sc = HeldScenario("restart_cpe", cfg, seed, held=1)
    sc.setup()
    sc.symbol(cm.STYPE_P2, 0)
    sc.emit(chest.OP_WAIT, 200)
    sc.restart()
    sc.frame += 1
    sc.frame_symbols(gap=40)
    sc.drain()
    return sc


def main():
    parser = argparse.ArgumentParser(description="bol_chest restart with a held CPE")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--verilator", action="store_true")
    args = parser.parse_args()

    name = "restart_cpe" + ("_vl" if args.verilator else "")
    sc = scenario(args.seed)
    out, result = chest.simulate(sc, "restart_cpe", args.seed, args.verilator,
                                 extra=("dv/unit/chest/tb_chest_cpe.sv",), plus=("+cpe_hold=1",))
    if out is None:
        return 1
    segments, cirs, info = chest.parse_output(out)
    failures, figures = chest.check(sc, segments, [])
    failures += chest.check_cir(sc, cirs, [])
    summary = [line for line in result.stdout.splitlines()
               if line.startswith("chest_cpe_chk:") and "passes" in line]
    if not summary:
        failures.append("no summary of the CPE checker")
    elif " 0 with a CPE taken at a restart" in summary[-1]:
        failures.append("no pass took its CPE at a restart")
    if any("chest_cpe_chk:" in line and "passes" not in line
           for line in result.stdout.splitlines()):
        failures.append("CPE checker errors")
    print("FIGURE chest %s %s, estimate against reference %.1f dB, worst %.1f LSB"
          % (name, summary[-1] if summary else "no checker summary", figures["rtl_vs_ref_db"],
             figures["max_err"]))
    for failure in failures[:20]:
        print("ERROR", failure)
    if failures or figures["symbols"] == 0:
        print("TEST FAILED: %d errors" % len(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
