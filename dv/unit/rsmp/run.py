#!/usr/bin/env python3
# ============================================================================
# run.py : bol_rsmp unit tests, stimulus and float reference
# ============================================================================
"""Runs one bol_rsmp test: chain, backpressure, derot or restart. Expected
values come from the float model in this file, written from the unit's
description (48-bit accumulators, exp(-j phase), 63-tap symmetric filter,
cubic B-spline Farrow)."""
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
BUILD = os.path.join(ROOT, "build", "rsmp")
SOURCES = ["-f", "rtl/common/common.f", "-f", "rtl/macros/macros.f", "-f", "rtl/rsmp/rsmp.f",
           "dv/checkers/rsmp_chk.sv", "dv/unit/rsmp/tb_rsmp.sv"]
FS_MHZ = 24.0
PASS_MHZ = 3.9
OUT_MHZ = 64.0 / 7.0
NTAP = 63
ACC_ONE = 1 << 44
MOD48 = 1 << 48


def sim(name, plusargs, verilator=False):
    command = [os.path.join(ROOT, "tools", "sim"), "--top", "tb_rsmp",
               "--build", os.path.join(BUILD, name)]
    if verilator:
        command.append("--verilator")
    command += SOURCES + list(plusargs)
    proc = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    output = proc.stdout.decode(errors="replace")
    for line in output.splitlines():
        if line.startswith(("FIGURE", "ERROR", "FATAL", "INPUTS", "%Error")) or "rror" in line:
            print(line)
    if proc.returncode != 0 or "SIM DONE" not in output:
        print(output[-3000:])
        print(f"simulation {name} failed (exit {proc.returncode})")
        sys.exit(1)
    return output


def channel_filter_float():
    """63-tap least-squares low-pass with the cubic B-spline droop removed."""
    half = (NTAP - 1) // 2
    f_pass = np.linspace(0, PASS_MHZ / FS_MHZ, 500)
    f_stop = np.linspace((OUT_MHZ - PASS_MHZ) / FS_MHZ, 0.5, 800)

    def basis(freq):
        return np.concatenate([np.ones((len(freq), 1)),
                               2 * np.cos(2 * np.pi * np.outer(freq, np.arange(1, half + 1)))], 1)

    matrix = np.concatenate([basis(f_pass), 30.0 * basis(f_stop)])
    target = np.concatenate([1 / np.sinc(f_pass) ** 4, np.zeros(len(f_stop))])
    coef = np.linalg.lstsq(matrix, target, rcond=None)[0]
    return np.concatenate([coef[:0:-1], [coef[0]], coef[1:]])


def write_pairs(path, samples):
    with open(path, "w") as handle:
        for value in samples:
            handle.write(f"{int(value.real)} {int(value.imag)}\n")


def bspline(seq, base, mu):
    xm1, x0, x1, x2 = seq[base - 1], seq[base], seq[base + 1], seq[base + 2]
    return ((1 - mu) ** 3 * xm1 + (3 * mu ** 3 - 6 * mu ** 2 + 4) * x0
            + (-3 * mu ** 3 + 3 * mu ** 2 + 3 * mu + 1) * x1 + mu ** 3 * x2) / 6


def model(samples, taps, nomf, nomt, trk_at=-1, trk_frq=0, tim_at=-1, trk_tim=0):
    """Float chain with exact accumulators; returns outputs in 12-bit LSB."""
    count = len(samples)
    words = np.full(count, nomf, dtype=object)
    if trk_at >= 0:
        words[trk_at:] = (nomf + trk_frq) % MOD48
    phase = np.zeros(count, dtype=object)
    acc = 0
    for index in range(count):
        phase[index] = acc
        acc = (acc + words[index]) % MOD48
    angle = np.array([float(p) for p in phase]) / MOD48 * 2 * np.pi
    derot = samples * np.exp(-1j * angle)
    # the delay line starts empty
    filtered = np.convolve(derot, taps)[:count]
    padded = np.concatenate([np.zeros(4, complex), filtered, np.zeros(4, complex)])
    outputs = []
    tim = 0
    for index in range(count):
        step = nomt + (trk_tim if (tim_at >= 0 and index >= tim_at) else 0)
        if tim < ACC_ONE:
            mu = tim / ACC_ONE
            # window after taking sample index holds index-3 .. index
            base = index - 2
            outputs.append(bspline(padded, base + 4, mu))
            tim = tim + step - ACC_ONE
        else:
            tim = tim - ACC_ONE
    return np.array(outputs) / 16.0


