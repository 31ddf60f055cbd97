#!/usr/bin/env python3
# ============================================================================
# run.py : bol_adc unit tests, stimulus and float reference
# ============================================================================
"""Runs one bol_adc test: fifo, hb or loops. Stimulus and results go to
build/adc/. Expected values come from the float model in this file."""
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
BUILD = os.path.join(ROOT, "build", "adc")
SOURCES = ["-f", "rtl/common/common.f", "-f", "rtl/macros/macros.f", "-f", "rtl/adc/adc.f",
           "dv/checkers/adc_chk.sv", "dv/unit/adc/tb_adc.sv"]
TRACK_SOURCES = ["rtl/adc/bol_adc_gear.v", "rtl/adc/bol_adc_corr.v", "rtl/adc/bol_adc_agc.v", "dv/unit/adc/tb_adc_track.sv"]
IMG_SOURCES = ["rtl/adc/bol_adc_gear.v", "rtl/adc/bol_adc_iqimg.v", "rtl/adc/bol_adc_corr.v",
               "dv/checkers/adc_chk.sv", "dv/unit/adc/tb_adc_img.sv"]
LONG_BLOCK = 65536
# image budget of the front end, dB below the signal
IMAGE_TARGET_DB = -55.0

ADC_FS_MHZ = 48.0
PASS_MHZ = 3.9
HB_TAPS = 15


def sim(name, plusargs, defines=(), verilator=False, random_init=None, top="tb_adc",
        sources=None):
    """Compiles and runs the testbench; returns its output or exits on failure."""
    sources = SOURCES if sources is None else sources
    command = [os.path.join(ROOT, "tools", "sim"), "--top", top,
               "--build", os.path.join(BUILD, name)]
    if verilator:
        command.append("--verilator")
    env = dict(os.environ)
    if random_init is not None:
        command += ["--random-init", str(random_init)]
        env["RANDOM_INIT_MODULE"] = "bol_adc"
    command += list(defines) + sources + list(plusargs)
    proc = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          env=env)
    output = proc.stdout.decode(errors="replace")
    for line in output.splitlines():
        if line.startswith(("FIGURE", "ERROR", "FATAL", "STAT", "%Error")) or "rror" in line:
            print(line)
    if proc.returncode != 0 or "SIM DONE" not in output:
        print(output[-3000:])
        print(f"simulation {name} failed (exit {proc.returncode})")
        sys.exit(1)
    return output


def half_band_float():
    """Least-squares half-band design, unquantized, independent of the RTL."""
    unique = (HB_TAPS + 1) // 4
    freq = np.linspace(0.0, PASS_MHZ / ADC_FS_MHZ, 400)
    basis = np.stack([2 * np.cos(2 * np.pi * freq * (2 * k - 1)) for k in range(1, unique + 1)], 1)
    coef = np.linalg.lstsq(basis, 0.5 * np.ones_like(freq), rcond=None)[0]
    taps = np.zeros(HB_TAPS)
    mid = (HB_TAPS - 1) // 2
    taps[mid] = 0.5
    for k in range(1, unique + 1):
        taps[mid + 2 * k - 1] = taps[mid - 2 * k + 1] = coef[k - 1]
    return taps


def write_stim(path, samples):
    with open(path, "w") as handle:
        for value in samples:
            handle.write(f"{int(value.real)} {int(value.imag)}\n")


def read_out(path):
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return data[:, 0] + 1j * data[:, 1]


