#!/usr/bin/env python3
# ============================================================================
# run_top.py : one top-level test, simulation, model and comparison
# ============================================================================
"""Runs one top-level test of bol_demod.

The testbench is compiled and run in the simulator with the settings of the
test, the float receiver runs on the ADC samples it dumped, and the comparison
checks every target and invariant of the test. TEST PASSED is printed only
when all of them hold.
"""
import argparse
import json
import os
import re
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import bol_rx  # noqa: E402
import bol_tables  # noqa: E402

TB_LIST = "dv/tb/bol_tb.f"
CORE_RATE = 400.0e6
STYPE_NAME = {1: "p2", 2: "data", 3: "fc"}

# Front-end errors of the testbench tuner and ADC, also given to the model.
FRONTEND = {"dc": 0.01, "iq_gain_db": 0.1, "iq_phase_deg": 0.5}

# ---------------------------------------------------------------------------
# Test list
# ---------------------------------------------------------------------------
# args: plusargs of the testbench; mer_min: lowest MER per symbol type on the
# output ports; mer_model: largest shortfall against the float receiver;
# frames: whole data frames to check after lock.
TESTS = {
    "t2_awgn": {
        "args": ["+snr=25"],
        "frames": 2,
    },
    "t2_acq": {
        "args": ["+snr=25", "+stop_after_l1=1", "+fw_l1_ready=0"],
        "frames": 0,
        "acq_only": True,
    },
    "t2_l1_early": {
        "args": ["+snr=25", "+fw_l1_ready=0"],
        "frames": 2,
    },
    "t2_mer_noiseless": {
        "args": ["+snr=200"],
        "frames": 2,
        "mer_min": {"data": 40.0},
        "centre_span": 7,
    },
    "t2_mer_echo": {
        "args": ["+snr=25", "+echo_delay=32", "+echo_db=0", "+echo_phase=62", "+l1_votes=3"],
        "frames": 2,
        "mer_model": {"p2": 0.2, "data": 0.2},
    },
    "t2_pp_change": {
        "args": ["+snr=30", "+change_frame=5", "+b_dy=4", "+b_qam=3"],
        "frames": 4,
        "need_change": True,
    },
    "t2_fc_change": {
        "args": ["+snr=30", "+change_frame=5", "+b_fc=1"],
        "frames": 4,
        "need_change": True,
    },
    "t2_backpressure": {
        "args": ["+snr=30", "+ready_pct=60", "+stall_every=20000", "+stall_len=3000"],
        "frames": 2,
    },
    "t2_reset_core": {
        "args": ["+snr=30", "+reset_mode=1"],
        "frames": 2,
    },
    "t2_reset_adc": {
        "args": ["+snr=30", "+reset_mode=2"],
        "frames": 2,
    },
    "t2_random_init": {
        "args": ["+snr=30"],
        "frames": 2,
        "random_init": True,
    },
}


def parse_fft(text):
    text = str(text).upper()
    if text.endswith("K"):
        return int(text[:-1]).bit_length() + 9
    value = int(text)
    return value.bit_length() - 1 if value > 16 else value


def base_name(name):
    return re.sub(r"_(1|2|4|8|16|32)k(_verilator)?$", "", name)


