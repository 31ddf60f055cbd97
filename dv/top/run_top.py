#!/usr/bin/env python3
# ============================================================================
# run_top.py : one top-level test, simulation, model and comparison
# ============================================================================
"""Runs one top-level test of bol_demod.

The testbench is compiled and run in the simulator with the settings of the
test, the float receiver runs on the ADC samples it dumped, and the comparison
checks every target and invariant of the test. TEST PASSED is printed only
when all of them hold.

The testbench is built once per build of the block (NCH, MAX_FFT_LOG2, ADC_W)
and simulator setting, in build/simcache/, keyed on those and on the content
of every source and include file, and the binary is reused by every test of
that build.
"""
import argparse
import glob
import hashlib
import json
import os
import re
import resource
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import bol_rx  # noqa: E402
import bol_tables  # noqa: E402

TB_LIST = "dv/tb/bol_tb.f"
DUT_LIST = "rtl/bol_demod_sim.f"
CACHE_DIR = os.path.join(ROOT, "build", "simcache")

# Simulator setting of the top-level tests: "compiled" builds a binary once
# per build and reuses it, "default" compiles at every run, "verilator" is
# the open simulator (coverage builds). TOP_SIM in the environment overrides
# it for a whole suite, such as "default" on a machine of two cores, where the
# default simulator's second thread uses the core the runner leaves free.
SIM_MODE = os.environ.get("TOP_SIM", "compiled")

# build parameters of the block and the testbench macros that carry them
BUILD_PARAMS = {"NCH": "TB_NCH", "MAX_FFT_LOG2": "TB_MAX_FFT_LOG2", "ADC_W": "TB_ADC_W"}

# Data symbols a frame at each FFT size (log2). Short frames reach lock and
# whole frames sooner; tests that need long frames give their own.
LDATA = {10: 16, 11: 8, 12: 4, 13: 4, 14: 4, 15: 4}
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


def base_name(name, table):
    if name in table:
        return name
    return re.sub(r"_(1|2|4|8|16|32)k(_[a-z0-9_]+)?$", "", name)