def band_noise(rng, count, rms, band):
    spec = np.zeros(count, complex)
    freq = np.fft.fftfreq(count, 1.0 / FS_MHZ)
    mask = np.abs(freq) < band
    spec[mask] = rng.standard_normal(mask.sum()) + 1j * rng.standard_normal(mask.sum())
    sig = np.fft.ifft(spec)
    return sig * rms / np.sqrt(np.mean(np.abs(sig) ** 2))


def read_out(path):
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return data[:, 0], data[:, 1] + 1j * data[:, 2]


def snr_db(ref, got):
    return 10 * np.log10(np.mean(np.abs(ref) ** 2) / np.mean(np.abs(got - ref) ** 2))


# ============================================================================
# Tests
# ============================================================================
def chain(args, ready_pct, name, verilator=False):
    rng = np.random.default_rng(3)
    count = args.samples
    offset_mhz = 0.15
    sig = band_noise(rng, count, 0.25 * 32768, 3.8) * np.exp(2j * np.pi * offset_mhz / FS_MHZ * np.arange(count))
    sig = np.round(sig.real) + 1j * np.round(sig.imag)
    nomf = int(round(offset_mhz / FS_MHZ * MOD48))
    nomt = int(round(FS_MHZ / OUT_MHZ * ACC_ONE))
    trk_frq, trk_tim = 1 << 30, 1000000000
    trk_at, tim_at = count // 3, count // 2
    taps = channel_filter_float()
    words = np.round(taps[:32] * 32768).astype(int)
    coef_path = os.path.join(BUILD, "chfilt_coef.txt")
    np.savetxt(coef_path, words, fmt="%d")
    stim = os.path.join(BUILD, f"{name}_in.txt")
    write_pairs(stim, sig)
    out_path = os.path.join(BUILD, f"{name}_out.txt")
    plus = [f"+STIM={stim}", f"+OUT={out_path}", f"+COEF={coef_path}", f"+NOMF={nomf:012x}",
            f"+NOMT={nomt:012x}", f"+READY_PCT={ready_pct}", f"+TRK_AT={trk_at}",
            f"+TRK_FRQ={trk_frq}", f"+TIM_AT={tim_at}", f"+TRK_TIM={trk_tim}"]
    if ready_pct < 100:
        plus.append("+NO_READY_CHK")
    sim(name, plus, verilator=verilator)
    sidx, out = read_out(out_path)
    taps_q = np.concatenate([words, words[30::-1]]) / 32768.0
    ref = model(sig, taps_q, nomf, nomt, trk_at, trk_frq, tim_at, trk_tim)
    ok = True
    if len(out) != len(ref) and len(out) != len(ref) - 1:
        print(f"output count {len(out)}, model {len(ref)}")
        return False
    size = min(len(out), len(ref))
    skip = 40
    arith = snr_db(ref[skip:size], out[skip:size])
    ref_float = model(sig, taps, nomf, nomt, trk_at, trk_frq, tim_at, trk_tim)
    coef_err = snr_db(ref_float[skip:size], ref[skip:size])
    print(f"FIGURE rsmp {name} RTL against float chain {arith:.1f} dB SNR at -12 dBFS (target 55)")
    print(f"FIGURE rsmp {name} Q1.15 coefficient error {coef_err:.1f} dB (target 55)")
    ok &= arith > 55.0 and bool(np.all(np.diff(sidx) == 1))
    return ok


def test_chain(args):
    ok = chain(args, 100, "chain")
    if args.verilator:
        ok &= chain(args, 100, "chain_verilator", verilator=True)
    return ok


def test_backpressure(args):
    return chain(args, 70, "backpressure")