def frame_samples(log2n, guard_div=8, ldata=16):
    n = 1 << log2n
    np2 = {10: 8, 11: 8, 12: 4, 13: 2, 14: 1, 15: 1}[log2n]
    return 2048 + (np2 + ldata) * (n + n // guard_div)


# ---------------------------------------------------------------------------
# Simulation
# ---------------------------------------------------------------------------
def simulate(build, log2n, seed, spec, verilator):
    tables = os.path.join(build, "tables")
    subprocess.run([sys.executable, "dv/model/bol_tb_prep.py", "--out", tables], cwd=ROOT,
                   check=True)
    ldata = 16 if log2n <= 12 else 4
    frames_total = 4 if spec.get("acq_only") else 5 + spec["frames"] + 3
    cycles = int(frames_total * frame_samples(log2n, 8, ldata) * CORE_RATE / bol_rx.ELEM_RATE)
    plus = [f"+tables={tables}", f"+out={build}", f"+test={spec['name']}", f"+seed={seed}",
            f"+fft={log2n}", f"+ldata={ldata}", f"+frames={spec['frames']}",
            f"+max_cycles={cycles}", f"+dc={FRONTEND['dc']}",
            f"+iq_gain_db={FRONTEND['iq_gain_db']}", f"+iq_phase_deg={FRONTEND['iq_phase_deg']}"]
    if not any(arg.startswith("+fw_l1_ready=") for arg in spec["args"]):
        plus.append("+fw_l1_ready=1")
    plus += spec["args"]
    cmd = ["tools/sim", "--top", "bol_tb", "--build", build]
    if verilator:
        cmd.insert(1, "--verilator")
        plus.append("+verilator+error+limit+100000")
    if spec.get("random_init"):
        cmd[1:1] = ["--random-init", str(seed)]
    cmd += ["-f", "rtl/bol_demod_sim.f", "-f", TB_LIST] + plus
    env = dict(os.environ, SEED=str(seed))
    start = time.time()
    with open(os.path.join(build, "sim.log"), "w") as log:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, env=env)
    elapsed = time.time() - start
    with open(os.path.join(build, "sim.log")) as log:
        text = log.read()
    return proc.returncode, text, elapsed


# ---------------------------------------------------------------------------
# Output cells
# ---------------------------------------------------------------------------
def load_cells(path):
    symbols = {}
    if not os.path.exists(path):
        return symbols
    with open(path) as handle:
        lines = handle.read().split("\n")
    i = 0
    while i < len(lines):
        if lines[i].startswith("S "):
            v = [int(x) for x in lines[i].split()[1:]]
            count = v[5]
            rows = [lines[i + 1 + c].split() for c in range(count)]
            cells = [complex(float(r[0]), float(r[1])) for r in rows]
            symbols[(v[1], v[2])] = (v[3], cells)
            i += 1 + count
        else:
            i += 1
    return symbols


def mer_of(pairs):
    sig = sum(s for s, _ in pairs)
    err = sum(e for _, e in pairs)
    return 99.0 if err <= 0 else 10.0 * np.log10(sig / err)


