#!/usr/bin/env python3
# ============================================================================
# run_metric.py : guard-interval metric test against the NumPy model
# ============================================================================
import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gi_metric_model as model  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))

# name: dvbt, true (log2, gi), hypotheses, threshold, average, SNR dB, echo
# (delay, gain), expected (gi, log2) or None, S2 for T2, length in periods
# of the longest hypothesis, and for a P1 the symbol it follows and the delay
# of its detection in samples (None, not detected), the frame length in
# symbols when a P1 precedes every frame, the cycles between samples, and a
# sampling offset in ppm with the lag it must give. dec is the delay of the
# decode of every P1 in samples, p1_late the error of the decoded P1 start,
# and p2 the expected outcome of the decision on the P2 guard ("found" with
# the transmitted guard, or "refused"). fef is (frames, length, first): a FEF
# part of length samples, a burst and then noise, before the P1 of every
# frame whose number modulo frames is first. lead starts the search that many
# samples before the first FEF part, as the configuration load does at the
# top level, and bound is the last T2 frame in which the guard may be found.
# grid_tol is the largest distance in samples of the middle grid from a true
# symbol start, and link_tol the same from the symbol grid of the P1 that the
# middle grid is linked to.
CASES = {
    "dvbt_awgn": dict(dvbt=1, true=(10, 128), snr=15.0, echo=None, thr=2458, avg=2,
                      hyps=[(10, 256), (10, 128), (10, 64), (10, 32), (11, 512), (11, 256),
                            (11, 64)],
                      expect=(128, 10), s2=None, seed=1),
    "dvbt_2k_low_snr": dict(dvbt=1, true=(11, 64), snr=3.0, echo=None, thr=1638, avg=3,
                            hyps=[(10, 256), (10, 128), (11, 512), (11, 256), (11, 128),
                                  (11, 64)],
                            expect=(64, 11), s2=None, seed=2),
    "dvbt_echo_adapt": dict(dvbt=1, true=(10, 256), snr=25.0, echo=(200, 0.9), thr=3000, avg=1,
                            hyps=[(10, 256), (10, 128), (11, 256)],
                            expect=(256, 10), s2=None, seed=3, periods=24),
    "t2_echo_inside": dict(dvbt=0, true=(10, 128), snr=25.0, echo=(120, 1.0), thr=1638, avg=3,
                           hyps=[(10, 256), (10, 152), (10, 128), (10, 76), (10, 64), (10, 32),
                                 (10, 8)],
                           expect=(128, 10), s2=0b0110, seed=5, periods=30),
    "dvbt_echo_inside": dict(dvbt=1, true=(10, 128), snr=25.0, echo=(120, 1.0), thr=1638, avg=3,
                             hyps=[(10, 256), (10, 152), (10, 128), (10, 76), (10, 64),
                                   (10, 32), (11, 256)],
                             expect=(128, 10), s2=None, seed=6, periods=24),
    "t2_echo_inside_2k": dict(dvbt=0, true=(11, 256), snr=25.0, echo=(248, 1.0), thr=1638,
                              avg=3, hyps=[(11, 512), (11, 304), (11, 256), (11, 152),
                                           (11, 128), (11, 64), (11, 16)],
                              expect=(256, 11), s2=0b0000, seed=7, periods=24),
    "t2_echo_248_2k_seed1": dict(dvbt=0, true=(11, 256), snr=25.0, echo=(248, 1.0),
                                   thr=1638, avg=3, hyps=[(11, 512), (11, 304), (11, 256),
                                                          (11, 152), (11, 128), (11, 64),
                                                          (11, 16)],
                                   expect=(256, 11), s2=0b0000, seed=1, periods=24),
    "t2_echo_248_2k_seed4": dict(dvbt=0, true=(11, 256), snr=25.0, echo=(248, 1.0),
                                   thr=1638, avg=3, hyps=[(11, 512), (11, 304), (11, 256),
                                                          (11, 152), (11, 128), (11, 64),
                                                          (11, 16)],
                                   expect=(256, 11), s2=0b0000, seed=4, periods=24),
    "t2_echo_248_2k_seed5": dict(dvbt=0, true=(11, 256), snr=25.0, echo=(248, 1.0),
                                   thr=1638, avg=3, hyps=[(11, 512), (11, 304), (11, 256),
                                                          (11, 152), (11, 128), (11, 64),
                                                          (11, 16)],
                                   expect=(256, 11), s2=0b0000, seed=5, periods=24),
    "t2_echo_248_2k_seed6": dict(dvbt=0, true=(11, 256), snr=25.0, echo=(248, 1.0),
                                   thr=1638, avg=3, hyps=[(11, 512), (11, 304), (11, 256),
                                                          (11, 152), (11, 128), (11, 64),
                                                          (11, 16)],
                                   expect=(256, 11), s2=0b0000, seed=6, periods=24),
    "t2_echo_248_2k_seed8": dict(dvbt=0, true=(11, 256), snr=25.0, echo=(248, 1.0),
                                   thr=1638, avg=3, hyps=[(11, 512), (11, 304), (11, 256),
                                                          (11, 152), (11, 128), (11, 64),
                                                          (11, 16)],
                                   expect=(256, 11), s2=0b0000, seed=8, periods=24),
    "t2_p1_carry": dict(dvbt=0, true=(10, 128), snr=20.0, echo=None, thr=1638, avg=3,
                        hyps=[(10, 256), (10, 152), (10, 128), (10, 76), (10, 64), (10, 32),
                              (10, 8)],
                        expect=(128, 10), s2=0b0110, seed=9, periods=30, p1=(8, 4810),
                        carries=1),
    "t2_p1_undetected": dict(dvbt=0, true=(10, 128), snr=20.0, echo=None, thr=1638, avg=3,
                             hyps=[(10, 256), (10, 152), (10, 128), (10, 76), (10, 64),
                                   (10, 32), (10, 8)],
                             expect=(128, 10), s2=0b0110, seed=9, periods=30, p1=(8, None)),
    "t2_frames_16k": dict(dvbt=0, true=(14, 4096), snr=30.0, echo=None, thr=1638, avg=3,
                          hyps=[(14, 4096), (14, 2432), (14, 2048), (14, 1216), (14, 1024),
                                (14, 512), (14, 128)],
                          expect=(4096, 14), s2=0b1000, seed=11, periods=24, p1=(2, 4810),
                          frame=6, gap=26),
    "t2_frames_32k": dict(dvbt=0, true=(15, 4096), snr=30.0, echo=None, thr=1638, avg=3,
                          hyps=[(15, 4864), (15, 4096), (15, 2432), (15, 2048), (15, 1024),
                                (15, 256)],
                          expect=(4096, 15), s2=0b1010, seed=12, periods=20, p1=(2, 4810),
                          frame=6, gap=23),
    "t2_frames_16k_p60": dict(dvbt=0, true=(14, 4096), snr=30.0, echo=None, thr=1638, avg=3,
                              hyps=[(14, 4096), (14, 2432), (14, 2048), (14, 1216), (14, 1024),
                                    (14, 512), (14, 128)],
                              expect=(4096, 14), s2=0b1000, seed=11, periods=24, p1=(2, 4810),
                              frame=6, gap=26, ppm=60.0, lag=-1),
    "t2_frames_16k_m60": dict(dvbt=0, true=(14, 4096), snr=30.0, echo=None, thr=1638, avg=3,
                              hyps=[(14, 4096), (14, 2432), (14, 2048), (14, 1216), (14, 1024),
                                    (14, 512), (14, 128)],
                              expect=(4096, 14), s2=0b1000, seed=11, periods=24, p1=(2, 4810),
                              frame=6, gap=26, ppm=-60.0, lag=1),
    "t2_frames_32k_p60": dict(dvbt=0, true=(15, 4096), snr=30.0, echo=None, thr=1638, avg=3,
                              hyps=[(15, 4864), (15, 4096), (15, 2432), (15, 2048), (15, 1024),
                                    (15, 256)],
                              expect=(4096, 15), s2=0b1010, seed=12, periods=20, p1=(2, 4810),
                              frame=6, gap=23, ppm=60.0, lag=-2),
    "t2_frames_32k_m60": dict(dvbt=0, true=(15, 4096), snr=30.0, echo=None, thr=1638, avg=3,
                              hyps=[(15, 4864), (15, 4096), (15, 2432), (15, 2048), (15, 1024),
                                    (15, 256)],
                              expect=(4096, 15), s2=0b1010, seed=12, periods=20, p1=(2, 4810),
                              frame=6, gap=23, ppm=-60.0, lag=2),
    "t2_frames_32k_p50": dict(dvbt=0, true=(15, 4096), snr=30.0, echo=None, thr=1638, avg=3,
                              hyps=[(15, 4864), (15, 4096), (15, 2432), (15, 2048), (15, 1024),
                                    (15, 256)],
                              expect=(4096, 15), s2=0b1010, seed=13, periods=20, p1=(2, 4810),
                              frame=6, gap=23, ppm=50.0, lag=-2),
    "t2_fef_carry_1k": dict(dvbt=0, true=(10, 64), snr=40.0, echo=None, thr=0x800, avg=4,
                            hyps=[(10, 64)], expect=(64, 10), s2=0b0110, seed=41, periods=140,
                            p1=(1, 4810), frame=7, fef=(2, 7812, 1), p1_level=True,
                            grid_tol=1),
    "t2_fef_lead_1k": dict(dvbt=0, true=(10, 64), snr=40.0, echo=None, thr=0x800, avg=4,
                           hyps=[(10, 64)], expect=(64, 10), s2=0b0110, seed=4, periods=140,
                           p1=(1, 4810), frame=7, fef=(2, 7812, 1), p1_level=True, lead=3269,
                           bound=2),
    "t2_link_8k": dict(dvbt=0, true=(13, 2048), snr=30.0, echo=None, thr=1638, avg=3,
                       hyps=[(13, 2048)], expect=(2048, 13), s2=0b0010, seed=19, periods=16, gap=20,
                       p1=(7, 4810), frame=8, grid_tol=1, link_tol=256),
    "t2_confirm": dict(dvbt=0, true=(10, 256), snr=12.0, echo=None, thr=2458, avg=2,
                       hyps=[(11, 512), (11, 256), (10, 256), (10, 128), (10, 64), (11, 64)],
                       expect=(256, 10), s2=0b0110, seed=4),
}