def test_design(args):
    """Filter and Farrow figures from the float design, no simulation."""
    taps = channel_filter_float()
    words = np.round(taps[:32] * 32768).astype(int)
    taps_q = np.concatenate([words, words[30::-1]]) / 32768.0
    freq = np.linspace(0, 0.5, 8192)
    resp = np.abs(np.exp(-2j * np.pi * np.outer(freq, np.arange(NTAP))) @ taps_q)
    stop = resp[freq >= (OUT_MHZ - PASS_MHZ) / FS_MHZ].max()
    band = freq <= PASS_MHZ / FS_MHZ
    flat = resp[band] * np.sinc(freq[band]) ** 4
    print(f"FIGURE rsmp chfilt stopband {-20 * np.log10(stop):.1f} dB above {OUT_MHZ - PASS_MHZ:.2f} MHz (target 55)")
    print(f"FIGURE rsmp chfilt with B-spline passband ripple {20 * np.log10(flat.max() / flat.min()):.3f} dB p-p")
    # Farrow images against ideal band-limited interpolation
    rng = np.random.default_rng(1)
    size = 1 << 14
    spec = np.zeros(size, complex)
    bins = np.fft.fftfreq(size)
    inband = np.abs(bins) < PASS_MHZ / FS_MHZ
    spec[inband] = rng.standard_normal(inband.sum()) + 1j * rng.standard_normal(inband.sum())
    hk = np.fft.fft(np.concatenate([taps_q[31:], np.zeros(size - NTAP), taps_q[:31]]))
    filt = np.fft.ifft(spec * hk)
    times = np.arange(100, 100 + 2000 * FS_MHZ / OUT_MHZ, FS_MHZ / OUT_MHZ)[:2000]
    got = np.array([bspline(filt, int(np.floor(t)), t - np.floor(t)) for t in times])
    idx = np.nonzero(inband)[0]
    kk = bins[idx] * size
    gain = spec[idx] * hk[idx] * np.sinc(bins[idx]) ** 4
    ideal = np.array([np.sum(gain * np.exp(2j * np.pi * kk * t / size)) / size for t in times])
    images = snr_db(ideal, got)
    print(f"FIGURE rsmp farrow B-spline image error {images:.1f} dB at 2.625 input samples an output (target 55)")
    return -20 * np.log10(stop) > 55.0 and images > 55.0


def test_derot(args):
    count = 6000
    tone_mhz = 1.3
    amp = 0.7 * 32768
    n = np.arange(count)
    sig = amp * np.exp(2j * np.pi * tone_mhz / FS_MHZ * n)
    sig = np.round(sig.real) + 1j * np.round(sig.imag)
    offset_mhz = 0.4137
    nomf = int(round(offset_mhz / FS_MHZ * MOD48))
    stim = os.path.join(BUILD, "derot_in.txt")
    write_pairs(stim, sig)
    cordic_path = os.path.join(BUILD, "derot_cordic.txt")
    out_path = os.path.join(BUILD, "derot_out.txt")
    sim("derot", [f"+STIM={stim}", f"+OUT={out_path}", f"+CORDIC_OUT={cordic_path}",
                  f"+NOMF={nomf:012x}", f"+NOMT={ACC_ONE * 2:012x}"])
    data = np.loadtxt(cordic_path, dtype=np.int64)
    got = data[:, 0] + 1j * data[:, 1]
    size = min(len(got), count)
    got = got[:size]
    ref = sig[:size] * np.exp(-2j * np.pi * (nomf * n[:size] % MOD48) / MOD48)
    err = snr_db(ref, got)
    seg = got[200:200 + 4096]
    pos = np.arange(4096) / 4096
    window = (0.35875 - 0.48829 * np.cos(2 * np.pi * pos) + 0.14128 * np.cos(4 * np.pi * pos)
              - 0.01168 * np.cos(6 * np.pi * pos))
    spec = np.abs(np.fft.fft(seg * window)) ** 2
    peak = spec.argmax()
    mask = np.ones_like(spec, bool)
    mask[max(peak - 8, 0):peak + 9] = False
    sfdr = 10 * np.log10(spec[peak] / spec[mask].max())
    phase = np.unwrap(np.angle(got[100:] * np.conj(sig[100:size])))
    slope = np.polyfit(np.arange(len(phase)), phase, 1)[0]
    freq_err_hz = (-slope / (2 * np.pi) * FS_MHZ * 1e6) - nomf * FS_MHZ * 1e6 / MOD48
    print(f"FIGURE rsmp derotator error against float {err:.1f} dB SNR at -3 dBFS (target 55)")
    print(f"FIGURE rsmp derotator SFDR {sfdr:.1f} dB (target 70)")
    print(f"FIGURE rsmp derotator frequency error {freq_err_hz:.2e} Hz, resolution {FS_MHZ * 1e6 / MOD48:.2e} Hz")
    return err > 55.0 and sfdr > 70.0 and abs(freq_err_hz) < 0.01


