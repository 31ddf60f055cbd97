#!/usr/bin/env python3
# ============================================================================
# run.py : bol_p1 unit tests, stimulus, simulation and scoring
# ============================================================================
"""Builds the NumPy stimulus of one test, runs tb_p1 in the simulator and
scores every frame against the values the stimulus was built from.

A frame counts as found when a detection lies within the timing tolerance of
its P1 (the first path, or anywhere up to the echo for an echo channel) and
its decode reports ok with the transmitted S1 and S2, the integer offset and
a fractional offset within 0.1 P1 spacings of the applied one.
"""
import argparse
import os
import re
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, HERE)
import p1_stim  # noqa: E402

sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import bol_rx  # noqa: E402

TIMING_TOL = 128
FRAC_TOL = 0.1
# frames generated at once, so a long stream is written in pieces
CHUNK_FRAMES = 200

# register settings of tb_p1, in their real values
CTL_P1THR = 1638 / 32768.0
CTL_P1FRAC = 128 / 256.0
CTL_P1LIM = 64 / 16.0
CTL_P1Q = 3277 / 32768.0


def cw_carriers():
    """A signalling carrier and an unused carrier next to the band centre."""
    carriers = p1_stim.bol_tables.p1_carrier_map()
    used = int(carriers[len(carriers) // 2])
    unused = next(c for c in range(used + 1, 853) if c not in set(carriers))
    return used, unused


def offsets_for(frames, rng):
    """Integers across -64..64 with the range edges first, fractions near +-0.5."""
    integers = np.round(np.linspace(-64, 64, frames)).astype(int)
    rng.shuffle(integers)
    integers[0], integers[1] = 64, -64
    signs = np.where(rng.random(frames) < 0.5, -1.0, 1.0)
    fractions = signs * (0.42 + 0.06 * rng.random(frames))
    return [(int(i), float(f)) for i, f in zip(integers, fractions)]


def make_stimulus(args, build_dir):
    rng = np.random.default_rng(args.seed + 1000)
    offsets = offsets_for(args.frames, rng)
    if args.offset is not None:
        integer = int(np.trunc(args.offset))
        offsets = [(integer, args.offset - integer)] * args.frames
    kwargs = {}
    if args.test == "cw":
        used, unused = cw_carriers()
        tone = {"dc": ("dc", 0), "used": ("used", used), "unused": ("unused", unused)}[args.cw]
        kwargs["cw"] = [tone] * args.frames
    if args.test == "sfn":
        kwargs["echo_delay"] = args.echo
        kwargs["echo_gain_db"] = 0.0
    if args.test == "noise":
        kwargs["with_p1"] = False
    if args.test == "dropout":
        kwargs["dropout"] = set(range(1, args.frames, 2))
    if args.snr is not None:
        kwargs["snr_db"] = args.snr
    # a stream longer than one piece is written piece by piece and not kept,
    # so only the float model's tests need the samples and they stay short
    info = []
    samples = None
    count = 0
    pieces = p1_stim.build_chunks(args.frames, args.seed, CHUNK_FRAMES, offsets=offsets, **kwargs)
    for piece, piece_info in pieces:
        p1_stim.write_samples(os.path.join(build_dir, "stim.txt"), piece, append=count > 0)
        samples = piece if count == 0 else None
        count += len(piece)
        info += piece_info
    p1_stim.write_frames(os.path.join(build_dir, "frames.txt"), info)
    p1_stim.write_tables(build_dir)
    with open(os.path.join(build_dir, "p1_starts.txt"), "w") as handle:
        handle.write(" ".join(str(entry["start"]) for entry in info) + "\n")
    if args.test == "early":
        write_restarts(args, info, rng, os.path.join(build_dir, "restarts.txt"))
    return info, samples, count


def write_restarts(args, info, rng, path):
    """A restart ahead of the P1 of every other frame, a random lead from
    --restart-lead samples before its start and never before the frame
    begins. The detection that follows a restart ends in the next frame, so
    the frames between have no restart."""
    low, high = args.restart_lead
    begin = p1_stim.WARMUP
    with open(path, "w") as handle:
        for frame, entry in enumerate(info):
            if frame % 2:
                lead = min(int(rng.integers(low, high + 1)), entry["start"] - begin)
                entry["restart"] = entry["start"] - lead
                handle.write(f"{entry['restart']}\n")
            begin = entry["end"]


def model_results(samples):
    """The float receiver's P1 detector and decoder on the same 12-bit stream,
    with the register settings of the testbench, as P1DET and P1DEC lines."""
    r = samples[:, 0] + 1j * samples[:, 1]
    detections = []
    decodes = []
    for det in bol_rx.p1_detect(r, threshold=CTL_P1THR, fraction=CTL_P1FRAC):
        detections.append(det["start"])
        if max(det["start"], det["lead"]) + 1566 > len(r):
            continue
        integer, s1, s2, ok = bol_rx.p1_decode(r, det["lead"], det["frac"], limit=CTL_P1LIM,
                                               margin=CTL_P1Q, with_ok=True)
        frac = int(np.floor(det["frac"] * 32768.0))
        decodes.append([int(ok), s1, s2, int(s1 == 2), integer, frac, det["start"]])
    return detections, decodes


def run_sim(args, build_dir):
    cmd = [os.path.join(ROOT, "tools", "sim"), "--top", "tb_p1", "--build", build_dir,
           "-f", "rtl/common/common.f", "-f", "rtl/macros/macros.f", "-f", "rtl/p1/p1.f",
           "dv/checkers/p1_chk.sv", "dv/unit/p1/tb_p1.sv",
           f"+stim={build_dir}/stim.txt", f"+frames={build_dir}/frames.txt",
           f"+tables={build_dir}", f"+nframes={args.frames}", f"+seed={args.seed}"]
    if args.verilator:
        cmd.insert(1, "--verilator")
    if args.random_init:
        cmd[1:1] = ["--random-init", str(args.seed)]
    cmd += args.plus
    if args.test == "noise":
        # no P1 to decode, so the next frame follows at once
        cmd += ["+frame_wait=0"]
    if args.test == "early":
        cmd += [f"+restarts={build_dir}/restarts.txt"]
    if args.burst_frame is not None:
        # burst mode from the middle of the P1 to its end
        start = info_start(build_dir, args.burst_frame)
        cmd += [f"+burst_lo={start + 1024}", f"+burst_hi={start + 2048}"]
    env = dict(os.environ, RANDOM_INIT_MODULE="bol_p1")
    result = subprocess.run(cmd, cwd=ROOT, env=env, capture_output=True, text=True)
    with open(os.path.join(build_dir, "sim.log"), "w") as handle:
        handle.write(result.stdout)
        handle.write(result.stderr)
    return result


def info_start(build_dir, frame):
    """Start of the P1 of one frame, from the frame file of the stimulus."""
    with open(os.path.join(build_dir, "p1_starts.txt")) as handle:
        return int(handle.read().split()[frame])


def parse(output):
    detections = [int(m.group(1)) for m in re.finditer(r"^P1DET (\d+)", output, re.M)]
    decodes = []
    for m in re.finditer(r"^P1DEC (\S+) (\S+) (\S+) (\S+) (\S+) (\S+) (\S+)", output, re.M):
        decodes.append([int(v) for v in m.groups()])
    return detections, decodes


def score(info, detections, decodes, args, burst=True):
    excluded = set(args.skip)
    found = 0
    timing_err = []
    frac_err = []
    failures = []
    for frame, entry in enumerate(info):
        if frame in excluded:
            continue
        low = entry["start"] - TIMING_TOL
        high = entry["start"] + entry["echo"] + TIMING_TOL
        det = [d for d in detections if low <= d <= high]
        dec = [d for d in decodes if low <= d[6] <= high]
        reason = None
        if not det:
            reason = "not detected"
        elif not dec:
            reason = "no decode"
        else:
            ok, s1, s2, fef, integer, frac, _ = dec[0]
            frac_value = frac / 32768.0
            total = integer + frac_value
            timing_err.append(det[0] - entry["start"])
            frac_err.append(total - entry["offset"])
            if not ok:
                reason = "decode not ok"
            elif s1 != entry["s1"] or s2 != entry["s2"]:
                reason = f"S1/S2 {s1}/{s2} against {entry['s1']}/{entry['s2']}"
            elif fef != int(entry["s1"] == 2):
                reason = "FEF flag"
            elif abs(total - entry["offset"]) > FRAC_TOL:
                reason = f"offset {total:.3f} against {entry['offset']:.3f}"
        if reason is None:
            found += 1
        else:
            failures.append((frame, reason))
    # frames that must stay silent, or give a failed decode in burst mode
    silent_bad = 0
    if burst and args.burst_frame is not None:
        entry = info[args.burst_frame]
        if any(d[0] and entry["start"] - TIMING_TOL <= d[6] <= entry["start"] + TIMING_TOL
               for d in decodes):
            silent_bad += 1
            failures.append((args.burst_frame, "decoded ok in the AGC's burst mode"))
    for frame in args.silent:
        entry = info[frame]
        if any(entry["start"] - TIMING_TOL <= d[6] <= entry["start"] + TIMING_TOL for d in decodes):
            silent_bad += 1
            failures.append((frame, "decoded while it had to be discarded"))
    return found, len(info) - len(excluded), timing_err, frac_err, failures, silent_bad


def nearest_frame(info, sidx):
    return min(range(len(info)), key=lambda frame: abs(info[frame]["start"] - sidx))


def early_check(info, output, args, errors):
    """Every other P1 follows a restart by fewer samples than the ring takes
    to fill. A decode reported ok must carry the S1, S2 and offset of the P1
    nearest to it, while a P1 that is not decoded counts for nothing."""
    detections, decodes = parse(output)
    found, total, _, frac_err, _, _ = score(info, detections, decodes, args)
    wrong = []
    for ok, s1, s2, _, integer, frac, sidx in decodes:
        if not ok:
            continue
        frame = nearest_frame(info, sidx)
        entry = info[frame]
        total_offset = integer + frac / 32768.0
        if s1 != entry["s1"] or s2 != entry["s2"] or abs(total_offset - entry["offset"]) > FRAC_TOL:
            wrong.append(f"frame {frame}: decoded ok with S1/S2 {s1}/{s2} offset "
                         f"{total_offset:.4f} against {entry['s1']}/{entry['s2']} "
                         f"{entry['offset']:.4f}")
    leads = [entry["start"] - entry["restart"] for entry in info if "restart" in entry]
    for line in wrong:
        print(line)
    print(f"FIGURE p1 {args.name} wrong decodes ok {len(wrong)} of {len(decodes)} decodes, "
          f"P1 {min(leads)} to {max(leads)} samples after a restart, AWGN {args.snr:g} dB "
          f"(target 0)")
    print(f"FIGURE p1 {args.name} found {found} of {total} (no target)")
    for line in errors[:20]:
        print(line)
    if not wrong and not errors:
        print("TEST PASSED")
        return
    print("TEST FAILED")
    sys.exit(1)


def dropout_check(info, samples, output, args, errors):
    """The P1 of every other frame is silent. Those frames must give no
    detection, and the frames between are scored as usual."""
    detections, decodes = parse(output)
    silent = [frame for frame, entry in enumerate(info) if entry["dropout"]]
    args.skip = sorted(set(args.skip) | set(silent))
    found, total, _, _, failures, _ = score(info, detections, decodes, args)
    for frame, reason in failures:
        print(f"frame {frame}: {reason}")

    begins = [p1_stim.WARMUP] + [entry["end"] for entry in info[:-1]]

    def in_dropout(sidx):
        return any(begins[frame] <= sidx < info[frame]["end"] for frame in silent)

    false_det = [sidx for sidx in detections if in_dropout(sidx)]
    false_ok = [d for d in decodes if d[0] and in_dropout(d[6])]
    required = int(np.ceil(args.target * total))
    print(f"FIGURE p1 {args.name} detections {len(false_det)}, decodes ok {len(false_ok)} in "
          f"{len(silent)} frames with a silent P1, AWGN {args.snr:g} dB (target 0 detections)")
    print(f"FIGURE p1 {args.name} found {found} of {total} frames with a P1 "
          f"(target {required} of {total})")
    model_det, _ = model_results(samples)
    print(f"FIGURE p1 {args.name} float model detections "
          f"{len([sidx for sidx in model_det if in_dropout(sidx)])} in the frames with a silent "
          f"P1 (no target)")
    for line in errors[:20]:
        print(line)
    if not false_det and found >= required and not errors:
        print("TEST PASSED")
        return
    print("TEST FAILED")
    sys.exit(1)


def tie_check(info, output, args, errors):
    """With a zero bin limit every integer candidate sums to zero, and the
    first candidate (-65) must win the tie. No decode may be ok."""
    _, decodes = parse(output)
    good = 0
    for frame, entry in enumerate(info):
        dec = [d for d in decodes
               if entry["start"] - TIMING_TOL <= d[6] <= entry["start"] + TIMING_TOL]
        if not dec:
            print(f"frame {frame}: no decode")
        elif dec[0][4] != -65 or dec[0][0] != 0:
            print(f"frame {frame}: int {dec[0][4]} ok {dec[0][0]} against int -65 ok 0")
        else:
            good += 1
    print(f"FIGURE p1 {args.name} ties resolved to -65 in {good} of {len(info)} frames "
          f"(target {len(info)})")
    for line in errors[:20]:
        print(line)
    if good == len(info) and not errors:
        print("TEST PASSED")
        return
    print("TEST FAILED")
    sys.exit(1)


def noise_model(args):
    """False alarms of the float model's detector, with the unit's area rule,
    on independent streams of noise at the signal level. The same streams are
    also run with the area guard off for comparison."""
    length = 4_000_000
    detections = 0
    unguarded = 0
    examined = 0
    guard = bol_rx.P1_GUARD
    for stream in range(args.frames):
        rng = np.random.default_rng(args.seed * 1000 + stream)
        noise = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) * (
            p1_stim.RMS_TARGET / np.sqrt(2))
        r = np.clip(np.round(noise.real), -2048, 2047) + 1j * np.clip(np.round(noise.imag), -2048, 2047)
        detections += len(bol_rx.p1_detect(r, threshold=CTL_P1THR, fraction=CTL_P1FRAC))
        bol_rx.P1_GUARD = 0.0
        unguarded += len(bol_rx.p1_detect(r, threshold=CTL_P1THR, fraction=CTL_P1FRAC))
        bol_rx.P1_GUARD = guard
        examined += length - bol_rx.P1_FULL - bol_rx.P1_POST
    print(f"FIGURE p1 {args.name} float model detections {detections} in {examined} samples "
          f"of noise at the signal level (target 0), {unguarded} with the area guard off")
    if detections == 0:
        print("TEST PASSED")
        return
    print("TEST FAILED")
    sys.exit(1)


def sweep(args):
    """Runs the test on every seed of the sweep and applies the target to the
    frames of all seeds together."""
    found_all = 0
    model_all = 0
    total_all = 0
    problems = []
    for seed in args.seeds:
        args.seed = seed
        build_dir = os.path.join(ROOT, "build", "p1", args.name, f"seed{seed}")
        os.makedirs(build_dir, exist_ok=True)
        info, samples, _ = make_stimulus(args, build_dir)
        result = run_sim(args, build_dir)
        output = result.stdout + result.stderr
        if result.returncode != 0 or "TB DONE" not in output:
            print(output[-2000:])
            problems.append(f"seed {seed}: simulation failed, exit {result.returncode}")
            continue
        problems += [f"seed {seed}: {line}" for line in output.splitlines()
                     if "ERROR" in line or "Assertion" in line]
        found, total, _, _, failures, _ = score(info, *parse(output), args)
        model_found, _, _, _, _, _ = score(info, *model_results(samples), args)
        for frame, reason in failures:
            print(f"seed {seed} frame {frame}: {reason}")
        print(f"FIGURE p1 {args.name} seed {seed} found {found} of {total}, "
              f"float model {model_found} of {total}")
        found_all += found
        model_all += model_found
        total_all += total
    required = int(np.ceil(args.target * total_all))
    print(f"FIGURE p1 {args.name} found {found_all} of {total_all} over seeds "
          f"{' '.join(str(v) for v in args.seeds)}, 0 dB echo at {args.echo} samples, AWGN 0 dB "
          f"(target {required} of {total_all})")
    print(f"FIGURE p1 {args.name} float model found {model_all} of {total_all} "
          f"(RTL {found_all} of {total_all})")
    for line in problems[:20]:
        print(f"ERROR {line}")
    if found_all >= required and not problems:
        print("TEST PASSED")
        return
    print("TEST FAILED")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", choices=("awgn", "cw", "sfn", "ctl", "noise", "tie", "noise-model",
                                           "early", "dropout"),
                        required=True)
    parser.add_argument("--name", required=True)
    parser.add_argument("--frames", type=int, default=50)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--echo", type=int, default=0)
    parser.add_argument("--cw", choices=("dc", "used", "unused"), default="dc")
    parser.add_argument("--offset", type=float, default=None,
                        help="the same total offset in every frame, P1 spacings")
    parser.add_argument("--target", type=float, required=True,
                        help="required fraction of frames found")
    parser.add_argument("--skip", type=int, nargs="*", default=[],
                        help="frames left out of the count")
    parser.add_argument("--silent", type=int, nargs="*", default=[],
                        help="frames that must give no decode")
    parser.add_argument("--burst-frame", type=int, default=None,
                        help="frame whose P1 meets the AGC's burst mode, left out of the count")
    parser.add_argument("--snr", type=float, default=None, help="AWGN against the P1, dB")
    parser.add_argument("--restart-lead", type=int, nargs=2, default=(400, 550),
                        help="range of restart leads ahead of each P1, samples")
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--random-init", action="store_true")
    parser.add_argument("--plus", nargs="*", default=[], help="plusargs for the testbench")
    parser.add_argument("--seeds", type=int, nargs="*", default=[],
                        help="a sweep, --frames frames on each seed, target on the total")
    args = parser.parse_args()
    if args.burst_frame is not None:
        args.skip = sorted(set(args.skip) | {args.burst_frame})
    if args.test == "noise-model":
        noise_model(args)
        return
    if args.seeds:
        sweep(args)
        return

    build_dir = os.path.join(ROOT, "build", "p1", args.name)
    os.makedirs(build_dir, exist_ok=True)
    info, samples, sample_count = make_stimulus(args, build_dir)
    if samples is None and args.test not in ("noise", "ctl", "tie", "early"):
        sys.exit(f"ERROR {args.frames} frames need the float model, at most {CHUNK_FRAMES}")
    result = run_sim(args, build_dir)
    output = result.stdout + result.stderr
    if result.returncode != 0 or "TB DONE" not in output:
        print(output[-4000:])
        print(f"ERROR simulation failed, exit {result.returncode}")
        sys.exit(1)
    errors = [line for line in output.splitlines() if "ERROR" in line or "Assertion" in line]
    if args.test == "tie":
        tie_check(info, output, args, errors)
        return
    if args.test == "early":
        early_check(info, output, args, errors)
        return
    if args.test == "dropout":
        dropout_check(info, samples, output, args, errors)
        return
    if args.test == "noise":
        detections = len(re.findall(r"^P1DET ", output, re.M))
        accepted = len(re.findall(r"^P1DEC 1 ", output, re.M))
        print(f"FIGURE p1 {args.name} detections {detections}, decodes ok {accepted} in "
              f"{sample_count} samples of noise at the signal level (target 0 detections)")
        for line in errors[:20]:
            print(line)
        if detections == 0 and not errors:
            print("TEST PASSED")
            return
        print("TEST FAILED")
        sys.exit(1)
    detections, decodes = parse(output)
    found, total, timing_err, frac_err, failures, silent_bad = score(info, detections, decodes, args)
    for frame, reason in failures:
        print(f"frame {frame}: {reason}")
    required = int(np.ceil(args.target * total))
    awgn_label = "AWGN 0 dB" if args.offset is None else f"AWGN 0 dB, offset {args.offset}"
    label = {"awgn": awgn_label, "cw": f"CW on the {args.cw} position at signal power, AWGN 0 dB",
             "sfn": f"0 dB echo at {args.echo} samples, AWGN 0 dB",
             "ctl": "control and reset"}[args.test]
    print(f"FIGURE p1 {args.name} found {found} of {total}, {label} "
          f"(target {required} of {total})")
    if timing_err:
        print(f"FIGURE p1 {args.name} timing error rms {np.sqrt(np.mean(np.square(timing_err))):.1f} "
              f"samples, max {np.max(np.abs(timing_err))} (no target)")
        print(f"FIGURE p1 {args.name} total offset error rms {np.sqrt(np.mean(np.square(frac_err))):.4f} "
              f"P1 spacings (no target)")
    unloads = [int(v) for v in re.findall(r"^P1UNLOAD (\d+)", output, re.M)]
    dec_cycles = [int(v) for v in re.findall(r"^P1DEC(?: \S+){7} (\d+)", output, re.M)]
    latency = [d - max(u for u in unloads if u < d) for d in dec_cycles if any(u < d for u in unloads)]
    if latency:
        print(f"FIGURE p1 {args.name} decode time from the last bin, max {max(latency)} cycles "
              f"(no target)")
    if args.test != "ctl":
        # the float model, scored by the same rules beside the RTL
        # the float model has no AGC, so its decode in the burst frame counts for nothing
        model_found, _, model_timing, model_frac, model_failures, _ = score(
            info, *model_results(samples), args, burst=False)
        print(f"FIGURE p1 {args.name} float model found {model_found} of {total} "
              f"(RTL {found} of {total})")
        if model_timing:
            print(f"FIGURE p1 {args.name} float model timing error rms "
                  f"{np.sqrt(np.mean(np.square(model_timing))):.1f} samples, total offset error rms "
                  f"{np.sqrt(np.mean(np.square(model_frac))):.4f} P1 spacings (no target)")
        for frame, reason in model_failures:
            print(f"model frame {frame}: {reason}")
    if errors:
        for line in errors[:20]:
            print(line)
    if found >= required and not errors and silent_bad == 0:
        print("TEST PASSED")
        return
    print("TEST FAILED")
    sys.exit(1)


if __name__ == "__main__":
    main()