GUARDS_16K = [4096, 2432, 2048, 1216, 1024, 512, 128]
GUARDS_32K = [4864, 4096, 2432, 2048, 1024, 256]


def p2_case(log2n, gi, seed, **extra):
    guards = GUARDS_16K if log2n == 14 else GUARDS_32K
    case = dict(dvbt=0, true=(log2n, gi), snr=25.0, echo=None, thr=1638, avg=3,
                hyps=[(log2n, g) for g in guards], expect=(gi, log2n),
                s2=0b1000 if log2n == 14 else 0b1010, seed=seed, periods=5, p1=(2, 4810),
                dec=6656, frame=2, gap=26 if log2n == 14 else 23, p2="found", p1_level=True)
    case.update(extra)
    return case


for _gi in GUARDS_16K:
    CASES[f"t2_p2_16k_g{_gi}"] = p2_case(14, _gi, 100 + _gi % 97)
for _gi in GUARDS_32K:
    CASES[f"t2_p2_32k_g{_gi}"] = p2_case(15, _gi, 200 + _gi % 89)
CASES["t2_p2_16k_g2048_p60"] = p2_case(14, 2048, 31, ppm=60.0, lag=-1)
CASES["t2_p2_16k_g2048_m60"] = p2_case(14, 2048, 32, ppm=-60.0, lag=1)
CASES["t2_p2_32k_g4096_p60"] = p2_case(15, 4096, 33, ppm=60.0, lag=-2)
CASES["t2_p2_32k_g4096_m60"] = p2_case(15, 4096, 34, ppm=-60.0, lag=2)
# a 0 dB echo inside the guard, the P1 timing between the two paths
CASES["t2_p2_32k_g4096_echo256"] = p2_case(15, 4096, 38, echo=(256, 1.0), p1_late=128)
CASES["t2_p2_16k_g2048_echo128"] = p2_case(14, 2048, 39, echo=(128, 1.0), p1_late=64)
CASES["t2_p2_32k_g4096_echo1024"] = p2_case(15, 4096, 35, echo=(1024, 1.0), p1_late=512,
                                            p2="refused", expect=None)