# ---------------------------------------------------------------------------
# Comparison
# ---------------------------------------------------------------------------
def compare(name, build, spec, log2n, sim_text, model):
    failures = []
    figures = []

    def figure(text):
        figures.append(f"FIGURE {name} {text}")

    def fail(text):
        failures.append(text)

    # testbench verdict and its own figures
    for line in sim_text.splitlines():
        if line.startswith("FIGURE"):
            figures.append(line)
    if "TB CHECKS PASSED" not in sim_text:
        fail("testbench checks failed or did not finish (see sim.log)")
    errors = [ln for ln in sim_text.splitlines() if ln.startswith(("ERROR", "FATAL"))]
    if errors:
        fail(f"{len(errors)} error lines in the simulation log, first: {errors[0][:160]}")

    # the model against the transmitted truth
    tx_frames, tx_symbols = bol_rx.load_tx(os.path.join(build, "tx_ch0.txt"))
    truth = tx_frames[min(tx_frames)] if tx_frames else None
    if "error" in model or truth is None:
        fail(f"model: {model.get('error', 'no transmitted frames')}")
        return failures, figures
    s2 = bol_tables.s2_for_log2(truth["log2n"])
    for det in model["p1"]:
        match = [f for f, info in tx_frames.items() if abs(info["start"] - det["tx_start"]) < 64]
        err = (det["tx_start"] - tx_frames[match[0]]["start"]) if match else None
        figure(f"model P1 frame {match[0] if match else '-'} timing error {err} samples, "
               f"S1 {det['s1']} S2 {det['s2']} int {det['int']} frac {det['frac']:+.4f}")
        if not match or det["s1"] != 0 or (det["s2"] >> 1) != (s2 >> 1) or det["int"] != 0:
            fail(f"model P1 decode at {det['tx_start']:.0f} disagrees with the transmitter")
    if model.get("log2n") != truth["log2n"] or model.get("guard") != truth["guard"]:
        fail(f"model FFT 2^{model.get('log2n')} guard {model.get('guard')} against sent "
             f"2^{truth['log2n']} guard {truth['guard']}")
    figure(f"model FFT {1 << model.get('log2n', 0)} guard {model.get('guard')} "
           f"offset {model.get('offset_carriers', 0):+.4f} carriers")
    l1 = model.get("l1", {})
    for key in ("log2n", "guard", "dx", "dy", "p2dx", "np2", "ldata", "fc", "constel"):
        if l1.get(key) != truth[key]:
            fail(f"model L1 field {key} {l1.get(key)} against sent {truth[key]}")

    # DUT against the transmitted cells and the model on the same symbols
    dut = {}
    dut.update(load_cells(os.path.join(build, "cells_ch0.txt")))
    dut.update(load_cells(os.path.join(build, "l1_ch0.txt")))
    per_type_dut = {}
    per_type_model = {}
    per_type_dut_all = {}
    for key, (stype, cells) in dut.items():
        sent = tx_symbols.get(key)
        if sent is None or len(sent[1]) != len(cells):
            continue
        c = np.array(cells)
        s = float(np.sum(np.abs(sent[1]) ** 2))
        e = float(np.sum(np.abs(c - sent[1]) ** 2))
        per_type_dut_all.setdefault(stype, []).append((s, e))
        ref = model.get("per_symbol", {}).get(f"{key[0]}:{key[1]}")
        if ref is not None:
            per_type_dut.setdefault(stype, []).append((s, e))
            per_type_model.setdefault(stype, []).append((ref[1], ref[2]))
    for stype in sorted(set(per_type_dut_all) | set(per_type_model)):
        label = STYPE_NAME.get(stype, str(stype))
        dut_all = mer_of(per_type_dut_all.get(stype, []))
        figure(f"DUT MER {label} {dut_all:.2f} dB over {len(per_type_dut_all.get(stype, []))} "
               f"symbols")
        if stype in per_type_dut:
            dut_mer = mer_of(per_type_dut[stype])
            model_mer = mer_of(per_type_model[stype])
            figure(f"MER {label} DUT {dut_mer:.2f} dB, model {model_mer:.2f} dB, difference "
                   f"{dut_mer - model_mer:+.2f} dB over {len(per_type_dut[stype])} common symbols")
    # first delivered frame alone, before any later loss
    frames = sorted({key[0] for key in dut})
    if frames:
        first = frames[0]
        for stype in sorted({dut[k][0] for k in dut if k[0] == first}):
            pairs_dut = []
            pairs_model = []
            for key, (st, cells) in dut.items():
                sent = tx_symbols.get(key)
                if key[0] != first or st != stype or sent is None or len(sent[1]) != len(cells):
                    continue
                c = np.array(cells)
                pairs_dut.append((float(np.sum(np.abs(sent[1]) ** 2)),
                                  float(np.sum(np.abs(c - sent[1]) ** 2))))
                ref = model.get("per_symbol", {}).get(f"{key[0]}:{key[1]}")
                if ref is not None:
                    pairs_model.append((ref[1], ref[2]))
            label = STYPE_NAME.get(stype, str(stype))
            text = f"first frame {first} MER {label} DUT {mer_of(pairs_dut):.2f} dB"
            if pairs_model:
                text += f", model {mer_of(pairs_model):.2f} dB"
            figure(text + f" over {len(pairs_dut)} symbols")

    # centre carriers apart from the rest, where DC removal leaves its error
    if spec.get("centre_span") is not None and l1:
        frame = bol_rx.Frame(l1["log2n"], l1["guard"], l1["dx"], l1["dy"], l1["p2dx"], l1["np2"],
                             l1["ldata"], l1["fc"], l1.get("ext", False))
        centre = frame.ktot // 2
        span = spec["centre_span"]
        parts = {}
        for key, (stype, cells) in dut.items():
            sent = tx_symbols.get(key)
            if sent is None or len(sent[1]) != len(cells):
                continue
            carriers = np.nonzero(frame.classes(key[1]) == bol_rx.CLS_DATA)[0]
            if len(carriers) != len(cells):
                continue
            near = np.abs(carriers - centre) <= span
            power = np.abs(sent[1]) ** 2
            error = np.abs(np.array(cells) - sent[1]) ** 2
            for where, mask in (("centre", near), ("other", ~near)):
                parts.setdefault((stype, where), []).append(
                    (float(np.sum(power[mask])), float(np.sum(error[mask]))))
        for stype in sorted({k[0] for k in parts}):
            label = STYPE_NAME.get(stype, str(stype))
            figure(f"DUT MER {label} carriers {centre - span} to {centre + span} "
                   f"{mer_of(parts.get((stype, 'centre'), [])):.2f} dB, other carriers "
                   f"{mer_of(parts.get((stype, 'other'), [])):.2f} dB")

    for label, floor in spec.get("mer_min", {}).items():
        stype = {v: k for k, v in STYPE_NAME.items()}[label]
        got = mer_of(per_type_dut_all.get(stype, []))
        if not per_type_dut_all.get(stype):
            fail(f"no {label} symbols to measure MER on")
        elif got < floor:
            fail(f"{label} MER {got:.2f} dB below the {floor:.1f} dB target")
    for label, tol in spec.get("mer_model", {}).items():
        stype = {v: k for k, v in STYPE_NAME.items()}[label]
        if not per_type_dut.get(stype):
            fail(f"no {label} symbols common to the DUT and the model")
            continue
        diff = mer_of(per_type_dut[stype]) - mer_of(per_type_model[stype])
        if diff < -tol:
            fail(f"{label} MER {-diff:.2f} dB below the model, target within {tol:.1f} dB")
    if spec.get("need_change"):
        after = [k for k in dut if k[0] >= spec["change_frame"] and dut[k][0] == 2]
        if not after:
            fail("no data symbol of a frame after the configuration change was delivered")
    return failures, figures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True)
    parser.add_argument("--fft", default="1K")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--compare-only", action="store_true",
                        help="compare the results of the last simulation again")
    args = parser.parse_args()

    start = time.time()
    base = base_name(args.test)
    if base not in TESTS:
        print(f"unknown test {args.test}; known: {', '.join(sorted(TESTS))}")
        print("TEST FAILED")
        return 1
    spec = dict(TESTS[base], name=args.test)
    for arg in spec["args"]:
        if arg.startswith("+change_frame="):
            spec["change_frame"] = int(arg.split("=")[1])
    log2n = parse_fft(args.fft)
    build = os.path.join(ROOT, "build", "top", f"{args.test}_s{args.seed}")
    os.makedirs(build, exist_ok=True)

    if args.compare_only:
        with open(os.path.join(build, "sim.log")) as log:
            text = log.read()
        code = 0 if "TB CHECKS PASSED" in text else 1
        sim_time = 0.0
    else:
        code, text, sim_time = simulate(build, log2n, args.seed, spec, args.verilator)
    for line in text.splitlines():
        if line.startswith(("fw ", "event ", "TB ", "ERROR", "FATAL", "cell ", "l1 ")):
            print(line)

    model_start = time.time()
    adc = os.path.join(build, "adc_ch0.txt")
    if os.path.exists(adc) and os.path.getsize(adc) > 0:
        frontend = (FRONTEND["dc"], FRONTEND["iq_gain_db"], FRONTEND["iq_phase_deg"], 12)
        model = bol_rx.run(adc, os.path.join(build, "tx_ch0.txt"), advance_div=4,
                           frontend=frontend)
    else:
        model = {"error": "no ADC samples dumped", "p1": []}
    with open(os.path.join(build, "model.json"), "w") as handle:
        json.dump(model, handle, indent=1, default=float)
    model_time = time.time() - model_start

    failures, figures = compare(args.test, build, spec, log2n, text, model)
    if code != 0:
        failures.insert(0, f"simulator exit status {code}")
    for line in figures:
        print(line)
    print(f"FIGURE {args.test} wall time simulation {sim_time:.0f} s, model {model_time:.0f} s, "
          f"total {time.time() - start:.0f} s")
    for text_line in failures:
        print(f"FAIL {text_line}")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