def align(out, ref_full, decim=2, search=400):
    """Finds the offset of out[k] against ref_full[decim*k + offset]."""
    best = None
    count = min(len(out) - 50, (len(ref_full) - search) // decim - 10)
    seg = out[50:50 + count]
    for offset in range(search):
        ref = ref_full[offset + decim * 50: offset + decim * (50 + count): decim]
        if len(ref) != len(seg):
            break
        err = np.mean(np.abs(seg - ref) ** 2)
        if best is None or err < best[0]:
            best = (err, offset)
    return best[1]


def band_noise(rng, count, rms, fs, band):
    spec = np.zeros(count, complex)
    freq = np.fft.fftfreq(count, 1.0 / fs)
    mask = np.abs(freq) < band
    spec[mask] = rng.standard_normal(mask.sum()) + 1j * rng.standard_normal(mask.sum())
    sig = np.fft.ifft(spec)
    return sig * rms / np.sqrt(np.mean(np.abs(sig) ** 2))


# ============================================================================
# Tests
# ============================================================================
def test_fifo(args):
    ratios = [("48_400", 10417, 1250), ("40_400", 12345, 1250), ("62_400", 8000, 1250),
              ("48_300", 10417, 1667)]
    for name, adc_half, core_half in ratios:
        out = sim("fifo_" + name, [f"+MODE=fifo", f"+ADC_HALF={adc_half}", f"+CORE_HALF={core_half}",
                                   "+READY_PCT=70"])
        print(f"FIGURE adc fifo ratio {name} passed")
    sim("fifo_burst", ["+MODE=fifo", "+SLOW_CORE_HALF=12500"])
    print("FIGURE adc fifo drops closer than the synchronizer latency passed")
    sim("fifo_wrap", ["+MODE=fifo", "+WRAP_CORE_HALF=208333"])
    print("FIGURE adc fifo 15 drops per core cycle at a 2.4 MHz core clock passed")
    sim("fifo_sweep", ["+MODE=fifo", "+SWEEP=1"])
    print("FIGURE adc fifo ADC reset up to 10 core cycles after a drop, no drop lost, passed")
    sim("fifo_w10", ["+MODE=fifo", "+READY_PCT=60"], defines=["-DTB_ADC_W=10"])
    sim("fifo_w14", ["+MODE=fifo"], defines=["-DTB_ADC_W=14"], random_init=11)
    if args.verilator:
        sim("fifo_verilator", ["+MODE=fifo", "+READY_PCT=80"], verilator=True)
    return True


def test_fifo_rst_edge(args):
    """ADC resets placed just before core and ADC edges, with the capture
    windows of the flops behind the crossing checked."""
    sim("fifo_rst_edge", ["+MODE=fifo", "+RST_EDGE=1"])
    print("FIGURE adc fifo ADC resets 5 to 40 ps before core and ADC edges act on edges only, passed")
    return True


def test_fifo_short_rst(args):
    """A 40 ns ADC reset with samples arriving drops signal presence."""
    sim("fifo_short_rst", ["+MODE=fifo", "+SHORT_RST=1"])
    print("FIGURE adc fifo 40 ns ADC reset drops presence, passed")
    return True


def test_hb(args):
    adc_w = 12
    full = 2 ** (adc_w - 1)
    count = 8192 * 3
    ok = True

    # tone response, coherent bins of a 4096-point output FFT
    pass_bins = [85, 290, 529, 650, -200, -600]
    stop_bins = [3500, 3800, 4300, 4700]
    amp = 0.09 * full
    n = np.arange(count)
    sig = sum(amp * np.exp(2j * np.pi * k * n / 8192) for k in pass_bins + stop_bins)
    quant = np.round(sig.real) + 1j * np.round(sig.imag)
    stim = os.path.join(BUILD, "hb_tones.txt")
    os.makedirs(BUILD, exist_ok=True)
    write_stim(stim, quant * 16)
    out_path = os.path.join(BUILD, "hb_tones_out.txt")
    sim("hb_tones", ["+MODE=file", f"+STIM={stim}", f"+OUT={out_path}", f"+NSAMP={count - 200}",
                     "+READY_PCT=50"])
    out = read_out(out_path)
    seg = out[200:200 + 4096] / (16.0 * amp)
    spec = np.fft.fft(seg) / 4096
    taps = half_band_float()
    worst_ripple = 0.0
    for k in pass_bins:
        gain = np.abs(spec[k % 4096])
        design = np.abs(np.sum(taps * np.exp(-2j * np.pi * k / 8192 * np.arange(HB_TAPS))))
        worst_ripple = max(worst_ripple, abs(20 * np.log10(gain / design)))
    worst_stop = max(20 * np.log10(np.abs(spec[(k - 4096) % 4096]) + 1e-12) for k in stop_bins)
    print(f"FIGURE adc hb passband deviation from float design {worst_ripple:.4f} dB (target 0.01)")
    print(f"FIGURE adc hb stopband rejection {-worst_stop:.1f} dB (target 80)")
    ok &= worst_ripple < 0.01 and -worst_stop > 80.0

    # error against float on band-limited noise at -12 dBFS
    rng = np.random.default_rng(5)
    sig = band_noise(rng, count, 0.25 * full, ADC_FS_MHZ, PASS_MHZ)
    quant = np.clip(np.round(sig.real), -full, full - 1) + 1j * np.clip(np.round(sig.imag), -full, full - 1)
    stim = os.path.join(BUILD, "hb_noise.txt")
    write_stim(stim, quant * 16)
    out_path = os.path.join(BUILD, "hb_noise_out.txt")
    sim("hb_noise", ["+MODE=file", f"+STIM={stim}", f"+OUT={out_path}", f"+NSAMP={count - 200}",
                     "+READY_PCT=100"])
    out = read_out(out_path)
    ref_full = np.convolve(quant * 2 ** (16 - adc_w), taps)
    offset = align(out, ref_full)
    ref = ref_full[offset + 2 * 100: offset + 2 * (len(out) - 10): 2]
    seg = out[100:len(out) - 10]
    size = min(len(ref), len(seg))
    ref, seg = ref[:size], seg[:size]
    snr = 10 * np.log10(np.mean(np.abs(ref) ** 2) / np.mean(np.abs(seg - ref) ** 2))
    print(f"FIGURE adc hb error against float {snr:.1f} dB SNR at -12 dBFS (target 55)")
    ok &= snr > 55.0
    return ok


def adc_quantization(target, adc_w=12, count=1 << 20):
    """Rounding and clipping of a band-limited signal at the AGC target."""
    rng = np.random.default_rng(3)
    rms = target / 2.0 ** (16 - adc_w)
    sig = band_noise(rng, count, rms, ADC_FS_MHZ, 3.8)
    top = 2 ** (adc_w - 1)
    quant = (np.clip(np.round(sig.real), -top, top - 1)
             + 1j * np.clip(np.round(sig.imag), -top, top - 1))
    err = quant - sig
    band = np.abs(np.fft.fftfreq(count, 1.0 / ADC_FS_MHZ)) < 3.8
    full = 10 * np.log10(np.mean(np.abs(sig) ** 2) / np.mean(np.abs(err) ** 2))
    inband = 10 * np.log10(np.sum(np.abs(np.fft.fft(sig)[band]) ** 2)
                           / np.sum(np.abs(np.fft.fft(err)[band]) ** 2))
    clipped = int(np.sum((np.abs(sig.real) > top - 0.5) | (np.abs(sig.imag) > top - 0.5)))
    return full, inband, clipped


def test_loops(args):
    count = args.samples
    target = 8192
    imb_gain, imb_phase, dc_i, dc_q = 0.05, 0.05, 40.0, -25.0
    fast_samples = 8000
    ok = True
    rng = np.random.default_rng(7)

    full, inband, clipped = adc_quantization(target)
    print(f"FIGURE adc quantization 12 bits at the AGC target against float {full:.1f} dB "
          f"over 48 MHz, {inband:.1f} dB within 3.8 MHz, {clipped} of {1 << 20} samples clipped")

    # ideal correction, Q' = g Q - p I with I as the reference
    g_ideal = (1 + imb_gain) / ((1 - imb_gain) * np.cos(imb_phase))
    p_ideal = np.tan(imb_phase)

    def image_rejection(gain, phase):
        a_gain = 1 + imb_gain
        b_gain = gain * (1 - imb_gain) * np.cos(imb_phase)
        cross = gain * (1 - imb_gain) * np.sin(imb_phase) - phase * (1 + imb_gain)
        return 20 * np.log10(abs(a_gain + b_gain + 1j * cross) / abs(a_gain - b_gain + 1j * cross))

    for case, level_db in (("low", -15.0), ("high", 10.0)):
        rms = target / 16.0 * 10 ** (level_db / 20)
        # the source has no content within 100 kHz of DC, so the DC estimate
        # measures the loop and not the signal near DC
        sig = band_noise(rng, count + 400, rms, ADC_FS_MHZ, 3.8)
        spec = np.fft.fft(sig)
        spec[np.abs(np.fft.fftfreq(len(sig), 1.0 / ADC_FS_MHZ)) < 0.1] = 0
        sig = np.fft.ifft(spec)
        # A finite noise record has an image of its own, about 50 dB down over
        # the samples that the IQ estimate averages. It is cancelled on every
        # block of 4,096 samples, so that the mean estimate is compared with
        # the imbalance applied and not with the record's own statistics.
        freeze_at = count * 3 // 4
        for first in range(0, len(sig), 4096):
            part = sig[first:first + 4096]
            for _ in range(2):
                part = part - np.mean(part * part) / (2 * np.mean(np.abs(part) ** 2)) * np.conj(part)
            sig[first:first + 4096] = part
        stim = os.path.join(BUILD, f"loops_{case}.txt")
        write_stim(stim, np.round(sig * 16))
        out_path = os.path.join(BUILD, f"loops_{case}_out.txt")
        gain_path = os.path.join(BUILD, f"loops_{case}_gain.txt")
        sim(f"loops_{case}", ["+MODE=tuner", f"+STIM={stim}", f"+OUT={out_path}",
                              f"+GAINLOG={gain_path}", f"+NSAMP={count}",
                              "+DC_EN=1", "+IQ_EN=1", "+DC_SH=6", "+IQ_SH=6",
                              f"+AGC_TGT={target}", "+AGC_FAST=1", "+AGC_SLOW=1",
                              f"+FAST_SAMPLES={fast_samples}", f"+FREEZE_AT={freeze_at}",
                              f"+IMB_GAIN={imb_gain}", f"+IMB_PHASE={imb_phase}",
                              f"+DC_I={dc_i}", f"+DC_Q={dc_q}", "+READY_PCT=90"])
        out = read_out(out_path)
        log = np.loadtxt(gain_path, dtype=np.int64, ndmin=2)
        window = (log[:, 0] > count // 5) & (log[:, 0] < freeze_at)
        gains = log[window, 1]
        swing = (gains.max() - gains.min()) / 16.0

        # AGC: RMS at the ADC from the source, the tuner gain and the imbalance
        gain_db = log[window, 1].mean() / 16.0 - 32.0
        rms_adc = 16.0 * rms * 10 ** (gain_db / 20) * np.sqrt(((1 + imb_gain) ** 2 + (1 - imb_gain) ** 2) / 2)
        agc_err = 20 * np.log10(rms_adc / target)

        # IQ and DC: mean estimates against the imbalance applied
        g_mean = log[window, 4].mean() / 2 ** 16
        p_mean = log[window, 5].mean() / 2 ** 16
        irr_mean = image_rejection(g_mean, p_mean)
        irr_jitter = np.mean([image_rejection(g / 2 ** 16, p / 2 ** 16)
                              for g, p in zip(log[window, 4], log[window, 5])])
        dc_err = np.hypot(log[window, 2].mean() - 16 * dc_i, log[window, 3].mean() - 16 * dc_q)
        dc_db = 20 * np.log10(dc_err / target + 1e-9)

        # frozen correction, regression of the output on the source
        taps = half_band_float()
        src = np.convolve(sig, taps)
        frozen = out[len(out) * 4 // 5:]
        offset = align(out / np.sqrt(np.mean(np.abs(out[-2000:]) ** 2)),
                       src / np.sqrt(np.mean(np.abs(src) ** 2)))
        ref = src[offset + 2 * (len(out) - len(frozen)): offset + 2 * len(out): 2]
        size = min(len(ref), len(frozen))
        ref, frozen = ref[:size], frozen[:size]
        basis = np.stack([ref, np.conj(ref), np.ones_like(ref)], 1)
        coef, *_ = np.linalg.lstsq(basis, frozen, rcond=None)
        resid = frozen - basis @ coef
        irr_frozen = 20 * np.log10(np.abs(coef[0]) / np.abs(coef[1]))
        snr = 10 * np.log10(np.mean(np.abs(basis[:, 0] * coef[0]) ** 2) / np.mean(np.abs(resid) ** 2))

        print(f"FIGURE adc agc {case} start {level_db:+.0f} dB settled {agc_err:+.2f} dB from target "
              f"(target within 0.5 dB), tracking gain swing {swing:.2f} dB (target 0.5)")
        print(f"FIGURE adc iq {case} estimate g {g_mean:.5f} (ideal {g_ideal:.5f}) "
              f"p {p_mean:.5f} (ideal {p_ideal:.5f})")
        print(f"FIGURE adc iq {case} image rejection of the mean estimate {irr_mean:.1f} dB (target 55)")
        print(f"FIGURE adc iq {case} image rejection at IQ_SH=6, instantaneous {irr_jitter:.1f} dB, "
              f"frozen {irr_frozen:.1f} dB (jitter-limited, reported)")
        print(f"FIGURE adc dc {case} residual of the mean estimate {dc_db:.1f} dB below RMS (target -55)")
        print(f"FIGURE adc loops {case} output against float after freeze {snr:.1f} dB, "
              f"12-bit ADC quantization included")
        ok &= abs(agc_err) < 0.5 and swing <= 0.5 and irr_mean > 55.0 and dc_db < -55.0
    return ok


# ============================================================================
# Loop tracking tests, bol_adc_corr and bol_adc_agc alone, one sample a cycle
# ============================================================================
def track_sim(name, plusargs):
    return sim("track_" + name, plusargs, verilator=True, top="tb_adc_track", sources=TRACK_SOURCES)


def pwl_log2(value):
    """Leading one and eight truncated mantissa bits, in 1/256 log2 units."""
    value = int(value)
    lead = value.bit_length() - 1
    mantissa = ((value << 8) >> lead) & 0xFF
    return lead * 256 + mantissa


def agc_model(levels, blocks, slow_shift, tone_power, target=8192):
    """Tracking AGC as specified, one update per long block. The tuner change
    is taken at the block boundary, so the model is exact to a fraction of a
    word only; returns the word at the end of each segment and the steps."""
    acc = 512 << 8
    word = 512
    ends = []
    steps = 0
    weak = 0
    target_log = pwl_log2(target * target * LONG_BLOCK)
    for level, count in zip(levels, blocks):
        for _ in range(count):
            amp = 10 ** ((level + (word - 512) / 16.0) / 20.0)
            block_sum = int(round(tone_power * amp * amp)) * LONG_BLOCK
            err = (pwl_log2(block_sum) - target_log) * 48
            hold = abs(err) < (2 << 8)
            if err > (96 << 8):
                hold = True
                weak = 0
            elif err < -(96 << 8):
                if weak < 64:
                    weak += 1
                    hold = True
            else:
                weak = 0
            if not hold:
                mag = (abs(err) + ((1 << slow_shift) >> 1)) >> slow_shift
                acc = min(max(acc - (mag if err > 0 else -mag), 0), (1024 << 8) - 1)
            if (acc >> 8) != word:
                steps += 1
                word = acc >> 8
        ends.append(word)
    return ends, steps


def test_track(args):
    ok = True
    if args.case in ("all", "steps"):
        log = os.path.join(BUILD, "track_steps.txt")
        track_sim("steps", ["+MODE=steps", f"+LOG={log}", "+AGC_SLOW=4"])
        ends_rtl, levels, blocks, errors = [], [], [], []
        steps_rtl = 0
        last_start = None
        for line in open(log):
            field = line.split()
            if field[0] == "L":
                levels.append(float(field[2]))
                last_start = int(field[1])
            elif field[0] == "E":
                ends_rtl.append(int(field[2]))
                errors.append(float(field[3]))
                blocks.append(round((int(field[1]) - last_start) / LONG_BLOCK))
            elif field[0] == "W":
                steps_rtl += 1
        # power of the tone of the testbench at the nominal word, 8192 RMS
        phases = np.arange(64) * 2 * np.pi / 64
        tone = 8192.0 * np.exp(1j * phases)
        quant = (np.round(tone.real / 16) + 1j * np.round(tone.imag / 16)) * 16
        tone_power = float(np.mean(np.abs(quant) ** 2))
        ends_model, steps_model = agc_model(levels, blocks, 4, tone_power)
        # dead band in true dB for the piecewise-linear log2 at a mantissa of 0
        band_low = 10 * np.log10(1 - 2 / 96.0)
        band_high = 10 * np.log10(1 + 2 / 48.0)
        print(f"FIGURE adc agc steps {sum(blocks)} long blocks at CTL_AGC_SLOW 4, word steps "
              f"{steps_rtl} (model {steps_model}), dead band {band_low:+.3f} to {band_high:+.3f} dB")
        for level, count, rtl, model, err in zip(levels, blocks, ends_rtl, ends_model, errors):
            print(f"FIGURE adc agc segment {level:+.1f} dB for {count} blocks: word {rtl} "
                  f"(model {model}), level {err:+.3f} dB from target")
            ok &= abs(rtl - model) <= 1
            ok &= band_low - 0.07 <= err <= band_high + 0.07
        ok &= abs(steps_rtl - steps_model) <= max(3, steps_model // 10)
    if args.case in ("all", "precedence"):
        track_sim("precedence", ["+MODE=precedence", "+AGC_SLOW=4"])
        print("FIGURE adc agc restart, fast mode and freeze precedence passed")
    if args.case in ("all", "dropout"):
        for level in (0, 10):
            track_sim(f"dropout_{level}", ["+MODE=dropout", "+AGC_SLOW=4", f"+RETURN_DB={level}"])
        track_sim("fade", ["+MODE=fade", "+AGC_SLOW=4"])
    if args.case in ("all", "fef"):
        for level in (-10, -100):
            track_sim(f"fef_{-level}", ["+MODE=fef", "+AGC_SLOW=4", f"+FEF_DB={level}",
                                        "+DC_SH=2", "+IQ_SH=2"])
    if args.case in ("all", "gear"):
        track_sim("gear", ["+MODE=gear", "+AGC_SLOW=4", "+DC_SH=2", "+IQ_SH=2", "+IMB_GAIN=0.05",
                           "+IMB_PHASE=0.05", "+DC_I=40", "+DC_Q=-25"])
    if args.case in ("all", "lock"):
        track_sim("lock", ["+MODE=lock", "+AGC_SLOW=4", "+DC_SH=10", "+DC_I=40", "+DC_Q=-25",
                           "+LINE=0.01"])
    if args.case in ("all", "lock_toggle"):
        for dc_sh in (10, 2):
            track_sim(f"lock_toggle_{dc_sh}", ["+MODE=lock_toggle", "+AGC_SLOW=4", f"+DC_SH={dc_sh}",
                                               "+DC_I=20.47", "+DC_Q=-20.47", "+LINE=0.01"])
    return ok


def img_model(reports, iq_sh, log2n):
    """Mode, gear and steps of bol_adc_iqimg for each report, in order."""
    start = 3 if log2n > 13 else 16 - log2n
    track = max(start, iq_sh + 12 - log2n)
    mode, shift, count = 0, 3, 0
    out = []
    for phase, lock, use, re, im in reports:
        step_shift = shift
        if lock:
            if use and not mode:
                shift, count, step_shift = start, 1, start
            elif use:
                if shift > track:
                    shift, count = track, 0
                elif shift < track:
                    span = 1 << (shift + (2 if shift == start else 0))
                    if count + 1 == span:
                        shift, count = shift + 1, 0
                    else:
                        count += 1
            mode = use
        else:
            mode = 0
        out.append((mode, shift, int(lock and use), (re << 25) >> step_shift,
                    (im << 25) >> step_shift))
    return out


def test_img(args):
    """IQ loop on a stand-in of the image measurement: the blind loop on a
    signal with a fixed real pattern, then the image mode in lock, a report
    that fails the gate and a restart. Mode, gear and every step are compared
    with img_model; the image left by the coefficients is compared with the
    budget."""
    ok = True
    # 8K with a gear from 3 to 7, and 1K whose start shift is 6
    for iq_sh, log2n in ((8, 13), (4, 10)):
        ok &= img_case(args, iq_sh, log2n)
    return ok


def test_img_turn(args):
    """The image mode on reports five blocks late and turned as by a stale
    derotator phase: at 23.1 degrees, the bound of the frequency gate of
    bol_chest, the loop must still meet the image budget, and at 114 degrees,
    the unscaled gate at the 1.7 MHz rate, it must not converge."""
    ok = img_case(args, 8, 13, latency=5, turn_deg=23.1)
    ok &= img_case(args, 8, 13, latency=5, turn_deg=114.0, unstable=True)
    return ok


def img_case(args, iq_sh, log2n, latency=3, turn_deg=0.0, unstable=False):
    name = f"img_{log2n}" + (f"_turn{turn_deg:.0f}" if turn_deg else "")
    log = os.path.join(BUILD, f"{name}.txt")
    sim(name, [f"+LOG={log}", f"+IQ_SH={iq_sh}", f"+LOG2N={log2n}", f"+LATENCY={latency}",
               f"+TURN={np.radians(turn_deg)}"],
        top="tb_adc_img", sources=IMG_SOURCES, verilator=args.verilator)
    reports, rtl, blocks = [], [], []
    restart_mode, figures = None, None
    lines = open(log).read().split("\n")
    for index, line in enumerate(lines):
        field = line.split()
        if not field:
            continue
        if field[0] == "R":
            phase, lock, use, re, im, mode, shift, step = (int(v) for v in field[1:9])
            gain, phase_step = (int(v) for v in lines[index + 1].split()[1:3])
            reports.append((phase, lock, use, re, im))
            rtl.append((mode, shift, step, gain, phase_step))
        elif field[0] == "B":
            blocks.append((int(field[1]), float(field[3]), int(field[6])))
        elif field[0] == "M":
            restart_mode = int(field[1])
        elif field[0] == "FIGURES":
            figures = [float(v) for v in field[1:3]]
    model = img_model(reports, iq_sh, log2n)
    ok = bool(reports) and figures is not None
    mismatches = 0
    for got, want in zip(rtl, model):
        if got[0] != want[0] or got[1] != want[1] or got[2] != want[2] or (
                want[2] and (got[3] != want[3] or got[4] != want[4])):
            mismatches += 1
            if mismatches <= 5:
                print(f"ERROR report: RTL mode, shift, step {got} against model {want}")
    ok &= mismatches == 0
    blind = [image for phase, image, _ in blocks if phase == 0]
    locked = [image for phase, image, _ in blocks if phase == 2]
    tail = 10 * np.log10(np.mean([10 ** (v / 10) for v in locked[-20:]]))
    head = 10 * np.log10(np.mean([10 ** (v / 10) for v in blind[-20:]]))
    print(f"FIGURE adc img log2 N {log2n}, CTL_IQ_SH {iq_sh}: {len(reports)} reports, "
          f"{mismatches} against the model of mode, gear and steps, shift at the end of lock "
          f"{[r[1] for (p, *_), r in zip(reports, rtl) if p == 2][-1]}")
    print(f"FIGURE adc img log2 N {log2n} image after the correction: blind loop {head:.1f} dB, image mode "
          f"{tail:.1f} dB over the last 20 blocks (target {IMAGE_TARGET_DB:.0f} dB)")
    if unstable:
        # the loop turned past 90 degrees grows the image it should remove
        print(f"FIGURE adc img log2 N {log2n} turned {turn_deg:.1f} degrees, {latency} blocks late: "
              f"image mode {tail:.1f} dB against blind {head:.1f} dB")
        ok &= tail > head
    else:
        ok &= tail < IMAGE_TARGET_DB
    ok &= all(mode == 0 for phase, _, mode in blocks if phase in (0, 1))
    gate_modes = [m for (p, _, u, _, _), (m, _, _, _, _) in zip(reports, rtl) if p == 3]
    ok &= bool(gate_modes) and all(m == 0 for m in gate_modes)
    print(f"FIGURE adc img log2 N {log2n} mode after the gate-failed reports {gate_modes[:1]}, after the "
          f"restart {restart_mode}")
    ok &= restart_mode == 0
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=["fifo", "fifo_rst_edge", "fifo_short_rst", "hb", "loops", "track", "img", "img_turn"])
    parser.add_argument("--case", default="all")
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--samples", type=int, default=800000)
    args = parser.parse_args()
    os.makedirs(BUILD, exist_ok=True)
    ok = {"fifo": test_fifo, "fifo_rst_edge": test_fifo_rst_edge,
          "fifo_short_rst": test_fifo_short_rst, "hb": test_hb, "loops": test_loops, "track": test_track,
          "img": test_img, "img_turn": test_img_turn}[args.test](args)
    print("TEST PASSED" if ok else "TEST FAILED")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