CASES["t2_p2_16k_g2048_echo512"] = p2_case(14, 2048, 36, echo=(512, 1.0), p1_late=256,
                                           p2="refused", expect=None)
CASES["t2_p2_32k_g4096_echo3000"] = p2_case(15, 4096, 37, echo=(3000, 1.0), p1_late=1500,
                                            p2="refused", expect=None)


# fine offset of the guard found against the true copy position, samples
FINE_TOL = 0.2


def resample(x, ppm, taps=32):
    """Samples the signal at k (1 + ppm 1e-6) with a Kaiser-windowed sinc, as
    a receiver clock slower than the transmitter's by ppm would."""
    ratio = 1.0 + ppm * 1e-6
    count = int((len(x) - 2 * taps) / ratio)
    out = np.empty(count, complex)
    offsets = np.arange(-taps + 1, taps + 1)
    window = np.kaiser(2 * taps, 8.0)
    chunk = 65536
    for first in range(0, count, chunk):
        t = taps + np.arange(first, min(first + chunk, count)) * ratio
        base = np.floor(t).astype(np.int64)
        frac = t - base
        kernel = np.sinc(frac[:, None] - offsets[None, :]) * window[None, :]
        out[first:first + len(t)] = np.sum(x[base[:, None] + offsets[None, :]] * kernel, axis=1)
    return out, ratio


