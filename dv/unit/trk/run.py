#!/usr/bin/env python3
# ============================================================================
# run.py : tracking test against a NumPy model of the estimator
# ============================================================================
"""Builds unload beats of OFDM symbols with NumPy (continual pilots at the
table positions, noise, common phase, timing slope and drift), runs tb_trk
and compares the CP check, the CPE and slope estimates and the loop outputs
with a floating-point model of the estimator.

Modes: est (estimates at one FFT size), loop (step, freeze, restart, reset),
cp (integer offsets across the range), collapse (symbols without signal),
pull (fractional pull-in after the CP check, with and without an integer
correction), pull_ring (the same with symbols taken from the ring before the
correction, and with --gic-late the guard correlation measured after the
guard is found), gifrac (the step from the guard correlation when the guard
is found, with the P2 symbol as the ring rotation leaves it), refine (the
same step followed by P2 symbols that carry a small residual, which the
first pair after the CP result removes), timpull (the sampling pull-in over
the acquisition frames of a T2 1K signal with a sampling offset), probe
(window probes: the probe data job in the CP check, the probe impulse
response at the P2 pilot spacing, its gating, fold bound and done pulse),
probe_sweep (a probe and its P2 job counted once in the CP check).
"""
import argparse
import math
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import bol_tables  # noqa: E402

STYPE_P2 = 1
STYPE_DATA = 2
STYPE_FC = 3
STYPE_TDATA = 4
STYPE_PROBE = 6
TWO_PI = 2 * math.pi
PH = 2**16 / TWO_PI
PULL_SYMBOLS = 6
RING_SYMBOLS = 4
LIVE_SYMBOLS = 4
RING_AGE = 200
GIC_PERIODS = 4
GIC_OVER = 8
GIC_SPAN = 2
REFINE_SYMBOLS = 6
REFINE_MAX = 1 / 16
TIM_ACQ_FRAMES = 2
TIM_NP2 = 2
TIM_LDATA = 5
TIM_P1_SAMPLES = 2048
TIM_PPM_MAX = 2.0
TIM_PASSES = 8


def wrap(x):
    return (x + math.pi) % TWO_PI - math.pi


class Symbol:
    def __init__(self, **kw):
        self.__dict__.update(dict(trk_en=0, freeze=0, cp_en=0, restart=0, reset=0,
                                  frm=0, woff=0, offset=0, foreign=0, other=0))
        self.__dict__.update(kw)


def cp_list(args):
    """Continual pilots of the data symbols, the table set's unless given."""
    if args.cp_list:
        return np.array(sorted(int(k) for k in args.cp_list.split(",")), dtype=int)
    return bol_tables.cp_positions(args.log2n)