def frame_samples(log2n, guard_div=8, ldata=16):
    n = 1 << log2n
    np2 = {10: 8, 11: 8, 12: 4, 13: 2, 14: 1, 15: 1}[log2n]
    return 2048 + (np2 + ldata) * (n + n // guard_div)


# ---------------------------------------------------------------------------
# Builds and the testbench cache
# ---------------------------------------------------------------------------
def parse_build(text):
    """NCH=1,MAX_FFT_LOG2=13 as in the Makefile's BUILDS; default is empty."""
    params = {}
    if text and text != "default":
        for item in text.split(","):
            name, _, value = item.partition("=")
            if name not in BUILD_PARAMS or not value.isdigit():
                sys.exit(f"unknown build parameter {item}")
            params[name] = int(value)
    return params


def build_defines(params):
    return [f"-D{BUILD_PARAMS[name]}={value}" for name, value in sorted(params.items())]


def source_files(lists):
    """Every file the lists name, with every file of their include folders."""
    files = []
    incdirs = []

    def walk(path):
        with open(os.path.join(ROOT, path)) as handle:
            words = handle.read().split()
        i = 0
        while i < len(words):
            word = words[i]
            if word in ("-f", "-F"):
                walk(words[i + 1])
                i += 1
            elif word.startswith("+incdir+"):
                incdirs.extend(word[len("+incdir+"):].split("+"))
            elif not word.startswith(("-", "+", "//", "#")):
                files.append(word)
            i += 1

    for path in lists:
        files.append(path)
        walk(path)
    for folder in incdirs:
        files.extend(os.path.relpath(p, ROOT)
                     for p in glob.glob(os.path.join(ROOT, folder, "*")) if os.path.isfile(p))
    return sorted(set(files))


def build_key(mode, top, options):
    digest = hashlib.sha256()
    describe = subprocess.run(["tools/sim", "--describe"] + sim_flags(mode), cwd=ROOT,
                              check=True, stdout=subprocess.PIPE).stdout
    digest.update(describe)
    digest.update(" ".join([top] + options).encode())
    for path in source_files([DUT_LIST, TB_LIST]) + ["tools/sim"]:
        digest.update(path.encode() + b"\0")
        with open(os.path.join(ROOT, path), "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()[:16]


def sim_flags(mode):
    return {"compiled": ["--compiled"], "verilator": ["--verilator"], "default": []}[mode]


# ---------------------------------------------------------------------------
# Simulation
# ---------------------------------------------------------------------------
def simulate(build, log2n, seed, spec, mode, params):
    tables = os.path.join(build, "tables")
    subprocess.run([sys.executable, "dv/model/bol_tb_prep.py", "--out", tables], cwd=ROOT,
                   check=True)
    rate = spec.get("elem_rate", bol_rx.ELEM_RATE)
    if rate != bol_rx.ELEM_RATE:
        write_channel_filter(tables, rate)
    ldata = spec.get("ldata", {}).get(log2n, LDATA[log2n])
    frames_total = 4 if spec.get("acq_only") else 5 + spec["frames"] + 3
    longest = max([(log2n, ldata)] + [(c["fft"], c["ldata"]) for c in spec.get("channels", [])])
    cycles = int(frames_total * frame_samples(longest[0], 8, longest[1]) * CORE_RATE / rate)
    if spec.get("max_cycles"):
        cycles = min(cycles, spec["max_cycles"])
    plus = [f"+tables={tables}", f"+out={build}", f"+test={spec['name']}", f"+seed={seed}",
            f"+fft={log2n}", f"+ldata={ldata}", f"+frames={spec['frames']}",
            f"+max_cycles={cycles}", f"+dc={FRONTEND['dc']}",
            f"+iq_gain_db={FRONTEND['iq_gain_db']}", f"+iq_phase_deg={FRONTEND['iq_phase_deg']}"]
    if not any(arg.startswith("+fw_l1_ready=") for arg in spec["args"]):
        plus.append("+fw_l1_ready=1")
    if rate != bol_rx.ELEM_RATE:
        plus.append(f"+elem_rate={rate}")
    channels = spec.get("channels", [])
    if channels:
        plus.append(f"+channels={len(channels) + 1}")
    for index, chan in enumerate(channels, 1):
        plus += [f"+ch{index}_fft={chan['fft']}", f"+ch{index}_ldata={chan['ldata']}",
                 f"+ch{index}_seed={chan['seed']}", f"+ch{index}_cfo={chan.get('cfo', 0.0)}"]
    plus += spec["args"]

    # random initial state needs the default simulator's start-state option
    if spec.get("random_init") and mode == "compiled":
        mode = "default"
    defines = build_defines(params)
    cmd = ["tools/sim"] + sim_flags(mode) + ["--top", "bol_tb"]
    if mode == "default":
        cmd += ["--build", build]
    else:
        key = build_key(mode, "bol_tb", defines)
        cmd += ["--reuse", "--build", os.path.join(CACHE_DIR, f"{mode}_{key}")]
    if mode != "default":
        cmd.append("--keep-going")
    if spec.get("random_init"):
        cmd[1:1] = ["--random-init", str(seed)]
    cmd += defines + ["-f", DUT_LIST, "-f", TB_LIST] + plus
    env = dict(os.environ, SEED=str(seed))
    start = time.time()
    cpu_start = child_cpu()
    with open(os.path.join(build, "sim.log"), "w") as log:
        log.write("# " + " ".join(cmd) + "\n")
        log.flush()
        proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, env=env)
    elapsed = (time.time() - start, child_cpu() - cpu_start)
    with open(os.path.join(build, "sim.log")) as log:
        text = log.read()
    return proc.returncode, text, elapsed


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def write_channel_filter(tables, rate):
    """Channel filter of the resampler for another elementary rate."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    import bol_tb_prep  # noqa: E402
    edge = rate * 27841 / 32768 / 2 + 50.0e3
    taps = bol_tb_prep.channel_filter(pass_edge=edge, stop_edge=rate - edge)
    bol_tables.write_hex(os.path.join(tables, "chfilt.hex"), bol_tb_prep.chfilt_words(taps))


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
SCHED_LINE = re.compile(r"FIGURE \S+ ch(\d+) scheduler events: (\d+) overrun, (\d+) deadline "
                        r"\(counters\), (\d+) and (\d+) on the event nets")
FFT_STATUS_LINE = re.compile(r"FIGURE \S+ FFT status: (\d+) late jobs, (\d+) dropped jobs")


def check_log(spec, sim_text, channels):
    """Testbench verdict, and the scheduler events where the test asks."""
    failures = []
    figures = [line for line in sim_text.splitlines() if line.startswith("FIGURE")]
    if "TB CHECKS PASSED" not in sim_text:
        failures.append("testbench checks failed or did not finish (see sim.log)")
    errors = [ln for ln in sim_text.splitlines() if ln.startswith(("ERROR", "FATAL"))]
    if errors:
        failures.append(f"{len(errors)} error lines in the simulation log, first: "
                        f"{errors[0][:160]}")
    if spec.get("sched_check"):
        seen = {}
        for match in SCHED_LINE.finditer(sim_text):
            seen[int(match.group(1))] = [int(match.group(k)) for k in range(2, 6)]
        for ch in range(channels):
            if ch not in seen:
                failures.append(f"ch{ch}: no scheduler event figures in the log")
            elif any(seen[ch]):
                failures.append(f"ch{ch}: scheduler events, overrun {seen[ch][0]} and deadline "
                                f"{seen[ch][1]} counted, {seen[ch][2]} and {seen[ch][3]} on "
                                f"the event nets; none allowed")
        status = FFT_STATUS_LINE.search(sim_text)
        if not status:
            failures.append("no FFT status figure in the log")
        elif int(status.group(1)) or int(status.group(2)):
            failures.append(f"FFT status counts {status.group(1)} late and {status.group(2)} "
                            f"dropped jobs; none allowed")
    return failures, figures


def compare(name, build, spec, ch, model):
    failures = []
    figures = []
    label_ch = f"ch{ch} " if spec.get("channels") else ""

    def figure(text):
        figures.append(f"FIGURE {name} {label_ch}{text}")

    def fail(text):
        failures.append(label_ch + text)

    # the model against the transmitted truth
    tx_frames, tx_symbols = bol_rx.load_tx(os.path.join(build, f"tx_ch{ch}.txt"))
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
    dut.update(load_cells(os.path.join(build, f"cells_ch{ch}.txt")))
    dut.update(load_cells(os.path.join(build, f"l1_ch{ch}.txt")))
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


# ---------------------------------------------------------------------------
# Channels at once
# ---------------------------------------------------------------------------
# channels: channels 1 and up, each with its own size, data symbols a frame,
# seed and carrier offset; elem_rate: the elementary rate of every channel;
# sched_check: no ring overrun and no late FFT job may be counted.
FULL_RATE = 12.0e6

SCALE_TESTS = {
    "t2_chan2": {
        "args": ["+snr=25"],
        "frames": 2,
        "channels": [{"fft": 10, "ldata": 16, "seed": 11, "cfo": 0.3}],
        "sched_check": True,
    },
    "t2_chan4_mixed": {
        "args": ["+snr=30"],
        "frames": 1,
        "elem_rate": FULL_RATE,
        "channels": [{"fft": 10, "ldata": 16, "seed": 11 + c, "cfo": 0.1 * c} for c in (1, 2, 3)],
        "sched_check": True,
    },
    "t2_chan4_32k": {
        "args": ["+snr=30"],
        "frames": 1,
        "elem_rate": FULL_RATE,
        "channels": [{"fft": 15, "ldata": 4, "seed": 11 + c, "cfo": 0.1 * c} for c in (1, 2, 3)],
        "sched_check": True,
    },
}


def run_model(build, ch, rate, adc_w):
    adc = os.path.join(build, f"adc_ch{ch}.txt")
    if not os.path.exists(adc) or os.path.getsize(adc) == 0:
        return {"error": "no ADC samples dumped", "p1": []}
    default_rate = bol_rx.ELEM_RATE
    bol_rx.ELEM_RATE = rate
    bol_rx.DECIM = bol_rx.ADC_RATE / rate
    try:
        frontend = (FRONTEND["dc"], FRONTEND["iq_gain_db"], FRONTEND["iq_phase_deg"], adc_w)
        return bol_rx.run(adc, os.path.join(build, f"tx_ch{ch}.txt"), advance_div=4,
                          frontend=frontend)
    except (ValueError, IndexError, KeyError, ZeroDivisionError) as err:
        return {"error": f"the model stopped: {type(err).__name__}: {err}", "p1": []}
    finally:
        bol_rx.ELEM_RATE = default_rate
        bol_rx.DECIM = bol_rx.ADC_RATE / default_rate


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True)
    parser.add_argument("--fft", default="1K")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="default",
                        help="build of the block, as in the Makefile: NCH=1,MAX_FFT_LOG2=13")
    parser.add_argument("--sim", choices=["compiled", "default", "verilator"], default=SIM_MODE)
    parser.add_argument("--verilator", action="store_true", help="the same as --sim verilator")
    parser.add_argument("--ldata", type=int, help="data symbols a frame, in place of the size's")
    parser.add_argument("--max-cycles", type=int,
                        help="stop a long run early at the watchdog; the test then fails")
    parser.add_argument("--compare-only", action="store_true",
                        help="compare the results of the last simulation again")
    args = parser.parse_args()

    start = time.time()
    table = dict(TESTS, **SCALE_TESTS)
    base = base_name(args.test, table)
    if base not in table:
        print(f"unknown test {args.test}; known: {', '.join(sorted(table))}")
        print("TEST FAILED")
        return 1
    spec = dict(table[base], name=args.test)
    if args.max_cycles:
        spec["max_cycles"] = args.max_cycles
    if args.ldata:
        spec["ldata"] = {parse_fft(args.fft): args.ldata}
    for arg in spec["args"]:
        if arg.startswith("+change_frame="):
            spec["change_frame"] = int(arg.split("=")[1])
    log2n = parse_fft(args.fft)
    params = parse_build(args.build)
    mode = "verilator" if args.verilator else args.sim
    if mode not in ("compiled", "default", "verilator"):
        print(f"unknown simulator setting {mode}")
        print("TEST FAILED")
        return 1
    channels = 1 + len(spec.get("channels", []))
    nch = params.get("NCH", 2)
    if channels > nch:
        print(f"the test needs {channels} channels, the build has {nch}")
        print("TEST FAILED")
        return 1
    build = os.path.join(ROOT, "build", "top", f"{args.test}_s{args.seed}")
    os.makedirs(build, exist_ok=True)
    rate = spec.get("elem_rate", bol_rx.ELEM_RATE)
    print(f"TEST {args.test}: FFT {1 << log2n}, seed {args.seed}, build {args.build}, "
          f"simulator setting {mode}, {channels} active channels at {rate / 1e6:.4f} MS/s")

    if args.compare_only:
        with open(os.path.join(build, "sim.log")) as log:
            text = log.read()
        code = 0 if "TB CHECKS PASSED" in text else 1
        sim_time = (0.0, 0.0)
    else:
        code, text, sim_time = simulate(build, log2n, args.seed, spec, mode, params)
    for line in text.splitlines():
        if line.startswith(("fw ", "event ", "TB ", "ERROR", "FATAL", "cell ", "l1 ",
                            "tools/sim")):
            print(line)

    failures, figures = check_log(spec, text, channels)
    model_start = time.time()
    for ch in range(channels):
        model = run_model(build, ch, rate, params.get("ADC_W", 12))
        with open(os.path.join(build, f"model_ch{ch}.json"), "w") as handle:
            json.dump(model, handle, indent=1, default=float)
        more_failures, more_figures = compare(args.test, build, spec, ch, model)
        failures += more_failures
        figures += more_figures
    model_time = time.time() - model_start

    if code != 0:
        failures.insert(0, f"simulator exit status {code}")
    for line in figures:
        print(line)
    print(f"FIGURE {args.test} wall time simulation {sim_time[0]:.0f} s, model {model_time:.0f} s, "
          f"total {time.time() - start:.0f} s; simulation processor time {sim_time[1]:.0f} s")
    for text_line in failures:
        print(f"FAIL {text_line}")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