def make_signal(case, total, kinds=None):
    rng = np.random.default_rng(case["seed"])
    log2n, gi = case["true"]
    n = 1 << log2n
    frame = case.get("frame")
    pieces = []
    count = 0
    symbols = 0
    p1_at = []
    while count < total + n:
        # a burst of 2,048 samples stands in for P1, before every frame
        if "p1" in case and symbols >= case["p1"][0] and (
                (frame and (symbols - case["p1"][0]) % frame == 0) or symbols == case["p1"][0]) \
                and (not p1_at or p1_at[-1][1] != symbols):
            frames = (symbols - case["p1"][0]) // frame if frame else 0
            if "fef" in case and frames and frames % case["fef"][0] == case["fef"][2]:
                # FEF part, its own P1 and noise at the level of the symbols
                p1_at.append((count, -1))
                fef_len = case["fef"][1]
                fill = rng.standard_normal((2, fef_len)) * np.sqrt(1.0 / n)
                burst = rng.choice([-1, 1], 2048) + 1j * rng.choice([-1, 1], 2048)
                fill[0, :2048] = burst.real * np.sqrt(1.0 / n)
                fill[1, :2048] = burst.imag * np.sqrt(1.0 / n)
                pieces.append(fill[0] + 1j * fill[1])
                count += fef_len
            p1_at.append((count, symbols))
            burst = rng.choice([-1, 1], 2048) + 1j * rng.choice([-1, 1], 2048)
            # the older cases keep a burst far above the symbols, which sets
            # their noise and scale from the burst
            level = np.sqrt(1.0 / n) if case.get("p1_level") else np.sqrt(0.5)
            pieces.append(burst * level)
            count += 2048
        carriers = np.zeros(n, complex)
        active = int(n * 0.85)
        idx = (np.arange(active) - active // 2) % n
        carriers[idx] = (rng.choice([-1, 1], active) + 1j * rng.choice([-1, 1], active))
        sym = np.fft.ifft(carriers) * np.sqrt(n / active)
        pieces.append(np.concatenate([sym[-gi:], sym]))
        count += n + gi
        symbols += 1
    x = np.concatenate(pieces)
    if case.get("ppm"):
        # the P1 starts move with the sampling clock
        x, ratio = resample(x, case["ppm"])
        p1_at = [(int(round((at - 32) / ratio)), sym) for at, sym in p1_at]
    offset = int(rng.integers(0, n + gi))
    offset = case.get("offset", offset)
    x = x[offset:offset + total]
    p1_index = [at - offset for at, _ in p1_at if 0 <= at - offset < total]
    if kinds is not None:
        kinds.extend("fef" if sym < 0 else "t2" for at, sym in p1_at if 0 <= at - offset < total)
    if case["echo"]:
        delay, gain = case["echo"]
        x = x + gain * np.concatenate([np.zeros(delay), x[:-delay]])
    power = np.mean(np.abs(x) ** 2)
    noise = np.sqrt(power / 10 ** (case["snr"] / 10) / 2)
    x = x + noise * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    scale = 350.0 / np.sqrt(np.mean(np.abs(x) ** 2))
    xi = np.clip(np.round(x.real * scale), -2048, 2047).astype(np.int64)
    xq = np.clip(np.round(x.imag * scale), -2048, 2047).astype(np.int64)
    return xi + 1j * xq, p1_index


def detections(case, p1_index, en_at, total, sidx0):
    """P1 detections as (sample at which it arrives, P1 start). The detection
    is placed clear of every period end, where the order of detection and
    evaluation would differ between design and model."""
    dets = []
    for start in p1_index:
        if case["p1"][1] is None:
            break
        det_at = start + case["p1"][1]
        while any((det_at + d - en_at) % ((1 << l) + g) == (1 << l) + g - 1
                  for l, g in case["hyps"] for d in range(-4, 3)):
            det_at += 1
        if det_at < total:
            dets.append((det_at, (sidx0 + start) & model.MASK32))
    return dets


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--fef", type=int, help="FEF part length in samples, for a sweep")
    args = parser.parse_args()
    case = dict(CASES[args.case])
    suffix = "_v" if args.verilator else ""
    if args.fef is not None:
        if "fef" not in case:
            parser.error(f"case {args.case} has no FEF part")
        case["fef"] = (case["fef"][0], args.fef, case["fef"][2])
        suffix += f"_fef{args.fef}"
    build = os.path.join(ROOT, "build", "gi", "metric_" + args.case + suffix)
    os.makedirs(build, exist_ok=True)

    longest = max((1 << l) + g for l, g in case["hyps"])
    en_at = longest + 16
    total = en_at + case.get("periods", 16) * longest
    if total > 1 << 20:
        print(f"ERROR stimulus of {total} samples exceeds the testbench's 1,048,576")
        print("TEST FAILED with 1 errors")
        return 1
    kinds = []
    samples, p1_index = make_signal(case, total, kinds)
    sidx0 = 0xFFFF0000
    if "lead" in case:
        fef_starts = [at for at, kind in zip(p1_index, kinds)
                      if kind == "fef" and at >= en_at + case["lead"]]
        en_at = fef_starts[0] - case["lead"]

    dets = detections(case, p1_index, en_at, total, sidx0)
    decs = []
    for start in p1_index if "dec" in case else []:
        dec_at = start + case["dec"]
        if dec_at < total:
            decs.append((dec_at, (sidx0 + start + case.get("p1_late", 0)) & model.MASK32))
    stim = os.path.join(build, "stim.hex")
    with open(stim, "w") as handle:
        for value in samples:
            word = ((int(value.imag) & 0xFFF) << 12) | (int(value.real) & 0xFFF)
            handle.write(f"{word:06x}\n")

    t2_log2 = {0b011: 10, 0b000: 11, 0b001: 13, 0b100: 14, 0b101: 15}.get((case["s2"] or 0) >> 1, 0)
    model_corr = []
    model_p2 = []
    model_grid = []
    evals, found = model.run(samples, sidx0, en_at, case["hyps"], len(case["hyps"]), case["thr"],
                             case["avg"], case["dvbt"], t2_log2, dets, corr=model_corr,
                             decs=decs, p2=model_p2, grid=model_grid)

    plus = [f"+stim={stim}", f"+n={total}", f"+en_at={en_at}", f"+sidx0={sidx0}",
            f"+gin={len(case['hyps'])}", f"+thr={case['thr']}", f"+avg={case['avg']}",
            f"+dvbt={case['dvbt']}"]
    for h, (log2n, gi) in enumerate(case["hyps"]):
        plus.append(f"+hyp{h}={(log2n << 13) | gi}")
    if case["s2"] is not None:
        plus.append(f"+s2={case['s2']}")
    if len(dets) == 1:
        plus += [f"+det_at={dets[0][0]}", f"+det_start={dets[0][1]}"]
    elif dets:
        det_list = os.path.join(build, "dets.txt")
        with open(det_list, "w") as handle:
            for det_at, det_start in dets:
                handle.write(f"{det_at} {det_start}\n")
        plus.append(f"+dets={det_list}")
    if decs:
        dec_list = os.path.join(build, "decs.txt")
        with open(dec_list, "w") as handle:
            for dec_at, dec_start in decs:
                handle.write(f"{dec_at} {dec_start}\n")
        plus.append(f"+decs={dec_list}")
    if "gap" in case:
        plus.append(f"+gap={case['gap']}")
    # the ring of the testbench holds twice the largest transform
    defines = []
    log2_max = max(l for l, _ in case["hyps"])
    if log2_max > 13:
        defines = [f"-DTB_GI_MAX_FFT_LOG2={log2_max}",
                   f"-DTB_GI_WATCHDOG={total * (case.get('gap', 47) + 2) + 1_000_000}"]
    cmd = [os.path.join(ROOT, "tools", "sim"), "--top", "tb_gi_metric", "--build", build,
           "-f", "rtl/common/common.f", "-f", "rtl/macros/macros.f", "-f", "rtl/gi/gi.f"] + \
        defines + ["dv/checkers/gi_chk.sv", "dv/unit/gi/tb_gi_metric.sv"] + plus
    if args.verilator:
        cmd.insert(1, "--verilator")
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(build, "sim.log"), "w") as handle:
        handle.write(log)
    errors = 0
    if result.returncode != 0 or "DONE" not in log:
        print(log[-3000:])
        print(f"ERROR simulation failed, exit {result.returncode}")
        errors += 1

    rtl_evals, rtl_found, start, rtl_corr, rtl_segs, rtl_p2 = [], None, None, [], [], None
    rtl_grid = None
    run_events = []
    for line in log.splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "CORR":
            rtl_corr.append(tuple(int(v) for v in fields[1:6]))
        elif fields[0] == "EVAL":
            rtl_evals.append(tuple(int(v) for v in fields[1:7]))
        elif fields[0] == "SEG":
            rtl_segs.append(tuple(int(v) for v in fields[1:4]))
        elif fields[0] == "P2FOUND":
            rtl_p2 = int(fields[1])
        elif fields[0] == "FOUND":
            rtl_found = tuple(int(v) for v in fields[1:7])
        elif fields[0] == "GRID":
            rtl_grid = tuple(int(v) for v in fields[1:4])
        elif fields[0] == "RUNEV":
            run_events.append([int(v) for v in fields[1:9]])
        elif fields[0] == "RUNAFTER" and run_events:
            run_events[-1] += [int(v) for v in fields[2:5]]
        elif fields[0] == "START":
            start = int(fields[1])
    if start != ((sidx0 + en_at) & model.MASK32):
        print(f"ERROR first processed sample {start}, expected {(sidx0 + en_at) & model.MASK32}")
        errors += 1

    # Beats are matched by hypothesis and sample index. The beats to
    # tracking stop with the search, so the model, which runs to the end of
    # the stimulus, can hold more.
    rtl_beats = {(c[0], c[1]): c[2:] for c in rtl_corr}
    model_beats = {(int(c[0]), int(c[1])): tuple(int(v) for v in c[2:]) for c in model_corr}
    shared = sorted(set(rtl_beats) & set(model_beats))
    corr_bad = [k for k in shared if rtl_beats[k] != model_beats[k]]
    corr_extra = sorted(set(rtl_beats) - set(model_beats))
    print(f"FIGURE gi {args.case} guard correlation to tracking: {len(shared)} sampled beats compared, "
          f"{len(corr_bad)} differ, {len(corr_extra)} without a model beat")
    if not shared or corr_bad or corr_extra:
        key = corr_bad[0] if corr_bad else (corr_extra[0] if corr_extra else None)
        print(f"ERROR guard correlation beat {key}: design {rtl_beats.get(key)} model {model_beats.get(key)}")
        errors += 1

    # run rules of the specification: a taken carry that is a hit counts at
    # its own position and clears the misses, and an ignored peak leaves the
    # hits and misses as they were
    carries = passes = passes_after_miss = 0
    sidx_of = {}
    for e in rtl_evals:
        sidx_of.setdefault(e[0], []).append(e[2])
    seen = {}
    for ev in run_events:
        if len(ev) != 11:
            continue
        h, jump, hit, passed, shrink, hits, miss, pred, hits_a, miss_a, pred_a = ev
        index = seen.get(h, 0)
        seen[h] = index + 1
        peak = sidx_of.get(h, [None] * (index + 1))[index] if index < len(sidx_of.get(h, [])) else None
        log2n, gi = case["hyps"][h]
        if jump and hit and not shrink:
            carries += 1
            if (hits_a != min(hits + 1, 12) or miss_a != 0 or peak is None
                    or pred_a != (peak + (1 << log2n) + gi) & model.MASK32):
                print(f"ERROR taken carry of hypothesis {h} at {peak}: hits {hits} to {hits_a}, "
                      f"misses {miss} to {miss_a}, next position {pred_a}")
                errors += 1
        if passed and not shrink:
            passes += 1
            passes_after_miss += int(miss > 0)
            if miss_a != miss or hits_a != hits:
                print(f"ERROR ignored peak of hypothesis {h} at {peak}: misses {miss} to {miss_a}, "
                      f"hits {hits} to {hits_a}")
                errors += 1
    print(f"FIGURE gi metric {args.case} run rules: {carries} taken carries counted as hits, "
          f"{passes} ignored peaks ({passes_after_miss} after a miss) leaving the misses")
    if case.get("carries") and carries < case["carries"]:
        print(f"ERROR {carries} taken carries, at least {case['carries']} expected")
        errors += 1

    model_evals = [tuple(int(v) for v in e) for e in evals]
    by_h_rtl = {}
    by_h_model = {}
    for e in rtl_evals:
        by_h_rtl.setdefault(e[0], []).append(e)
    for e in model_evals:
        by_h_model.setdefault(e[0], []).append(e)
    for h in sorted(set(by_h_rtl) | set(by_h_model)):
        a, b = by_h_rtl.get(h, []), by_h_model.get(h, [])
        common = min(len(a), len(b))
        if abs(len(a) - len(b)) > 1:
            print(f"ERROR hypothesis {h}: {len(a)} evaluations, model {len(b)}")
            errors += 1
        for i in range(common):
            if a[i] != b[i]:
                print(f"ERROR hypothesis {h} evaluation {i}: design {a[i]} model {b[i]}")
                errors += 1
                break
    # decision on the P2 guard, segment by segment
    decision = model_p2[0]
    if rtl_segs != decision.segments:
        print(f"ERROR P2 segments: design {rtl_segs} model {decision.segments}")
        errors += 1
    model_p2_h = None if decision.found is None else decision.found[3]
    if rtl_p2 != model_p2_h:
        print(f"ERROR P2 decision: design {rtl_p2} model {model_p2_h}")
        errors += 1
    if decision.segments:
        names = " ".join(("tail" if t else str(case["hyps"][h][1])) + f":{q / 4096:.3f}"
                         for h, t, q in decision.segments)
        print(f"FIGURE gi metric {args.case} P2 segments {names}")
    if "p2" in case:
        outcome = "refused" if decision.found is None else "found"
        wrong = decision.found is not None and decision.found[:2] != case["true"][::-1]
        print(f"FIGURE gi metric {args.case} P2 decision {outcome}"
              + (f" guard {decision.found[0]}" if decision.found else "")
              + f", false decisions {int(wrong)}")
        if outcome != case["p2"] or wrong:
            print(f"ERROR P2 decision {outcome} {decision.found}, expected {case['p2']} "
                  f"of guard {case['true'][1]}")
            errors += 1
        if decision.found is not None and decs:
            # the sum ends at the guard of the first anchored P1
            anchors = [st for at, st in decs if model.s32(st + 2048 - ((sidx0 + en_at) & model.MASK32)) >= 0]
            symbol_start = (anchors[0] + 2048 + (1 << case["true"][0]) + case["true"][1]) & model.MASK32
            if decision.found[2] != symbol_start:
                print(f"ERROR P2 decision at {decision.found[2]}, expected {symbol_start}")
                errors += 1
            else:
                print(f"FIGURE gi metric {args.case} P2 decided from the P1 at stimulus sample "
                      f"{(anchors[0] - sidx0 - case.get('p1_late', 0)) & model.MASK32}, "
                      f"its P2 starting {model.s32(anchors[0] + 2048 - sidx0 - en_at)} samples after "
                      f"the search began")
    model_found = None if found is None else tuple(int(v) for v in found)
    if (rtl_found is None) != (model_found is None) or (rtl_found and rtl_found != model_found):
        print(f"ERROR found: design {rtl_found} model {model_found}")
        errors += 1
    model_grid = tuple(model_grid[0]) if model_grid else None
    if rtl_found and rtl_grid != model_grid:
        print(f"ERROR middle grid (offset, P1 detected, P1 start): design {rtl_grid} model {model_grid}")
        errors += 1
    elif rtl_grid:
        print(f"FIGURE gi metric {args.case} middle grid {rtl_grid[0]:+d} samples from the guard found")
    if rtl_found and rtl_grid and ("grid_tol" in case or "link_tol" in case):
        period = (1 << case["true"][0]) + case["true"][1]
        at = (rtl_found[2] + rtl_grid[0] - sidx0) & model.MASK32
        t2_starts = [st for st, kind in zip(p1_index, kinds) if kind == "t2" and st + 2048 <= at]
        checks = []
        if "grid_tol" in case:
            checks.append(("a true symbol start", t2_starts[-1] if t2_starts else None,
                           case["grid_tol"]))
        if "link_tol" in case:
            linked = (rtl_grid[2] - sidx0) & model.MASK32 if rtl_grid[1] else None
            checks.append(("the symbol grid of the linked P1", linked, case["link_tol"]))
        for what, p1_start, tol in checks:
            if p1_start is None:
                print(f"ERROR middle grid at stimulus sample {at}: no P1 for {what}")
                errors += 1
                continue
            dist = (at - p1_start - 2048) % period
            dist = dist - period if dist >= period // 2 else dist
            print(f"FIGURE gi metric {args.case} middle grid {dist:+d} samples from {what}")
            if abs(dist) > tol:
                print(f"ERROR middle grid {dist:+d} samples from {what}, at most {tol} allowed")
                errors += 1
    if "p2" in case and model_found is not None and model_found[:2] != case["true"][::-1]:
        print(f"ERROR false decision: guard {model_found[0]} found, {case['true'][1]} sent")
        errors += 1
    if case["expect"] is not None:
        if model_found is None or model_found[:2] != case["expect"]:
            print(f"ERROR model did not find the transmitted guard {case['expect']}: {model_found}")
            errors += 1
    if "lag" in case:
        # the copy lies -N e samples from the lag N
        true_off = -(1 << case["true"][0]) * case["ppm"] * 1e-6
        off = None if rtl_found is None else rtl_found[5] / 128.0
        lag = None if rtl_found is None else int(np.round(off))
        if off is not None:
            print(f"FIGURE gi metric {args.case} offset {off:+.3f} samples, sent {true_off:+.3f}, "
                  f"error {off - true_off:+.3f} samples ({(off - true_off) / (1 << case['true'][0]) * 1e6:+.2f} ppm)")
        if lag != case["lag"] or abs(off - true_off) > FINE_TOL:
            print(f"ERROR offset of the guard found {off}, expected lag {case['lag']} and "
                  f"{true_off:+.3f} within {FINE_TOL} samples for {case['ppm']:+.0f} ppm")
            errors += 1

    # quality against a floating-point metric at the same peaks
    worst = 0.0
    for h, q, pk_sidx, length, _, lag in model_evals:
        log2n, _ = case["hyps"][h]
        pk_index = (pk_sidx - sidx0) & model.MASK32
        qf = model.float_quality(samples, 1 << log2n, length, pk_index, lag)
        worst = max(worst, abs(q / 4096.0 - min(qf, 4095 / 4096.0)))
    print(f"FIGURE gi metric {args.case} evaluations {len(rtl_evals)} (model {len(model_evals)})")
    print(f"FIGURE gi metric {args.case} quality error against float {worst:.4f} "
          f"(magnitude approximation bound 0.03)")
    if "fef" in case:
        # the frame of the find, counted in T2 P1s from the start of the search
        t2_starts = [at for at, kind in zip(p1_index, kinds) if kind == "t2" and at >= en_at]
        for name, result in (("design", rtl_found), ("model", model_found)):
            if result is None:
                print(f"FIGURE gi metric {args.case} FEF {case['fef'][1]} {name} no guard found "
                      f"in {len(t2_starts)} T2 frames")
                continue
            at = (result[2] - sidx0) & model.MASK32
            frame = sum(1 for start in t2_starts if start <= at)
            print(f"FIGURE gi metric {args.case} FEF {case['fef'][1]} {name} guard found at "
                  f"stimulus sample {at}, {at - en_at} after the search began, in T2 frame "
                  f"{frame} of {len(t2_starts)}")
            if name == "design" and frame > case.get("bound", frame):
                print(f"ERROR guard found in T2 frame {frame}, bound {case['bound']}")
                errors += 1
        if "bound" in case and rtl_found is None:
            print(f"ERROR no guard found, bound T2 frame {case['bound']}")
            errors += 1
    if rtl_found:
        print(f"FIGURE gi metric {args.case} found guard {rtl_found[0]} log2 {rtl_found[1]} "
              f"hypothesis {rtl_found[3]} quality {rtl_found[4] / 4096:.3f} "
              f"offset {rtl_found[5] / 128.0:+.3f}")
    if errors:
        print(f"TEST FAILED with {errors} errors")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