def make_symbols(args, rng, plan):
    """plan: list of dicts with sym, frm, woff, alpha (rad), tau (samples), offset, flags."""
    log2n = args.log2n
    n = 2**log2n
    ktot = bol_tables.k_total(log2n)
    cps = cp_list(args)
    amp = bol_tables.amplitudes()[0]["cp"]
    carriers = np.arange(ktot)
    data_cps, data_amp = cps, amp
    # P2 symbols: every P2 pilot is sent, and the unit tracks the subset with
    # k mod 32 below the spacing
    if args.p2dx:
        p2_pilots = np.nonzero((carriers % args.p2dx == 0) | (carriers == ktot - 1))[0]
        p2_cps = np.nonzero((carriers % args.p2dx == 0) & (carriers % 32 < args.p2dx))[0]
        p2_amp = bol_tables.amplitudes()[0]["p2"]
    h = np.exp(-2j * np.pi * carriers * 3.0 / n) + 0.4 * np.exp(-2j * np.pi * carriers * 17.0 / n + 1j)
    h /= np.sqrt(np.mean(np.abs(h) ** 2))
    sigma = 10 ** (-args.snr / 20)
    out = []
    for entry in plan:
        sym = entry["sym"]
        p2 = bool(args.p2dx) and entry.get("p2", True)
        pilots, cps, amp = (p2_pilots, p2_cps, p2_amp) if p2 else (data_cps, data_cps, data_amp)
        entry = dict(entry, cps=cps, p2=p2)
        if args.dvbt:
            signs = 1 - 2 * bol_tables.ref_prbs(ktot)
        else:
            signs = 1 - 2 * bol_tables.pilot_sign_bits(ktot, sym)
        x = (rng.choice([-1, 1], ktot) + 1j * rng.choice([-1, 1], ktot)) / math.sqrt(2)
        x[pilots] = amp * signs[pilots]
        slope = entry["woff"] - entry["tau"]
        # A window move turns each bin about the centre carrier, not label 0
        centre = TWO_PI * ((ktot - 1) // 2) * entry["woff"] / n if args.move_centre else 0.0
        # a sampling offset delays every carrier about the centre carrier
        if entry.get("tau_centre"):
            centre -= TWO_PI * ((ktot - 1) // 2) * entry["tau"] / n
        cell = entry.get("gain", 1.0) * h * x * np.exp(1j * (entry["alpha"] + TWO_PI * carriers * slope / n
                                                             - centre))
        labels = np.arange(-args.cprng, ktot + args.cprng)
        y = np.zeros(len(labels), dtype=complex)
        idx = labels - entry["offset"]
        inside = (idx >= 0) & (idx < ktot)
        y[inside] = cell[idx[inside]]
        # a fractional carrier offset spreads every carrier over its
        # neighbouring bins
        leak = entry.get("leak", 0.0)
        if leak:
            taps = np.sinc(np.arange(-16, 17) - leak)
            y = np.convolve(y, taps)[16:16 + len(y)]
        y += sigma / math.sqrt(2) * (rng.standard_normal(len(labels)) + 1j * rng.standard_normal(len(labels)))
        scale = 6144.0
        yq = np.clip(np.round(y.real * scale), -32768, 32767) + 1j * np.clip(np.round(y.imag * scale), -32768, 32767)
        out.append(Symbol(labels=labels, y=yq, **entry))
    return out, ktot, out[0].cps if out else data_cps


def write_stim(path, symbols, log2n, stype=STYPE_DATA):
    count = 0
    with open(path, "w") as handle:
        for s in symbols:
            n = len(s.labels)
            re = s.y.real.astype(int).tolist()
            im = s.y.imag.astype(int).tolist()
            labels = s.labels.tolist()
            cir = getattr(s, "cir", 0)
            for j in range(n):
                word = (re[j] & 0xFFFF) | (im[j] & 0xFFFF) << 16 | (labels[j] & 0xFFFF) << 32
                word |= int(j == 0) << 48 | int(j == n - 1) << 49 | (s.sym & 0xFFF) << 50
                kind = STYPE_FC if getattr(s, "closing", False) else STYPE_P2 if getattr(s, "p2", False) else stype
                kind = STYPE_PROBE if getattr(s, "probe", False) else kind
                word |= (s.woff & 0xFFFF) << 62 | kind << 78
                word |= (s.log2m if cir else log2n) << 81 | cir << 100
                word |= s.trk_en << 86 | s.freeze << 87 | s.cp_en << 89 | (s.frm & 0xFF) << 92 | s.other << 85
                word |= (getattr(s, "gi", 0) & 0x1FFF) << 101
                word |= (getattr(s, "age", 0) & 0x3FFF) << 114
                if j == 0:
                    word |= s.restart << 88
                if s.reset and j == n // 2:
                    word |= 1 << 90
                if j == n - 1:
                    word |= 1 << 91
                handle.write(f"{word:032x}\n")
                count += 1
                # a beat of another channel in the middle of the unload
                if s.foreign and j == n // 3:
                    handle.write(f"{(word & ~(3 << 48)) | 1 << 85:032x}\n")
                    count += 1
    return count


def slope_distance(cps, cpdist):
    """Mean distance from each CP to the CP centroid of the block before it,
    weighted by the count of that block, as arg C spans it."""
    block = cps // max(cpdist, 1)
    count = np.bincount(block)
    total = np.bincount(block, weights=cps)
    num = sum(count[b - 1] * total[b] - count[b] * total[b - 1] for b in range(1, len(count)))
    den = sum(count[b - 1] * count[b] for b in range(1, len(count)))
    return num / den if den else 1.0


def model(args, symbols, ktot, cps, rows=None):
    """Floating-point model of the estimator, one result per completed symbol.

    With rows, the slope prediction carried to the next symbol is the
    design's own reported drift, so the comparison of each symbol holds the
    fixed-point error of that symbol only."""
    n = 2**args.log2n
    kc = (ktot - 1) // 2
    pn = bol_tables.pn_sequence()
    results = []
    prev = None
    w_pred = 0.0
    cpe = 0.0
    # window offset of the last symbol since the restart, which a step
    # without products still carries
    last_woff = None
    for s in symbols:
        if s.restart:
            prev, w_pred, cpe, last_woff = None, 0.0, 0.0, None
        if s.reset:
            # the reset clears the tag, so the rest of the cut symbol reads offset 0
            prev, w_pred, cpe, last_woff = None, 0.0, 0.0, 0
            continue
        cps = s.cps
        closing = getattr(s, "closing", False)
        if prev is not None and (prev["p2"] != s.p2 or prev["closing"] or closing):
            # no products across a change of pilot set, and none in a closing symbol
            prev = None
        ycp = s.y[cps + args.cprng]
        move = 0 if last_woff is None else s.woff - last_woff
        last_woff = s.woff
        phi_move = wrap(-kc * TWO_PI * move / n)
        res = dict(sym=s.sym, ok=False, phi=phi_move, w_meas=None, theta=None,
                   truth=None if prev is None else wrap(
                       s.alpha - prev["alpha"]
                       - TWO_PI * (int(cps.sum()) // len(cps)) * (s.tau - prev["tau"]) / n))
        if prev is not None:
            w_win = TWO_PI * (s.woff - prev["woff"]) / n
            w_rot = w_win + w_pred
            z = ycp * np.conj(prev["ycp"])
            rot = z * np.exp(-1j * w_rot * cps)
            total = rot.sum()
            block = cps // max(args.cpdist, 1)
            sums = {}
            for b, r in zip(block, rot):
                sums[b] = sums.get(b, 0) + r
            corr = sum(r * np.conj(sums.get(b - 1, 0)) for b, r in zip(block, rot))
            eps = np.angle(corr) / slope_distance(cps, args.cpdist)
            cent = int(cps.sum()) // len(cps)
            flip = 0 if args.dvbt else pn[s.sym] ^ pn[prev["sym"]]
            # the step is referred to the CP centroid for the predicted drift,
            # the band-centre phase to carrier 0 for the measured slope
            phi = wrap(np.angle(total) + cent * w_pred + math.pi * flip)
            phi0 = wrap(np.angle(total) - eps * cent + math.pi * flip)
            w_total = w_rot + eps
            w_meas = w_total - w_win
            theta = wrap(phi0 + kc * w_total)
            consecutive = (s.sym == prev["sym"] + 1) and (s.frm == prev["frm"])
            if consecutive:
                w_pred = w_meas
                if rows is not None and len(results) < len(rows["E"]):
                    w_pred = rows["E"][len(results)][4] * 16 * TWO_PI / 2**32
            cpe = wrap(cpe + phi)
            res.update(ok=True, phi=phi, w_meas=w_meas, theta=theta, consecutive=consecutive,
                       rho=abs(total) / np.sum((np.abs(ycp) ** 2 + np.abs(prev["ycp"]) ** 2) / 2))
        else:
            cpe = wrap(cpe + phi_move)
        res["cpe"] = cpe
        results.append(res)
        prev = dict(ycp=ycp, woff=s.woff, sym=s.sym, frm=s.frm, alpha=s.alpha, tau=s.tau, p2=s.p2,
                    closing=closing)
    return results


def parse(path):
    rows = {"E": [], "P": [], "R": [], "Z": [], "X": [], "W": [], "G": [], "T": [], "D": []}
    for line in open(path):
        parts = line.split()
        if parts:
            rows[parts[0]].append([int(v) for v in parts[1:]])
    return rows


def run_sim(args, symbols, ktot, build, gic=None):
    stim = os.path.join(build, "stim.hex")
    beats = write_stim(stim, symbols, args.log2n,
                       STYPE_TDATA if args.dvbt else STYPE_DATA)
    cflag = os.path.join(build, "cpl.hex")
    words = [int(k) for k in cp_list(args)] + [bol_tables.CPL_END]
    bol_tables.write_hex(cflag, words)
    pn = os.path.join(build, "pn.hex")
    bol_tables.write_hex(pn, bol_tables.pn_words())
    out = os.path.join(build, "out.txt")
    cmd = [os.path.join(ROOT, "tools", "sim"), "--top", "tb_trk", "--build", build,
           "-f", "rtl/common/common.f", "-f", "rtl/macros/macros.f", "-f", "rtl/trk/trk.f",
           "dv/checkers/trk_chk.sv", "dv/unit/trk/tb_trk.sv",
           f"+stim={stim}", f"+cflag={cflag}", f"+pn={pn}", f"+out={out}", f"+beats={beats}",
           f"+words={len(words)}", f"+ktot={ktot}", f"+cprng={args.cprng}", f"+cpdist={args.cpdist}",
           f"+cpcol={args.cpcol}", f"+fllkp={args.kp}", f"+fllki={args.ki}", f"+scokp={args.sco_kp}",
           f"+scoki={args.sco_ki}", f"+p1sp={args.p1sp}", f"+nomt={args.nomt}",
           f"+log2n={args.log2n}", f"+dx={args.dx}", f"+wadv={args.wadv}",
           f"+miso={int(args.miso)}", f"+p2dx={args.p2dx}", f"+ldata={args.ldata}",
           f"+gap={args.gap}", f"+found_len={args.found_len}"]
    if gic:
        path = os.path.join(build, "gic.hex")
        with open(path, "w") as handle:
            for block in gic:
                for word in block:
                    handle.write(f"{word:040x}\n")
        cmd += [f"+gic={path}", f"+gic_block={len(gic[0])}", f"+gic_blocks={len(gic)}",
                f"+gi_len={int(round(args.guard * 2**args.log2n))}", f"+gic_late={int(args.gic_late)}"]
    env = dict(os.environ)
    if args.verilator:
        cmd.insert(1, "--verilator")
    if args.random_init:
        cmd[1:1] = ["--random-init", str(args.random_init)]
        env["RANDOM_INIT_MODULE"] = "bol_trk"
    proc = subprocess.run(cmd, cwd=ROOT, env=env, capture_output=True, text=True)
    sys.stdout.write(proc.stdout[-1500:])
    if proc.returncode != 0 or "stream done" not in proc.stdout:
        sys.stdout.write(proc.stderr[-3000:])
        return None
    return parse(out)


def check_estimates(args, results, rows, failures, first_valid=1):
    """Compares per-symbol CPE steps, slope and band-centre phase."""
    est = rows["E"]
    if len(est) != len(results):
        failures.append(f"{len(est)} CPE results for {len(results)} symbols")
        return
    n = 2**args.log2n
    phi_err, drift_err, theta_err, drift_true_err, phi_true_err = [], [], [], [], []
    moves = []
    skip = 0
    for i, (m, r) in enumerate(zip(results, est)):
        if r[1] != m["sym"]:
            failures.append(f"CPE tag symbol {r[1]} for {m['sym']}")
        if not m["ok"]:
            skip = first_valid
            # without products the step is the window move about the band centre
            move_err = abs(wrap(r[3] / PH - m["phi"]))
            moves.append(move_err)
            if move_err > 0.002:
                failures.append(f"symbol {m['sym']}: step {r[3]} without products, "
                                f"expected {m['phi'] * PH:.0f}")
            continue
        if skip:
            skip -= 1
            continue
        phi_err.append(wrap(r[3] / PH - m["phi"]))
        phi_true_err.append(wrap(r[3] / PH - m["truth"]))
        theta_err.append(wrap(r[5] / PH - m["theta"]))
        w16 = min(max(m["w_meas"] * 2**32 / TWO_PI / 16, -32768), 32767)
        drift_err.append(r[4] - w16)
        drift_true_err.append(-r[4] * 16 * n / 2**32)
    if not phi_err:
        failures.append("no symbol compared")
        return
    if any(not m["ok"] and m["phi"] != 0.0 for m in results):
        print(f"FIGURE trk {args.name} step without products vs window move max "
              f"{max(moves) * 1e3:.2f} mrad over {len(moves)} symbols (target 2 mrad)")
    phi_err, theta_err = np.abs(phi_err), np.abs(theta_err)
    drift_est = np.array(drift_true_err)
    drift_err = np.abs(drift_err)
    # one LSB of the argument of the slope sum, in drift units
    arg_lsb = 2**16 / max(args.cpdist, 1) / 16
    print(f"FIGURE trk {args.name} CPE step vs model max {phi_err.max() * 1e3:.2f} mrad, "
          f"rms {np.sqrt(np.mean(phi_err**2)) * 1e3:.2f} mrad over {len(phi_err)} symbols (target 10 mrad)")
    print(f"FIGURE trk {args.name} CPE step vs the applied phase step rms "
          f"{np.sqrt(np.mean(np.square(phi_true_err))) * 1e3:.2f} mrad (SNR {args.snr} dB)")
    print(f"FIGURE trk {args.name} band-centre phase vs model max {theta_err.max() * 1e3:.2f} mrad "
          f"(target 20 mrad)")
    print(f"FIGURE trk {args.name} drift vs model max {drift_err.max():.1f} LSB of 2^-28 turn a carrier "
          f"(target 8 LSB of the slope argument, {8 * arg_lsb:.0f})")
    print(f"FIGURE trk {args.name} drift {args.drift:.4f} samples a symbol, estimate mean "
          f"{drift_est.mean():.4f}, rms error {np.sqrt(np.mean((drift_est - args.drift)**2)):.4f} samples "
          f"a symbol over {len(drift_est)} symbols")
    if phi_err.max() > 0.01 or theta_err.max() > 0.02 or drift_err.max() > 8 * arg_lsb:
        failures.append("estimates differ from the model")


def mode_est(args, rng):
    n = 2**args.log2n
    plan = []
    alpha = 0.3
    moves = dict((int(a), int(b)) for a, b in (v.split(":") for v in args.moves.split(",") if v))
    p2_at = [int(v) for v in args.p2_at.split(",") if v]
    woff = 0
    for i in range(args.symbols):
        if moves:
            woff += moves.get(i, 0)
        else:
            woff = 3 if i >= args.symbols // 2 else 0
        alpha += args.cfo_step + 0.01 * rng.standard_normal()
        p2 = (i in p2_at) if p2_at else (args.p2_symbols < 0 or i < args.p2_symbols)
        entry = dict(sym=i + 2, frm=0, woff=woff, alpha=alpha, tau=args.drift * i, offset=0,
                     foreign=int(i == 3), p2=p2, closing=(i == args.closing), trk_en=int(args.probe_at >= 0))
        if i == args.probe_at:
            # the probe of the same window, with noise of its own
            plan.append(dict(entry, foreign=0, p2=True, probe=True))
        plan.append(entry)
    symbols, ktot, cps = make_symbols(args, rng, plan)
    return symbols, ktot, cps


def mode_loop(args, rng):
    plan = []
    alpha = 0.0
    for i in range(20):
        step = args.cfo_step if i < 6 else args.cfo_step * 3
        alpha += step
        plan.append(dict(sym=i, frm=0, woff=0, alpha=alpha, tau=args.drift * i, offset=0,
                         trk_en=int(i >= 2), freeze=int(9 <= i <= 11), restart=int(i == 14),
                         reset=int(i == 17)))
    return make_symbols(args, rng, plan)


def check_loop(args, results, rows, failures):
    est = rows["E"]
    if len(est) != len(results):
        failures.append(f"{len(est)} results for {len(results)} symbols")
        return
    spacing = args.p1sp >> (args.log2n - 10)
    i_f = i_t = 0
    p_f = p_t = 0
    worst = 0
    symbols = [r for r in results]
    flags = args.flags
    for idx, (m, r) in enumerate(zip(symbols, est)):
        f = flags[idx]
        if f["restart"] or f["reset"]:
            i_f = i_t = p_f = p_t = 0
        theta16, w16 = r[5], r[4]
        if m["ok"] and m.get("consecutive") and f["trk_en"] and not f["freeze"]:
            e_f = (theta16 * spacing) >> 16
            e_t = -((w16 * args.nomt) >> 28)
            i_f += e_f >> args.ki
            i_t += e_t >> args.ki
            p_f = e_f >> args.kp
            p_t = e_t >> args.kp
        exp_f = max(min(i_f + p_f, 2**47 - 1), -2**47)
        exp_t = max(min(i_t + p_t, 2**47 - 1), -2**47)
        worst = max(worst, abs(exp_f - r[7]), abs(exp_t - r[8]))
        if exp_f != r[7] or exp_t != r[8]:
            failures.append(f"symbol {m['sym']}: loop outputs {r[7]} {r[8]}, expected {exp_f} {exp_t}")
        if f["freeze"] and idx > 0 and (r[7] != est[idx - 1][7] or r[8] != est[idx - 1][8]):
            failures.append(f"symbol {m['sym']}: outputs moved while frozen")
    print(f"FIGURE trk loop outputs vs PI model largest difference {worst} LSB over {len(est)} symbols "
          f"(target 0)")


def mode_cp(args, rng):
    plan = []
    offsets = args.offsets
    sym = 0
    groups = (2 * args.cprng + 16) // 16
    per = groups + 1
    for o in offsets:
        for i in range(per):
            plan.append(dict(sym=sym, frm=0, woff=0, alpha=0.1 * sym, tau=0.0, offset=o, cp_en=1,
                             restart=int(i == 0), leak=args.residual))
            sym += 1
    return make_symbols(args, rng, plan)


def mode_win(args, rng):
    """Impulse-response jobs: taps of paths at whole taps, a noise floor."""
    n = 2**args.log2n
    ktot = bol_tables.k_total(args.log2n)
    columns = -(-ktot // args.dx)
    log2m = max(9, (columns - 1).bit_length())
    m = 2**log2m
    cases = [
        # (woff, [(tap, power dB)], trk_en, freeze)
        (0, [(45, 0.0), (-30, -9.0), (-90, -20.0), (150, -3.0)], 1, 0),
        (-7, [(20, -2.0), (60, 0.0), (-5, -25.0)], 1, 0),
        (12, [(-40, 0.0), (10, -6.0)], 1, 0),
        (3, [(33, 0.0)], 0, 0),
        (3, [(33, 0.0)], 1, 1),
        (-2, [(0, 0.0), (m // 2 - 10, -4.0)], 1, 0),
        (5, [(10, 0.0), (m // 2 + m // 8, 0.0)], 1, 0),
        (0, [(-m // 4, 0.0), (m // 4, -1.0)], 1, 0),
        (4, [(args.wadv * args.dx * m // n, 0.0)], 1, 0),
    ]
    symbols, expect = [], []
    for woff, paths, trk_en, freeze in cases:
        taps = 10 ** (-35 / 20) / math.sqrt(2) * (rng.standard_normal(m) + 1j * rng.standard_normal(m))
        for tap, db in paths:
            taps[tap % m] += 10 ** (db / 20) * np.exp(2j * math.pi * rng.random())
        scale = 2**14 / np.max(np.abs(taps))
        y = np.round(taps.real * scale) + 1j * np.round(taps.imag * scale)
        power = np.abs(y) ** 2
        strong = [t for t in range(m) if power[t] >= power.max() * 10 ** (-12 / 10)]
        shift = args.log2n - log2m
        lower = ((args.wadv * args.dx) >> shift) - m // 2
        base = (lower // m) * m
        signed = [t + base if t >= lower - base else t + base + m for t in strong]
        total = min(signed) + max(signed)
        mag = ((abs(total) << shift) + args.dx) // (2 * args.dx)
        delay = -mag if total < 0 else mag
        if trk_en and not freeze and abs(delay - args.wadv) > 1:
            expect.append(woff + delay - args.wadv)
        symbols.append(Symbol(labels=np.arange(m), y=y, sym=len(symbols), woff=woff, cir=1,
                              log2m=log2m, trk_en=trk_en, freeze=freeze))
    return symbols, expect, n


def mode_win_miso(args, rng):
    """MISO impulse-response pairs: the even class (h1 + h2) labelled from tap 0,
    the odd class (h1 - h2) from tap M2, each M2 taps at a spacing of 2 Dx."""
    n = 2**args.log2n
    ktot = bol_tables.k_total(args.log2n)
    columns = -(-ktot // args.dx)
    log2m = max(9, (-(-columns // 2) - 1).bit_length())
    m = 2**log2m
    late = (92 * 2 * args.dx * m) // n
    cases = [
        # (woff, transmitter 1 and 2 paths as [(tap, power dB)], trk_en, freeze)
        (0, [(30, 0.0), (90, -6.0)], [(30, 0.0), (90, -20.0)], 1, 0),
        (4, [(0, 0.0)], [(late, -1.0)], 1, 0),
        (-3, [(12, 0.0)], [(12, -2.0), (-20, -4.0)], 1, 0),
        (6, [(60, 0.0), (40, -8.0)], [(60, 0.0), (40, 8.0 - 16.0)], 1, 0),
        (2, [(33, 0.0)], [(50, -3.0)], 0, 0),
        (2, [(33, 0.0)], [(50, -3.0)], 1, 1),
    ]
    symbols, expect = [], []
    for woff, paths1, paths2, trk_en, freeze in cases:
        h1 = np.zeros(m, complex)
        h2 = np.zeros(m, complex)
        for taps, paths in ((h1, paths1), (h2, paths2)):
            for tap, db in paths:
                taps[tap % m] += 10 ** (db / 20) * np.exp(2j * math.pi * rng.random())
        # transmitters in antiphase on the first case's common path
        if woff == 0:
            h2[30] = -h1[30]
        floor = 10 ** (-35 / 20) / math.sqrt(2)
        jobs = []
        for sign in (1, -1):
            noise = floor * (rng.standard_normal(m) + 1j * rng.standard_normal(m))
            jobs.append(h1 + sign * h2 + noise)
        scale = 2**14 / max(np.max(np.abs(j)) for j in jobs)
        ys = [np.round(j.real * scale) + 1j * np.round(j.imag * scale) for j in jobs]
        power = np.maximum(np.abs(ys[0]) ** 2, np.abs(ys[1]) ** 2)
        strong = [t for t in range(m) if power[t] >= power.max() * 10 ** (-12 / 10)]
        # the SISO midpoint rule over the taps of both jobs, at a spacing of 2 Dx
        spacing = 2 * args.dx
        shift = args.log2n - log2m
        lower = ((args.wadv * spacing) >> shift) - m // 2
        base = (lower // m) * m
        signed = [t + base if t >= lower - base else t + base + m for t in strong]
        total = min(signed) + max(signed)
        mag = ((abs(total) << shift) + spacing) // (2 * spacing)
        delay = -mag if total < 0 else mag
        if trk_en and not freeze and abs(delay - args.wadv) > 1:
            expect.append(woff + delay - args.wadv)
        for part, y in enumerate(ys):
            symbols.append(Symbol(labels=np.arange(m) + part * m, y=y, sym=len(symbols) // 2,
                                  woff=woff, cir=1, log2m=log2m, trk_en=trk_en, freeze=freeze))
    return symbols, expect, n


def midpoint_delay(args, ys, m, log2m, spacing):
    """Section 3.8 on the taps of one job or of a MISO pair: the first and
    last tap within 12 dB of the peak, read from half a job before the
    centre tap, and their midpoint in samples at a tap spacing of
    `spacing` carriers."""
    power = np.max([np.abs(y) ** 2 for y in ys], axis=0)
    strong = [t for t in range(m) if power[t] >= power.max() * 10 ** (-12 / 10)]
    shift = args.log2n - log2m
    lower = ((args.wadv * spacing) >> shift) - m // 2
    base = (lower // m) * m
    signed = [t + base if t >= lower - base else t + base + m for t in strong]
    total = min(signed) + max(signed)
    mag = ((abs(total) << shift) + spacing) // (2 * spacing)
    return -mag if total < 0 else mag


def cir_taps(args, rng, m, paths, spacing, other=None):
    """Impulse-response jobs for paths given as (delay in samples, power dB),
    at M taps of `spacing` carriers. With other (the second transmitter's
    paths) a MISO pair: the even class h1 + h2, then the odd class h1 - h2."""
    n = 2**args.log2n

    def response(entries):
        h = np.zeros(m, complex)
        for delay, db in entries:
            h[int(round(delay * spacing * m / n)) % m] += 10 ** (db / 20) * np.exp(2j * math.pi * rng.random())
        return h

    h1 = response(paths)
    if other is None:
        jobs = [h1]
    else:
        h2 = response(other)
        jobs = [h1 + h2, h1 - h2]
    floor = 10 ** (-35 / 20) / math.sqrt(2)
    jobs = [j + floor * (rng.standard_normal(m) + 1j * rng.standard_normal(m)) for j in jobs]
    scale = 2**14 / max(np.max(np.abs(j)) for j in jobs)
    return [np.round(j.real * scale) + 1j * np.round(j.imag * scale) for j in jobs]


def mode_probe(args, rng):
    """Window probes of T2 acquisition frames. Each probe is a P2 data job
    tagged as a probe followed by its impulse-response job, whose taps lie
    at the P2 pilot spacing. A data impulse-response job at Dx is included,
    which must be placed as before and report no probe."""
    ktot = bol_tables.k_total(args.log2n)
    pairs = 2 if args.miso else 1
    p2_spacing = pairs * args.p2dx
    dx_spacing = pairs * args.dx

    def job_log2(spacing):
        columns = -(-ktot // spacing)
        return max(9, (-(-columns // pairs) - 1).bit_length())

    log2m_p2 = job_log2(args.p2dx)
    log2m_dx = job_log2(args.dx)
    echo = [(args.wadv + 2, 0.0), (args.wadv + 42, -6.0)]

    def pair(move, half, db=0.0):
        return [(args.wadv + move - half, 0.0), (args.wadv + move + half, db)]

    # (frame, restart, offset of the probe data job, P2 job before it, CIR kind,
    #  paths, trk_en, freeze, woff)
    if args.fold:
        # A 0 dB pair 120 samples apart with the window 43 samples late, whose
        # first path lies beyond half a P2DX 6 job, then moves about the fold
        # bound, a data job whose move exceeds it, and probe moves either side
        # of N_G / 16.
        cases = [
            (1, 1, 0, None, "probe", [(-39, 0.0), (81, 0.0)], 1, 0, 0),
            (2, 1, 0, None, "probe", pair(20, 60), 1, 0, 3),
            (3, 1, 0, None, "probe", pair(23, 60), 1, 0, -2),
            (4, 1, 0, None, "probe", pair(-23, 40, -6.0), 1, 0, 1),
            (5, 0, None, None, "data", pair(40, 30), 1, 0, 4),
            (6, 1, 0, None, "probe", pair(6, 40), 1, 0, 2),
            (7, 1, 0, None, "probe", pair(-12, 40), 1, 0, 0),
        ]
    else:
        cases = [
            (1, 1, 0, None, "probe", echo, 1, 0, 0),
            (2, 0, 0, None, "probe", echo, 0, 0, 5),
            (3, 0, 0, None, "probe", echo, 1, 1, 5),
            (4, 1, 1, None, "probe", echo, 1, 0, -3),
            (6, 1, 0, 1, "probe", echo, 1, 0, 7),
            (7, 0, None, None, "data", echo, 1, 0, -4),
            (8, 1, 0, None, "probe", [(args.wadv - 20, 0.0), (args.wadv + 20, -6.0)], 1, 0, 2),
        ]
    plan_all, cirs = [], []
    expect_w, expect_d, expect_p = [], [], []
    for frame, restart, offset, before, kind, paths, trk_en, freeze, woff in cases:
        data = []
        if before is not None:
            # a P2 job of the frame before, whose integer correction precedes the probe
            data.append(dict(sym=0, frm=frame - 1, woff=woff, alpha=0.2, tau=0.0, offset=before, cp_en=1,
                             restart=restart, trk_en=1))
            expect_p.append((1, before))
            restart = 0
        if offset is not None:
            data.append(dict(sym=0, frm=frame, woff=woff, alpha=0.5, tau=0.0, offset=offset, cp_en=1,
                             restart=restart, trk_en=trk_en, freeze=freeze, probe=True))
            if before is None:
                expect_p.append((1, offset))
        probe = kind == "probe"
        log2m = log2m_p2 if probe else log2m_dx
        spacing = p2_spacing if probe else dx_spacing
        m = 2**log2m
        other = [(paths[0][0], -3.0)] if args.miso else None
        ys = cir_taps(args, rng, m, paths, spacing, other)
        delay = midpoint_delay(args, ys, m, log2m, spacing)
        moved = offset not in (None, 0)
        # a probe moves the window by no more than N / (2 S) - N_G / 2
        folded = probe and spacing * (2 * abs(delay - args.wadv) + args.found_len) > 2**args.log2n
        bound = ("beyond the probe bound" if folded else "within the probe bound") if probe else "no bound"
        # and only by more than N_G / 16
        small = probe and 16 * abs(delay - args.wadv) <= args.found_len
        print(f"FIGURE trk {args.name} frame {frame} {kind} move {delay - args.wadv}, {bound}"
              f"{', within N_G / 16' if small else ''}")
        if trk_en and not freeze and not moved and not folded and not small and abs(delay - args.wadv) > 1:
            expect_w.append((woff + delay - args.wadv, frame))
        if probe:
            expect_d.append(frame)
        jobs = [Symbol(labels=np.arange(m) + part * m, y=y, sym=0, frm=frame, woff=woff, cir=1, log2m=log2m,
                       trk_en=trk_en, freeze=freeze, probe=probe) for part, y in enumerate(ys)]
        plan_all.append((data, jobs))
    symbols = []
    for data, jobs in plan_all:
        if data:
            built, _, _ = make_symbols(args, rng, [dict(d, p2=True) for d in data])
            symbols += built
        symbols += jobs
    jobs_in = sum(len(data) for data, _ in plan_all)
    probes_in = sum(1 for data, _ in plan_all for d in data if d.get("probe"))
    return symbols, ktot, dict(w=expect_w, d=expect_d, p=expect_p, e=jobs_in, e_probe=probes_in)


def mode_probe_sweep(args, rng):
    """Probes followed by their P2 jobs, every data job with a CP check that
    fails: two candidates of equal metric, as bins of labels 0 and 1 modulo
    P2DX carry the same power. The P2 job of a probe that took part in the
    check takes none, other P2 jobs do."""
    ktot = bol_tables.k_total(args.log2n)
    log2m = max(9, (-(-ktot // args.p2dx) - 1).bit_length())
    m = 2**log2m
    echo = [(args.wadv + 2, 0.0), (args.wadv + 30, -6.0)]
    # (frame, restart, data jobs as (symbol, probe, cp_en), result expected of each)
    groups = [
        (1, 1, [(0, True, 1), (0, False, 1), (1, False, 1)], [True, False, True]),
        (2, 1, [(0, True, 0), (0, False, 1)], [False, True]),
        (3, 1, [(0, True, 1), (1, False, 1)], [True, True]),
    ]
    symbols, expect_results, kinds = [], 0, []
    for frame, restart, jobs, results in groups:
        for index, (sym, probe, cp_en) in enumerate(jobs):
            built, _, _ = make_symbols(args, rng, [dict(sym=sym, frm=frame, woff=0, alpha=0.3, tau=0.0, offset=0,
                                                        cp_en=cp_en, trk_en=1, restart=int(restart and index == 0),
                                                        probe=probe, p2=True)])
            s = built[0]
            s.y = np.where(s.labels % args.p2dx == args.p2dx - 1, 1000.0, 3000.0) + 0j
            symbols.append(s)
            kinds.append((frame, sym, probe))
            if probe:
                ys = cir_taps(args, rng, m, echo, args.p2dx)
                symbols += [Symbol(labels=np.arange(m), y=y, sym=sym, frm=frame, woff=0, cir=1, log2m=log2m,
                                   trk_en=1, cp_en=1, probe=True) for y in ys]
        expect_results += sum(results)
    return symbols, ktot, dict(results=expect_results, kinds=kinds, frames=[g[0] for g in groups])


def check_probe_sweep(args, rows, expect, failures):
    got = [(r[1], r[2]) for r in rows["P"]]
    print(f"FIGURE trk {args.name} CP results (ok, offset) {got}, expected {expect['results']} failed sweeps")
    if len(got) != expect["results"] or any(ok for ok, _ in got):
        failures.append(f"CP results {got}, expected {expect['results']} failed sweeps")
    done = [r[1] for r in rows["D"]]
    if done != expect["frames"]:
        failures.append(f"probe done frames {done}, expected {expect['frames']}")
    est = rows["E"]
    print(f"FIGURE trk {args.name} CPE results {len(est)}, expected {len(expect['kinds'])}")
    if len(est) != len(expect["kinds"]):
        failures.append(f"{len(est)} CPE results, expected {len(expect['kinds'])}")
        return
    # the P2 job after the probe is the previous symbol of the next pair
    kinds = expect["kinds"]
    for r, (frame, sym, probe), before in zip(est, kinds, [None] + kinds[:-1]):
        paired = before is not None and before[0] == frame and not before[2] and not probe
        if r[10] != int(paired):
            failures.append(f"frame {frame} symbol {sym}: trk_col_valid {r[10]}, expected {int(paired)}")


def check_probe(args, rows, expect, failures):
    got_w = [(r[1], r[2]) for r in rows["W"]]
    got_d = [r[1] for r in rows["D"]]
    got_p = [(r[1], r[2]) for r in rows["P"]]
    print(f"FIGURE trk {args.name} window requests (offset, frame) {got_w}, expected {expect['w']}")
    print(f"FIGURE trk {args.name} probe done frames {got_d}, expected {expect['d']}")
    print(f"FIGURE trk {args.name} CP results (ok, offset) {got_p}, expected {expect['p']}")
    if got_w != expect["w"]:
        failures.append(f"window requests {got_w}, expected {expect['w']}")
    if got_d != expect["d"]:
        failures.append(f"probe done frames {got_d}, expected {expect['d']}")
    if got_p != expect["p"]:
        failures.append(f"CP results {got_p}, expected {expect['p']}")
    # a probe's request is followed by its done pulse in the next cycle
    done_at = dict((r[0], r[1]) for r in rows["D"])
    for cycle, _, frame in rows["W"]:
        if frame in expect["d"] and done_at.get(cycle + 1) != frame:
            failures.append(f"request of probe frame {frame} at cycle {cycle} without done the cycle after")
    # every data job reports its CPE, a probe with the sum unchanged and no CP products
    est = rows["E"]
    restarts = [r[0] for r in rows["R"]]
    previous = None
    for r in est:
        if previous is not None and any(previous[0] < c < r[0] for c in restarts):
            previous = None
        if r[11] == STYPE_PROBE:
            if r[10] != 0:
                failures.append(f"probe at cycle {r[0]} gave trk_col_valid")
            if previous is None and r[2] != 0:
                failures.append(f"probe at cycle {r[0]} moved the sum to {r[2]} after a restart")
            if previous is not None and (r[2] != previous[2] or r[3:7] != previous[3:7]):
                failures.append(f"probe result {r[2:7]} moved the sum or status from {previous[2:7]}")
        previous = r
    probes = sum(1 for r in est if r[11] == STYPE_PROBE)
    print(f"FIGURE trk {args.name} CPE results {len(est)}, of probes {probes}, "
          f"expected {expect['e']} and {expect['e_probe']}")
    if len(est) != expect["e"] or probes != expect["e_probe"]:
        failures.append(f"{len(est)} CPE results, {probes} of probes, expected {expect['e']} and "
                        f"{expect['e_probe']}")


def check_probe_pair(args, rows, plain, failures):
    """The run with a probe against the run of the same symbols without it."""
    probe_rows = [r for r in rows["E"] if r[11] == STYPE_PROBE]
    rest = [r for r in rows["E"] if r[11] != STYPE_PROBE]
    if len(probe_rows) != 1:
        failures.append(f"{len(probe_rows)} CPE results of the probe, expected 1")
    else:
        index = rows["E"].index(probe_rows[0])
        before = rows["E"][index - 1] if index else None
        if probe_rows[0][10] != 0:
            failures.append("probe gave trk_col_valid")
        if before is not None and probe_rows[0][2:10] != before[2:10]:
            failures.append(f"probe result {probe_rows[0][2:10]} differs from the one before {before[2:10]}")
    same = [a[1:] == b[1:] for a, b in zip(rest, plain["E"])]
    print(f"FIGURE trk {args.name} results equal to the run without the probe: {sum(same)} of {len(plain['E'])}")
    if len(rest) != len(plain["E"]) or not all(same):
        failures.append("results with the probe differ from those without it")


def mode_pull(args, rng):
    """Two acquisitions with a fractional carrier offset of args.frac carriers.

    The CP check runs on the first two symbols of each. The second
    acquisition starts two carriers off, and its later symbols are built
    without that offset, as if the integer correction had reached them.
    With args.pull_move the window of the first acquisition moves by that
    many samples at symbol 1, inside the pair that the pull-in would take."""
    n = 2**args.log2n
    gi = int(round(args.guard * n))
    step = TWO_PI * args.frac * (n + gi) / n
    plan = []
    for run, first_offset in enumerate((0, 2)):
        for i in range(PULL_SYMBOLS):
            sym = PULL_SYMBOLS * run + i
            woff = args.pull_move if run == 0 and i >= 1 else 0
            plan.append(dict(sym=sym, frm=run, woff=woff, alpha=step * i, tau=args.drift * i,
                             offset=first_offset if i < 2 else 0, cp_en=int(i < 2),
                             restart=int(i == 0), gi=gi, leak=args.frac))
    return make_symbols(args, rng, plan)


def check_pull(args, rows, failures):
    """The pull-in against its own arithmetic on the reported CPE step, and
    against the applied offset."""
    n = 2**args.log2n
    gi = int(round(args.guard * n))
    spacing = args.p1sp >> (args.log2n - 10)
    factor = (1 << (16 + args.log2n)) // (n + gi)
    step = TWO_PI * args.frac * (n + gi) / n
    cps = bol_tables.cp_positions(args.log2n)
    cent = int(cps.sum()) // len(cps)
    est = rows["E"]
    if len(est) != 2 * PULL_SYMBOLS:
        failures.append(f"{len(est)} results for {2 * PULL_SYMBOLS} symbols")
        return
    cp = [(r[1], r[2]) for r in rows["P"]]
    print(f"FIGURE trk pull CP results {cp}")
    for run, integer in enumerate((0, 2)):
        part = est[PULL_SYMBOLS * run:PULL_SYMBOLS * (run + 1)]
        base = integer * spacing
        moved = [i for i in range(PULL_SYMBOLS) if part[i][7] != (part[i - 1][7] if i else 0)]
        steps = [i for i in moved if part[i][7] != base]
        if integer and base not in [r[7] for r in part]:
            failures.append(f"acquisition {run}: integer correction {base} not seen")
        if not steps:
            failures.append(f"acquisition {run}: no pull-in")
            continue
        i = steps[0]
        phi16 = part[i][3]
        theta_c = (phi16 * factor) >> 16
        # a step on the far side of the CP power lean is moved by one period
        moved = [min(max(theta_c + sign * factor, -2**15), 2**15 - 1) for sign in (1, -1)]
        candidates = [base + ((t * spacing) >> 16) for t in [theta_c] + moved]
        got = part[i][7]
        expect = got if got in candidates else candidates[0]
        applied = (got - base) / spacing
        # The stimulus refers the timing slope to label 0, so the CP centroid
        # also turns by the drift, which is known only modulo a turn. Without
        # drift the applied step is taken as it is, beyond half a turn too.
        turn = step - TWO_PI * cent * args.drift / n
        if args.drift:
            turn = wrap(turn)
        truth = turn / TWO_PI * n / (n + gi)
        print(f"FIGURE trk pull acquisition {run}: symbol {i}, correction {applied:+.4f} carriers "
              f"for {truth:+.4f} applied, integer {integer}, output {got} expected {expect}")
        if got != expect:
            failures.append(f"acquisition {run}: output {got}, expected {expect}")
        if abs(applied - truth) > 0.02:
            failures.append(f"acquisition {run}: correction {applied:+.4f} for {truth:+.4f}")
        # The pair that ended the sweep, or after an integer correction the
        # second pair with products (symbol 2 may have none). A first pair
        # without slope prediction is passed over at high drift.
        first = 1 if args.drift * 2**15 / n < 0.5 else 2
        # a pair across a window move is passed over
        if integer == 0 and args.pull_move and first == 1:
            first = 2
        want = (first,) if integer == 0 else (3, 4)
        if i not in want:
            failures.append(f"acquisition {run}: pull-in at symbol {i}, expected {want}")
        if any(r[7] != got for r in part[i:]):
            failures.append(f"acquisition {run}: output moved after the pull-in")


def mode_pull_ring(args, rng):
    """An integer correction, then symbols taken from the ring that were
    derotated before it, then live symbols. The residual args.frac lies past
    half a carrier, so the check corrects by one carrier. With args.gic the
    guard correlation of the same residual is given as well."""
    n = 2**args.log2n
    gi = int(round(args.guard * n))
    integer = int(round(args.frac))
    after = args.frac - integer
    plan = []
    alpha = 0.0
    for i in range(RING_SYMBOLS + LIVE_SYMBOLS + 1):
        live = i > RING_SYMBOLS
        resid = after if live else args.frac
        if i:
            alpha += TWO_PI * resid * (n + gi) / n
        plan.append(dict(sym=i, frm=0, woff=0, alpha=alpha, tau=0.0,
                         offset=0 if live else integer, cp_en=int(i == 0), restart=int(i == 0),
                         gi=gi, leak=after, age=0 if live else RING_AGE))
    symbols, ktot, cps = make_symbols(args, rng, plan)
    gic = [gic_beats(args, rng, args.frac)[0]] if args.gic else None
    return symbols, ktot, cps, gic


def check_pull_ring(args, rows, failures):
    spacing = args.p1sp >> (args.log2n - 10)
    integer = int(round(args.frac))
    est = rows["E"]
    cp = [(r[1], r[2]) for r in rows["P"]]
    print(f"FIGURE trk pull_ring CP results {cp}")
    # with the guard correlation any integer next to the residual will do
    allowed = (integer, integer + (1 if args.frac > integer else -1)) if args.gic else (integer,)
    if not cp or cp[0][0] != 1 or cp[0][1] not in allowed:
        failures.append(f"CP result {cp}, expected an ok offset in {allowed}")
        return
    # The stimulus does not follow the correction, so another integer than
    # the one it assumed moves the expected output by the difference.
    expect = args.frac + cp[0][1] - integer
    base = cp[0][1] * spacing
    moved = [i for i, r in enumerate(est) if r[7] not in (0, base)]
    if not moved:
        failures.append("no pull-in")
        return
    i = moved[0]
    applied = est[i][7] / spacing
    print(f"FIGURE trk pull_ring pull-in at symbol {est[i][1]}, correction {applied:+.4f} carriers "
          f"for {expect:+.4f} expected ({args.frac:+.4f} applied, integer {cp[0][1]}), "
          f"first live symbol {RING_SYMBOLS + 1}")
    if cp[0][1] != 0 and est[i][1] < RING_SYMBOLS + 2:
        failures.append(f"pull-in at symbol {est[i][1]} on a pair taken from the ring")
    if rows["T"]:
        failures.append(f"carrier step reported to the ring without a beat at the guard found: {rows['T']}")
    if abs(applied - expect) > 0.02:
        failures.append(f"correction {applied:+.4f} for {expect:+.4f}")
    if any(r[7] != est[i][7] for r in est[i:]):
        failures.append("output moved after the pull-in")


def gic_mag(z):
    """The magnitude approximation of the guard metric and the unit's gate."""
    hi = np.maximum(np.abs(z.real), np.abs(z.imag))
    lo = np.minimum(np.abs(z.real), np.abs(z.imag))
    return np.where(lo / 2 > hi / 8, hi - hi / 8 + lo / 2, hi)


def gic_signal(args, rng, total):
    """Baseband of CP-OFDM symbols. With a sampling offset the symbols are
    built on K active carriers, oversampled by GIC_OVER and read at the
    drifting sample instants by linear interpolation."""
    n = 2**args.log2n
    ng = int(round(args.guard * n))
    if not args.ppm:
        symbols = -(-total // (n + ng))
        data = (rng.standard_normal((symbols, n)) + 1j * rng.standard_normal((symbols, n))) / math.sqrt(2)
        return np.concatenate([np.concatenate([d[-ng:], d]) for d in data])[:total]
    eps = args.ppm * 1e-6
    t = np.arange(total) * (1 + eps) + rng.uniform(0, 1)
    sym = np.floor(t / (n + ng)).astype(int)
    pos = np.mod(t - sym * (n + ng) - ng, n) * GIC_OVER
    k_act = bol_tables.k_total(args.log2n)
    out = np.zeros(total, complex)
    for s in range(sym.max() + 1):
        spec = np.zeros(n * GIC_OVER, complex)
        bins = np.arange(k_act) - (k_act - 1) // 2
        spec[bins] = (rng.standard_normal(k_act) + 1j * rng.standard_normal(k_act)) / math.sqrt(2)
        wave = np.fft.ifft(spec) * n * GIC_OVER / math.sqrt(k_act)
        sel = sym == s
        lo = np.floor(pos[sel]).astype(int)
        frac = pos[sel] - lo
        out[sel] = wave[lo % len(wave)] * (1 - frac) + wave[(lo + 1) % len(wave)] * frac
    return out


def gic_beats(args, rng, resid):
    """Guard correlation beats of one hypothesis, as the guard metric forms
    them: {valid, full, hypothesis 0, sidx, e, im, re}. Each beat carries the
    sum at the lag of its sample (N - 2 to N + 2) whose magnitude is largest,
    and the energy at lag N. The samples before the first beat carry another
    quarter carrier, as P1 search does, which the skip removes."""
    n = 2**args.log2n
    ng = int(round(args.guard * n))
    first = n + ng
    count = (GIC_PERIODS + 1) * (n + ng)
    total = first + count
    x = gic_signal(args, rng, total)
    t = np.arange(total)
    early = t < first
    x = x * np.exp(2j * np.pi * (resid + 0.25 * early) * t / n)
    x += 10 ** (-args.snr / 20) / math.sqrt(2) * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    x = np.clip(np.round(x.real * 300), -2047, 2047) + 1j * np.clip(np.round(x.imag * 300), -2047, 2047)
    idx = np.arange(first, total)

    def window(values):
        cum = np.concatenate([[0], np.cumsum(values)])
        return cum[idx + 1] - cum[idx + 1 - ng]

    energy = np.zeros(total)
    energy[n:] = np.abs(x[n:]) ** 2 + np.abs(x[:-n]) ** 2
    e = window(energy)
    # the guard metric searches around N at 16K and 32K only
    span = GIC_SPAN if args.log2n >= 14 else 0
    sums = []
    for lag in range(n - span, n + span + 1):
        prod = np.zeros(total, complex)
        prod[lag:] = x[lag:] * np.conj(x[:-lag])
        sums.append(window(prod))
    sums = np.array(sums)
    best = np.argmax(gic_mag(sums), axis=0)
    z = sums[best, np.arange(len(idx))]
    words = []
    mask = (1 << 40) - 1
    for sidx, zv, ev in zip(idx.tolist(), z.tolist(), e.tolist()):
        re, im, en = int(round(zv.real)), int(round(zv.imag)), int(round(ev))
        words.append((re & mask) | (im & mask) << 40 | (en & mask) << 80 | sidx << 120 | 3 << 155)
    # float estimate over the beats that the unit takes
    take = ((idx - first) >= n + ng) & (gic_mag(z) >= e / 4)
    angle = np.angle(np.sum(z[take])) / TWO_PI
    print(f"FIGURE trk gifrac beats taken {int(take.sum())} of {len(idx)}, "
          f"lags {np.bincount(best, minlength=2 * span + 1).tolist()} (N - {span} up)")
    return words, angle


def mode_gifrac(args, rng):
    """Acquisitions with one P2 symbol and one data symbol of an acquisition
    bank. Residuals are given in carriers. The step is made when the guard is
    found, and bol_gi rotates the P2 symbol read from the ring by it, so the
    symbol reaches the unit with the residual less the float angle of the
    guard correlation, which the unit's own angle matches within 0.002."""
    plan, blocks, truth = [], [], []
    for run, resid in enumerate(args.residuals):
        words, angle = gic_beats(args, rng, resid)
        left = resid - angle
        integer = int(round(left))
        frac = left - integer
        blocks.append(words)
        truth.append((resid, angle))
        for i in range(2):
            plan.append(dict(sym=i, frm=run, woff=0, alpha=0.3 * i, tau=0.0, offset=integer,
                             cp_en=int(i == 0), restart=int(i == 0), leak=frac, p2=(i == 0),
                             gi=int(round(args.guard * 2**args.log2n)),
                             age=RING_AGE if i == 0 else 0))
    symbols, ktot, cps = make_symbols(args, rng, plan)
    return symbols, ktot, cps, blocks, truth


def check_gifrac(args, rows, truth, failures):
    spacing = args.p1sp >> (args.log2n - 10)
    est = rows["E"]
    cp = [(r[1], r[2]) for r in rows["P"]]
    print(f"FIGURE trk gifrac CP results {cp}")
    if len(est) != 2 * len(truth):
        failures.append(f"{len(est)} results for {2 * len(truth)} symbols")
        return
    steps = rows["T"]
    if len(steps) != len(truth):
        failures.append(f"{len(steps)} carrier steps reported to the ring for {len(truth)} acquisitions")
        return
    starts = [r[0] for r in rows["R"]]
    worst = 0.0
    for run, (resid, angle) in enumerate(truth):
        got = est[2 * run + 1][7] / spacing
        worst = max(worst, abs(got - resid))
        cycle, sidx, step, log2n = steps[run]
        sidx = sidx - (1 << 32) if sidx >= 1 << 31 else sidx
        print(f"FIGURE trk gifrac acquisition {run}: correction {got:+.4f} carriers for {resid:+.4f} "
              f"applied, guard correlation angle {angle:+.4f} carriers (float), CP result {cp[run]}, "
              f"ring step {step / 65536:+.4f} carriers from sample {sidx} at cycle {cycle}")
        if abs(got - resid) > 0.01:
            failures.append(f"acquisition {run}: correction {got:+.4f} for {resid:+.4f}")
        # the ring step is the fraction applied, the CP check adds the integer
        if abs(step / 65536 - angle) > 0.002:
            failures.append(f"acquisition {run}: ring step {step / 65536:+.4f} for angle {angle:+.4f}")
        if abs(got - cp[run][1] - step / 65536) > 0.0005:
            failures.append(f"acquisition {run}: ring step {step / 65536:+.4f} against the correction "
                            f"{got:+.4f} less the integer {cp[run][1]}")
        if log2n != args.log2n:
            failures.append(f"acquisition {run}: ring step size {log2n}")
        # ring_widx is the cycle count in the testbench; the index is read one
        # cycle before the pulse is logged, plus the 64-sample margin
        if sidx - cycle != 63:
            failures.append(f"acquisition {run}: step index {sidx} at cycle {cycle}")
        first_sym = [r[0] for r in est if r[0] > starts[run]]
        if run + 1 < len(starts) and not starts[run] < cycle < starts[run + 1]:
            failures.append(f"acquisition {run}: ring step at cycle {cycle} outside its acquisition")
        if first_sym and cycle > first_sym[0]:
            failures.append(f"acquisition {run}: ring step after the first symbol result")
    print(f"FIGURE trk gifrac largest error {worst:.4f} carriers (target 0.01)")


def mode_refine(args, rng):
    """Acquisitions with the guard correlation of args.frac carriers, after
    whose step the P2 symbols carry the residual given in args.residuals, one
    acquisition each, as an error of the angle would leave it."""
    n = 2**args.log2n
    gi = int(round(args.guard * n))
    plan, blocks = [], []
    for run, left in enumerate(args.residuals):
        blocks.append(gic_beats(args, rng, args.frac)[0])
        alpha = 0.0
        for i in range(REFINE_SYMBOLS):
            if i:
                alpha += TWO_PI * left * (n + gi) / n
            plan.append(dict(sym=i, frm=run, woff=0, alpha=alpha, tau=0.0, offset=0,
                             cp_en=int(i == 0), restart=int(i == 0), gi=gi, leak=left))
    symbols, ktot, cps = make_symbols(args, rng, plan)
    return symbols, ktot, cps, blocks


def check_refine(args, rows, failures):
    """The word less the ring step and the integer against the residual,
    or against zero where the residual lies beyond the bound."""
    spacing = args.p1sp >> (args.log2n - 10)
    est = rows["E"]
    steps = rows["T"]
    cp = [(r[1], r[2]) for r in rows["P"]]
    runs = len(args.residuals)
    print(f"FIGURE trk refine CP results {cp}")
    if len(est) != REFINE_SYMBOLS * runs or len(steps) != runs or len(cp) < runs:
        failures.append(f"{len(est)} results, {len(steps)} ring steps and {len(cp)} CP results "
                        f"for {runs} acquisitions")
        return
    for run, left in enumerate(args.residuals):
        part = est[REFINE_SYMBOLS * run:REFINE_SYMBOLS * (run + 1)]
        step = steps[run][2] / 65536
        integer = cp[run][1]
        words = [r[7] / spacing - integer - step for r in part]
        expect = left if abs(left) < REFINE_MAX else 0.0
        moved = [i for i in range(1, REFINE_SYMBOLS) if part[i][7] != part[i - 1][7]]
        got = words[-1]
        print(f"FIGURE trk refine acquisition {run}: ring step {step:+.4f} carriers, integer {integer}, "
              f"word less both {got:+.5f} carriers for a residual of {left:+.4f} (expected {expect:+.5f}), "
              f"word moved at symbols {moved}")
        if cp[run][0] != 1:
            failures.append(f"acquisition {run}: CP result {cp[run]}")
        if abs(got - expect) > 0.0005:
            failures.append(f"acquisition {run}: word {got:+.5f} less step and integer for {expect:+.5f}")
        if expect and len(moved) != 1:
            failures.append(f"acquisition {run}: word moved at symbols {moved}, expected one refinement")


def timpull_plan(args, angle, rows):
    """The frames of a T2 1K acquisition with two P2 symbols a frame: the
    step at the guard found, the frame of the CP result, one more
    acquisition frame, then the first locked frame with four data symbols
    and its closing symbol. Acquisition data symbols carry no pilot set, and
    they and the closing symbol are sent on another channel's tag, so they
    take the time of their unload and give no products.

    The sampling offset and the carrier residual follow the words of the
    previous pass: a symbol result takes effect two symbol periods after the
    start of its symbol, when that symbol has been sampled and unloaded."""
    n = 2**args.log2n
    gi = int(round(args.guard * n))
    spacing = args.p1sp >> (args.log2n - 10)
    period = TIM_NP2 + TIM_LDATA + TIM_P1_SAMPLES / (n + gi)
    # every window started one symbol period before its unload
    age = -(-(n + gi) // 64)
    places = []
    for frame in range(TIM_ACQ_FRAMES + 1):
        for i in range(TIM_NP2 + TIM_LDATA):
            real = i < TIM_NP2 or (frame == TIM_ACQ_FRAMES and i < TIM_NP2 + TIM_LDATA - 1)
            places.append((frame, i, frame * period + i, real))
    real_pos = [pos for _, _, pos, real in places if real]
    if rows:
        frq0 = rows[0][7]
        changes = [(pos + 2, r[7], r[8]) for pos, r in zip(real_pos, rows)]
    else:
        frq0 = int(round(angle * spacing))
        changes = []

    def word_at(t):
        frq, tim = frq0, 0
        for start, f, w in changes:
            if start <= t:
                frq, tim = f, w
        return frq, tim

    def rates(t):
        frq, tim = word_at(t)
        return args.frac - frq / spacing, args.ppm - tim / args.nomt * 1e6

    def integral(t):
        cuts = sorted({0.0, t} | {c[0] for c in changes if c[0] < t})
        carrier = sampling = 0.0
        for lo, hi in zip(cuts, cuts[1:]):
            resid, ppm = rates(lo)
            carrier += resid * (hi - lo)
            sampling += ppm * (hi - lo)
        return carrier, sampling

    plan = []
    for frame, i, pos, real in places:
        carrier, sampling = integral(pos)
        first = frame == 0 and i == 0
        plan.append(dict(sym=i, frm=frame, woff=0, alpha=TWO_PI * carrier * (n + gi) / n,
                         tau=sampling * 1e-6 * (n + gi), offset=0, cp_en=int(first), restart=int(first),
                         trk_en=int(not first), gi=gi, leak=rates(pos)[0], p2=(i < TIM_NP2),
                         other=int(not real), age=age, pos=pos, tau_centre=True))
    return plan, rates


def run_timpull(args, build):
    """Runs the acquisition again with the words of the last run until the
    words repeat, so the stimulus follows the loops as the front end would."""
    rows, history = None, []
    for _ in range(TIM_PASSES):
        rng = np.random.default_rng(args.seed)
        words, angle = gic_beats(args, rng, args.frac)
        plan, rates = timpull_plan(args, angle, rows["E"] if rows else None)
        symbols, ktot, _ = make_symbols(args, rng, plan)
        rows = run_sim(args, symbols, ktot, build, [words])
        if rows is None:
            return None, None, None
        key = [(r[7], r[8]) for r in rows["E"]]
        if history and key == history[-1]:
            return rows, [s for s in symbols if not s.other], rates
        history.append(key)
    print(f"ERROR words still moving after {TIM_PASSES} passes")
    return None, None, None


def check_timpull(args, rows, symbols, rates, failures):
    """The sampling offset left by the timing word on every data symbol of
    the first locked frame. At the limit the carrier interference is -61 dB
    at 1K, 15 dB below the noiseless data MER of t2_mer_noiseless_1k."""
    est = rows["E"]
    if len(est) != len(symbols):
        failures.append(f"{len(est)} results for {len(symbols)} symbols")
        return
    print("FIGURE trk timpull timing word after each symbol, ppm: "
          + ", ".join(f"{'P2' if s.p2 else 'D'}{s.sym}/{s.frm} {r[8] / args.nomt * 1e6:+.2f}"
                      for s, r in zip(symbols, est)))
    # The first step alone, from the first pair, against the applied offset
    # and against the float estimator on the same bins. In a T2 1K
    # acquisition the first locked frame's data can be windowed before the
    # second step takes effect, so this step must meet the target by itself.
    n = 2**args.log2n
    gi = int(round(args.guard * n))
    ktot = bol_tables.k_total(args.log2n)
    first = est[1][8] / args.nomt * 1e6
    pair = model(args, symbols[:2], ktot, symbols[0].cps)[1]
    floated = -pair["w_meas"] * n / TWO_PI / (n + gi) * 1e6
    # the unit's drift threshold of 8 LSB of the slope argument, in ppm
    allowance = 8 * 2**16 / max(args.cpdist, 1) / 16 * 2**-28 * n / (n + gi) * 1e6
    print(f"FIGURE trk timpull first step from one pair {first:+.2f} ppm, float estimator {floated:+.2f} ppm, "
          f"leaving {abs(args.ppm - first):.2f} ppm of {args.ppm:+.1f} ppm (target {TIM_PPM_MAX:.1f} ppm, "
          f"within {allowance:.2f} ppm of the float estimator)")
    if any(r[8] != 0 for r in est[:1]) or est[1][8] == 0:
        failures.append("the first step was not made on the first pair")
    if abs(args.ppm - first) > TIM_PPM_MAX:
        failures.append(f"first step from one pair leaves {abs(args.ppm - first):.2f} ppm")
    if abs(first - floated) > allowance:
        failures.append(f"first step {first:+.2f} ppm against {floated:+.2f} ppm of the float estimator")

    data = [s for s in symbols if s.frm == TIM_ACQ_FRAMES and not s.p2]
    left = [rates(s.pos + t)[1] for s in data for t in (0.0, 0.999)]
    worst = max(abs(v) for v in left)
    print(f"FIGURE trk timpull sampling offset left on the data symbols of the first locked frame "
          f"at most {worst:.2f} ppm of {args.ppm:+.1f} ppm (target {TIM_PPM_MAX:.1f} ppm, "
          f"SNR {args.snr:.0f} dB)")
    if worst > TIM_PPM_MAX:
        failures.append(f"sampling offset of {worst:.2f} ppm left on a data symbol of the first locked frame")


def mode_collapse(args, rng):
    plan = []
    for i in range(16):
        gain = 0.0 if 7 <= i <= 10 else 1.0
        plan.append(dict(sym=i, frm=0, woff=0, alpha=0.1 * i, tau=args.drift * i, offset=0, gain=gain))
    return make_symbols(args, rng, plan)


def check_collapse(args, results, rows, failures):
    est = rows["E"]
    if len(est) != len(results):
        failures.append(f"{len(est)} results for {len(results)} symbols")
        return
    count, worst, states = 0, 0, []
    for m, r in zip(results, est):
        if m["ok"]:
            rho = min(int(m["rho"] * 256), 255)
            worst = max(worst, abs(rho - r[6]))
            count = count + 1 if rho < args.cpcol else 0
        expect = int(count >= 4)
        states.append(r[9])
        if r[9] != expect:
            failures.append(f"symbol {m['sym']}: collapse {r[9]}, expected {expect}")
    print(f"FIGURE trk CP correlation vs model largest difference {worst} LSB of 1/256 (target 4)")
    print(f"FIGURE trk collapse flag by symbol {states}")
    if worst > 4:
        failures.append("CP correlation differs from the model")
    if 1 not in states:
        failures.append("collapse never raised")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--probe-at", type=int, default=-1,
                        help="est mode: index of a P2 symbol whose probe data job comes before it")
    parser.add_argument("--mode", choices=["est", "loop", "cp", "collapse", "win", "probe", "probe_sweep", "pull",
                                           "pull_ring", "gifrac", "refine", "timpull"], default="est")
    parser.add_argument("--fold", action="store_true",
                        help="probe mode: the cases of the fold bound")
    parser.add_argument("--found-len", type=int, default=0,
                        help="guard length reported found after every restart without a guard correlation")
    parser.add_argument("--dx", type=int, default=3)
    parser.add_argument("--dvbt", action="store_true")
    parser.add_argument("--miso", action="store_true")
    parser.add_argument("--p2dx", type=int, default=0, help="P2 symbols of this pilot spacing")
    parser.add_argument("--p2-symbols", type=int, default=-1,
                        help="with --p2dx, only the first so many symbols are P2 symbols")
    parser.add_argument("--wadv", type=int, default=16)
    parser.add_argument("--log2n", type=int, default=10)
    parser.add_argument("--symbols", type=int, default=10)
    parser.add_argument("--ppm", type=float, default=50.0)
    parser.add_argument("--guard", type=float, default=0.25)
    parser.add_argument("--cfo-step", type=float, default=0.05)
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--cprng", type=int, default=8)
    parser.add_argument("--cpdist", type=int, default=128)
    parser.add_argument("--cpcol", type=int, default=64)
    parser.add_argument("--kp", type=int, default=2)
    parser.add_argument("--ki", type=int, default=4)
    parser.add_argument("--sco-kp", type=int, help="sampling loop gain shift, --kp unless given")
    parser.add_argument("--sco-ki", type=int, help="sampling loop gain shift, --ki unless given")
    parser.add_argument("--p1sp", type=int, default=2**36)
    parser.add_argument("--nomt", type=int, default=45812984490667)
    parser.add_argument("--offsets", type=str, default="0")
    parser.add_argument("--frac", type=float, default=0.4)
    parser.add_argument("--pull-move", type=int, default=0,
                        help="pull mode: window move in samples at symbol 1 of the first acquisition")
    parser.add_argument("--move-centre", action="store_true",
                        help="window moves turn the bins about the centre carrier")
    parser.add_argument("--gic", action="store_true",
                        help="pull_ring mode: guard correlation beats of the residual as well")
    parser.add_argument("--gic-late", action="store_true",
                        help="the guard is found before the first guard correlation beat")
    parser.add_argument("--residuals", type=str, default="0.3,0.6,-0.42",
                        help="gifrac mode: carrier offsets left by P1, one acquisition each")
    parser.add_argument("--residual", type=float, default=0.0,
                        help="cp mode: fractional carrier offset left by P1, in carriers")
    parser.add_argument("--ldata", type=int, default=100,
                        help="CFG_LDATA of both banks, 0 for an acquisition bank")
    parser.add_argument("--cp-list", default="",
                        help="continual-pilot carriers in place of the table set's, comma separated")
    parser.add_argument("--gap", type=int, default=600,
                        help="idle cycles after every symbol, 0 for symbols back to back")
    parser.add_argument("--moves", default="",
                        help="est mode: window moves as index:samples, in place of the move at half")
    parser.add_argument("--p2-at", default="",
                        help="est mode with --p2dx: indices of the P2 symbols, in place of --p2-symbols")
    parser.add_argument("--closing", type=int, default=-1,
                        help="est mode: index of a frame-closing symbol, which has no pilot set")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default="trk")
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--random-init", type=int, default=0)
    args = parser.parse_args()
    args.offsets = [int(v) for v in args.offsets.split(",")]
    args.residuals = [float(v) for v in args.residuals.split(",")]
    args.sco_kp = args.kp if args.sco_kp is None else args.sco_kp
    args.sco_ki = args.ki if args.sco_ki is None else args.sco_ki
    n = 2**args.log2n
    args.drift = args.ppm * 1e-6 * n * (1 + args.guard)
    rng = np.random.default_rng(args.seed)
    build = os.path.join(ROOT, "build", "trk", args.name)
    os.makedirs(build, exist_ok=True)

    if args.mode == "est":
        symbols, ktot, cps = mode_est(args, rng)
    elif args.mode == "loop":
        symbols, ktot, cps = mode_loop(args, rng)
    elif args.mode == "collapse":
        symbols, ktot, cps = mode_collapse(args, rng)
    elif args.mode == "pull":
        symbols, ktot, cps = mode_pull(args, rng)
    elif args.mode == "pull_ring":
        symbols, ktot, cps, gic = mode_pull_ring(args, rng)
    elif args.mode == "gifrac":
        symbols, ktot, cps, gic, truth = mode_gifrac(args, rng)
    elif args.mode == "refine":
        symbols, ktot, cps, gic = mode_refine(args, rng)
    elif args.mode == "timpull":
        symbols = rates = None
    elif args.mode == "win":
        symbols, expect, _ = (mode_win_miso if args.miso else mode_win)(args, rng)
        ktot = bol_tables.k_total(args.log2n)
    elif args.mode == "probe":
        symbols, ktot, expect = mode_probe(args, rng)
    elif args.mode == "probe_sweep":
        symbols, ktot, expect = mode_probe_sweep(args, rng)
    else:
        symbols, ktot, cps = mode_cp(args, rng)
    if args.mode == "timpull":
        rows, symbols, rates = run_timpull(args, build)
    else:
        rows = run_sim(args, symbols, ktot, build, gic if args.mode in ("gifrac", "pull_ring", "refine") else None)
    if rows is None:
        print("ERROR simulation failed")
        return 1
    failures = []
    if rows["X"]:
        failures.append("window request or table ack seen")
    if args.mode == "est" and args.probe_at >= 0:
        plain_symbols = [s for s in symbols if not getattr(s, "probe", False)]
        plain_build = os.path.join(build, "plain")
        os.makedirs(plain_build, exist_ok=True)
        plain = run_sim(args, plain_symbols, ktot, plain_build)
        if plain is None:
            print("ERROR simulation without the probe failed")
            return 1
        check_probe_pair(args, rows, plain, failures)
        rows = dict(rows, E=[r for r in rows["E"] if r[11] != STYPE_PROBE])
        check_estimates(args, model(args, plain_symbols, ktot, cps, rows), rows, failures)
    elif args.mode == "est":
        check_estimates(args, model(args, symbols, ktot, cps, rows), rows, failures)
    elif args.mode == "probe":
        check_probe(args, rows, expect, failures)
    elif args.mode == "probe_sweep":
        check_probe_sweep(args, rows, expect, failures)
    elif args.mode == "loop":
        results = model(args, symbols, ktot, cps, rows)
        args.flags = [dict(trk_en=s.trk_en, freeze=s.freeze, restart=s.restart,
                           reset=int(i > 0 and symbols[i - 1].reset)) for i, s in enumerate(symbols)
                      if not s.reset]
        check_loop(args, results, rows, failures)
        check_estimates(args, results, rows, failures, first_valid=1)
        after = [r for r, m in zip(rows["E"], results) if m["sym"] == 14]
        if after and (after[0][2] != 0 or after[0][7] != 0 or after[0][8] != 0):
            failures.append("restart did not clear the CPE and loop outputs")
        if not rows["Z"] or not rows["R"]:
            failures.append("reset or restart not applied")
    elif args.mode == "win":
        got = [r[1] for r in rows["W"]]
        print(f"FIGURE trk window offsets {got}, expected {expect}")
        if got != expect:
            failures.append(f"window offsets {got}, expected {expect}")
        if rows["E"]:
            failures.append("CPE result from an impulse-response job")
    elif args.mode == "pull":
        check_pull(args, rows, failures)
    elif args.mode == "pull_ring":
        check_pull_ring(args, rows, failures)
    elif args.mode == "gifrac":
        check_gifrac(args, rows, truth, failures)
    elif args.mode == "refine":
        check_refine(args, rows, failures)
    elif args.mode == "timpull":
        check_timpull(args, rows, symbols, rates, failures)
    elif args.mode == "collapse":
        check_collapse(args, model(args, symbols, ktot, cps, rows), rows, failures)
    else:
        found = rows["P"]
        groups = (2 * args.cprng + 16) // 16
        print(f"FIGURE trk CP check range {args.cprng}: {len(found)} results, "
              f"{groups} symbols a sweep, offsets {args.offsets}")
        got = [(r[1], r[2]) for r in found]
        expect = args.offsets
        seen = []
        for ok, off in got:
            seen.append(off if ok else None)
        print(f"FIGURE trk CP check results {seen}")
        none_set = not args.dvbt and not args.p2dx and args.ldata == 0
        if none_set:
            # data symbols of an acquisition bank carry no pilot set
            if seen:
                failures.append(f"CP check results {seen} from symbols without a pilot set")
        elif len(seen) < len(expect) or any(s is None for s in seen):
            failures.append(f"CP check results {seen} for offsets {expect}")
        else:
            for o in expect:
                if o not in seen:
                    failures.append(f"offset {o} not found")
            if any(s not in expect for s in seen):
                failures.append(f"wrong offset in {seen}")
    for failure in failures[:20]:
        print("ERROR", failure)
    if failures:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