def test_restart(args):
    rng = np.random.default_rng(9)
    sig = band_noise(rng, 3000, 0.25 * 32768, 3.8)
    sig = np.round(sig.real) + 1j * np.round(sig.imag)
    stim = os.path.join(BUILD, "restart_in.txt")
    write_pairs(stim, sig)
    out_path = os.path.join(BUILD, "restart_out.txt")
    nomt = int(round(FS_MHZ / OUT_MHZ * ACC_ONE))
    sim("restart", [f"+STIM={stim}", f"+OUT={out_path}", f"+NOMT={nomt:012x}", "+RESTART_AT=1500",
                    "+NOMF=100000000000"])
    sidx, _ = read_out(out_path)
    expected = len(sig) / (FS_MHZ / OUT_MHZ)
    ok = bool(np.all(np.diff(sidx) == 1)) and sidx[0] == 0 and abs(len(sidx) - expected) < 4
    print(f"FIGURE rsmp restart outputs {len(sidx)} (about {expected:.0f}), index continuous {ok}")
    return ok


def test_start(args):
    """Starting value of the sampling loop from the offset of the guard found
    in 1/128 sample, cleared by a restart."""
    rng = np.random.default_rng(11)
    sig = band_noise(rng, 4000, 0.25 * 32768, 3.8)
    sig = np.round(sig.real) + 1j * np.round(sig.imag)
    stim = os.path.join(BUILD, "start_in.txt")
    write_pairs(stim, sig)
    nomt = int(round(FS_MHZ / OUT_MHZ * ACC_ONE))
    ok = True
    nomt_write = nomt + (nomt >> 6)
    sweep_cases = ((-256, 15), (320, 14))
    for off, log2n in ((-256, 15), (-211, 15), (165, 15), (-126, 14), (320, 14), (0, 14)):
        name = f"start_{log2n}_{off + 320}"
        out_path = os.path.join(BUILD, name + "_out.txt")
        plus = [f"+STIM={stim}", f"+OUT={out_path}", f"+NOMT={nomt:012x}", "+OFF_AT=1000",
                f"+OFF={off}", f"+OFF_LOG2={log2n}", "+RESTART_AT=3000"]
        sweep = (off, log2n) in sweep_cases
        if sweep:
            plus += ["+SWEEP", f"+NOMT_WRITE={nomt_write:012x}"]
        output = sim(name, plus)
        steps = {}
        rows = []
        for line in output.splitlines():
            fields = line.split()
            if len(fields) == 3 and fields[0] == "STEP":
                steps[fields[1]] = int(fields[2])
            elif len(fields) == 5 and fields[0] == "SWEEP":
                rows.append([int(field) for field in fields[1:]])
        shift = log2n + 7
        start = (nomt * off) >> shift
        expected = nomt + start
        ppm = (expected / nomt - 1) * 1e6
        got = steps.get("OFF")
        print(f"FIGURE rsmp start offset {off / 128:+.3f} at 2^{log2n}: step {got}, expected {expected} "
              f"({ppm:+.2f} ppm), after restart {steps.get('RESTART')} (nominal {nomt})")
        ok &= got == expected and steps.get("RESTART") == nomt
        if sweep:
            ok &= sweep_check(rows, steps, abs(off).bit_length(), nomt, expected,
                              nomt_write + start)
    return ok


def sweep_check(rows, steps, bits, nomt, expected, expected_write):
    """A restart up to the cycle of the load leaves no start in the step. A
    later one clears it, after one step cycle per cycle of delay past the
    load."""
    ok = len(rows) == 13
    for delay, count, seen, final in rows:
        want = max(0, delay - (bits + 1))
        row_ok = count == want and final == nomt and (count == 0 or seen == expected)
        ok &= row_ok
        print(f"FIGURE rsmp start restart {delay} cycles after the guard found: step off nominal "
              f"for {count} cycles (expected {want}), final {'nominal' if final == nomt else final}"
              f"{'' if row_ok else ' WRONG'}")
    write = steps.get("NOMT_WRITE")
    ok &= write == expected_write and steps.get("SWEEP_END") == nomt
    print(f"FIGURE rsmp start CTL_NOMT written during the multiply: step {write}, expected "
          f"{expected_write}, after restart {steps.get('SWEEP_END')} (nominal {nomt})")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=["chain", "backpressure", "design", "derot", "restart",
                                         "start"])
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--samples", type=int, default=12000)
    args = parser.parse_args()
    os.makedirs(BUILD, exist_ok=True)
    tests = {"chain": test_chain, "backpressure": test_backpressure, "design": test_design,
             "derot": test_derot, "restart": test_restart, "start": test_start}
    ok = tests[args.test](args)
    print("TEST PASSED" if ok else "TEST FAILED")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
