#!/usr/bin/env python3
# ============================================================================
# run.py : equalizer test against a floating-point receiver
# ============================================================================
"""Builds OFDM cells with NumPy, runs tb_eq and compares equalized cells, CSI,
noise variance and per-carrier MER with floating-point values computed from
the same quantized inputs.
"""
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import bol_tables  # noqa: E402

CLS_DATA, CLS_SP, CLS_CP, CLS_TPS = 0, 1, 2, 4
STYPE_P2, STYPE_DATA, STYPE_TDATA = 1, 2, 4
P2_SPACING = 6
LEVELS = {0: 2, 1: 4, 2: 8, 3: 16}


def grid(const):
    levels = LEVELS[const]
    norm = 2.0 * (levels * levels - 1) / 3.0
    return (2 * np.arange(levels) - (levels - 1)) / np.sqrt(norm), np.sqrt(norm)


def decide(x, const):
    points, _ = grid(const)
    def axis(v):
        return points[np.argmin(np.abs(v[:, None] - points[None, :]), axis=1)]
    return axis(x.real) + 1j * axis(x.imag)


QUEUE_GAP = 7
HALF_MAX, HALF_MIN = 65504.0, 2.0**-14
CSI_NOMINAL = 0x3C00


def half_value(words):
    """CSI words, IEEE 754 binary16, as floats."""
    return np.asarray(words, dtype=np.uint16).view(np.float16).astype(float)
GRID_SCALE = {0: 362, 1: 810, 2: 1659, 3: 3338}
GRID_STEP = {0: 2896, 1: 1295, 2: 632, 3: 314}
CLS_P2P = 3


def error_energy(re, im, cls, ref, const):
    """Error energy of equalized Q3.12 cells as the MER accumulators form it,
    in integers: decision on the grid, pilot reference rounded to Q3.12,
    energy rounded to 2^-16 of unit power."""
    limit = LEVELS[const] - 1
    def level(x):
        odd = 2 * ((x * GRID_SCALE[const]) >> 21) + 1
        return np.clip(odd, -limit, limit)
    pilot = (cls == CLS_SP) | (cls == CLS_CP) | (cls == CLS_P2P)
    data = cls == CLS_DATA
    ref_q12 = (ref + 2) >> 2
    err_re = np.where(pilot, re - ref_q12, np.where(data, re - level(re) * GRID_STEP[const], 0))
    err_im = np.where(pilot, im, np.where(data, im - level(im) * GRID_STEP[const], 0))
    return (err_re * err_re + err_im * err_im + 128) >> 8


def period_words(rows, symbols, args, ktot, period):
    """Exact accumulator words of every complete period, from the cells that
    the equalizer delivered."""
    sums, words, count = np.zeros(ktot, dtype=np.int64), [], 0
    for index, sym in enumerate(symbols):
        if index == args.p2_symbol or sym["unconfirmed"] or sym.get("gap"):
            continue
        cells = rows[index * ktot:(index + 1) * ktot]
        ref = np.round(sym["ref"] * 2**14).astype(np.int64)
        energy = error_energy(cells[:, 1].astype(np.int64), cells[:, 2].astype(np.int64),
                              cells[:, 4], ref, args.const)
        sums = energy if count == 0 else np.minimum(sums + energy, 2**32 - 1)
        count += 1
        if count == period:
            words.append(sums)
            count = 0
    return words


def sent_pairs(cls):
    """Data cells paired in order, as the transmitters send them."""
    data = np.nonzero(cls == CLS_DATA)[0]
    return list(zip(data[0::2], data[1::2]))


def miso_pairs(cls):
    """Pairs that the equalizer combines: those with fewer than seven other
    carriers between their cells (the input queue holds eight beats)."""
    return [(a, b) for a, b in sent_pairs(cls) if b - a - 1 < QUEUE_GAP]


def split_cells(cls):
    """Cells of the pairs that the equalizer splits, each marked."""
    mark = np.zeros(len(cls), dtype=bool)
    for a, b in sent_pairs(cls):
        if b - a - 1 >= QUEUE_GAP:
            mark[a] = mark[b] = True
    # An odd last cell leaves marked when the queue fills before the
    # symbol's last carrier arrives, although its SISO value is right.
    data = np.nonzero(cls == CLS_DATA)[0]
    if len(data) % 2 and len(cls) - 1 - data[-1] - 1 >= QUEUE_GAP:
        mark[data[-1]] = True
    return mark


def pair_formula(sym):
    """Alamouti cells of every pair as sent, whatever the gap between them,
    from the quantized inputs."""
    yq, hq, h2q = sym["yq"], sym["hq"], sym["h2q"]
    pairs = sent_pairs(sym["cls"])
    x = np.zeros(2 * len(pairs), dtype=complex)
    for index, (a, b) in enumerate(pairs):
        pa = abs(hq[a]) ** 2 + abs(h2q[b]) ** 2
        pb = abs(hq[b]) ** 2 + abs(h2q[a]) ** 2
        x[2 * index] = (np.conj(hq[a]) * yq[a] + h2q[b] * np.conj(yq[b])) / pa if pa else 0
        x[2 * index + 1] = (np.conj(hq[b]) * yq[b] - h2q[a] * np.conj(yq[a])) / pb if pb else 0
    return pairs, x


def check_pairs(rows, symbols, ktot, name):
    """Every pair must leave combined by the formula, or with both cells
    erased: split flag, CSI-invalid flag and a CSI of zero."""
    combined, erased, wrong = 0, 0, []
    for index, sym in enumerate(symbols):
        cells = rows[index * ktot:(index + 1) * ktot]
        pairs, x_ref = pair_formula(sym)
        for number, (a, b) in enumerate(pairs):
            both = cells[[a, b]]
            x_rtl = (both[:, 1] + 1j * both[:, 2]) / 4096.0
            ref = x_ref[2 * number:2 * number + 2]
            sat = (np.abs(ref.real) >= 8 - 2**-12) | (np.abs(ref.imag) >= 8 - 2**-12)
            match = np.all(sat | (np.abs(x_rtl - ref) * 4096 <= 4))
            mark = np.all(both[:, 8] == 1) and np.all(both[:, 9] == 1) and np.all(both[:, 3] == 0)
            if mark:
                erased += 1
            elif match:
                combined += 1
            else:
                wrong.append((index, int(a), int(b)))
    print(f"FIGURE eq MISO pairs {name}: combined by the formula {combined}, erased {erased}, "
          f"neither {len(wrong)} (target 0)")
    if wrong:
        shown = ", ".join(f"symbol {s} carriers {a}/{b}" for s, a, b in wrong[:6])
        return [f"stream {name}: {len(wrong)} pairs neither combined nor erased ({shown})"]
    return []


def block_exp(values, target=2**14):
    peak = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)), 1e-30)
    return int(np.ceil(np.log2(peak / target)))


def quant(values, exp):
    scaled = values / 2.0**exp
    re = np.clip(np.round(scaled.real), -32768, 32767).astype(int)
    im = np.clip(np.round(scaled.imag), -32768, 32767).astype(int)
    return re, im


WIENER_DX = 6
# window move of --move-symbol, in samples
MOVE_SAMPLES = 24


def wiener_estimate(args, rng, ktot, h_true, sigma2, amp):
    """Channel estimates of every symbol as the estimator forms them.

    Scattered pilots every WIENER_DX carriers, args.dy symbols apart, give
    least-squares column observations. A column of symbol d interpolates
    linearly between its observations at p1 <= d and p1 + Dy, and each carrier
    takes the Wiener bank's taps over the eight columns around it, the band
    edges repeating the edge columns. Observations before the first symbol and
    after the last are drawn the same way, so every symbol sees a full filter.
    The causal recursion starts at symbol 0 as at the start of a T2 frame,
    every column seeded with an estimate of the noise of one observation.
    In DVB-T the first observation of a column loads it instead, and a
    column not yet observed keeps a seed with the noise of one observation,
    where the estimator would hold no estimate.
    """
    coeff = bol_tables.quantized_coefficients(
        bol_tables.wiener_banks(WIENER_DX, 1024, 256)[args.wbank])
    first = -args.dy
    last = args.symbols + args.dy
    noise = {l: np.sqrt(sigma2 / 2) * (rng.standard_normal(ktot) + 1j * rng.standard_normal(ktot))
             for l in range(first, last)}
    columns = np.arange(0, ktot, WIENER_DX)
    # each observation takes its carrier's noise without the pilot sign, which
    # changes no statistic
    obs = {l: h_true[columns] + noise[l][columns] / amp for l in range(first, last)}
    last_col = len(columns) - 1
    # causal mode: each column updated as R + (Y - R) 2^-alpha when observed
    recursive = {}
    if args.causal:
        state = obs[-1].copy()
        loaded = np.zeros(len(columns), dtype=bool) if args.dvbt else np.ones(len(columns), dtype=bool)
        for d in range(args.symbols):
            seen = (np.arange(len(columns)) - d) % args.dy == 0
            updated = state + (obs[d] - state) * 2.0**-args.causal
            state = np.where(seen, np.where(loaded, updated, obs[d]), state)
            loaded |= seen
            recursive[d] = state.copy()
    h = []
    for d in range(args.symbols):
        col = np.zeros(len(columns), dtype=complex)
        for j in range(len(columns)):
            if args.causal:
                col[j] = recursive[d][j]
                continue
            offset = (d - j) % args.dy
            p1 = d - offset
            a = offset / args.dy
            col[j] = obs[p1][j] + (obs[p1 + args.dy][j] - obs[p1][j]) * a
        k = np.arange(ktot)
        j0, phase = k // WIENER_DX, k % WIENER_DX
        est = np.zeros(ktot, dtype=complex)
        for tap in range(bol_tables.WIENER_TAPS):
            est += coeff[phase, tap] * col[np.clip(j0 + tap - 3, 0, last_col)]
        h.append(est)
    return {"noise": [noise[d] for d in range(args.symbols)], "h": h}


def make_stimulus(args, rng):
    log2n = args.log2n
    ktot = bol_tables.k_total(log2n)
    cps = set(bol_tables.cp_positions(log2n).tolist())
    amp = bol_tables.amplitudes()[0]["sp"] if args.amp_sp is None else args.amp_sp
    amp_code = int(round(amp * 2**14))
    # continual pilots may have an amplitude of their own
    amp_cp = amp if args.amp_cp is None else args.amp_cp
    amp_cp_code = int(round(amp_cp * 2**14))
    n = 2**log2n
    k = np.arange(ktot)
    taps = [(0.0, 1.0), (0.07 * n / 8, 0.5), (0.11 * n / 8, 0.3j)]
    h_true = sum(g * np.exp(-2j * np.pi * k * d / n) for d, g in taps)
    h_true /= np.sqrt(np.mean(np.abs(h_true) ** 2))
    points, _ = grid(args.const)
    sigma2 = 10 ** (-args.snr / 10)
    taps2 = [(0.02 * n / 8, 0.8), (0.09 * n / 8, 0.6j)]
    h2_true = sum(g * np.exp(-2j * np.pi * k * d / n) for d, g in taps2)
    h2_true /= np.sqrt(np.mean(np.abs(h2_true) ** 2))
    beats, symbols = [], []
    dx, dy = (WIENER_DX, args.dy) if args.wiener else (12, 4)
    if args.wiener:
        estimate = wiener_estimate(args, rng, ktot, h_true, sigma2, amp)
    for sym in range(args.symbols):
        gain = 1.0 if args.wiener else 2.0 ** rng.uniform(-3, 3)
        sp = set(bol_tables.scattered_pilots(ktot, dx, dy, sym).tolist())
        cls = np.array([CLS_SP if c in sp else CLS_CP if c in cps else CLS_DATA for c in k])
        if sym % 3 == 2 and not args.wiener:
            cls[rng.choice(ktot, 20, replace=False)] = CLS_TPS
        if args.miso and sym == 3:
            # runs of pilots after a first cell of a pair: seven and more
            # overflow the input queue, six do not
            runs = [int(v) for v in args.miso_gaps.split(",")]
            for start, run in zip(range(100, 100 * (len(runs) + 1), 100), runs):
                data = np.nonzero(cls == CLS_DATA)[0]
                first = data[0::2][data[0::2] >= start][0]
                cls[first + 1:first + 1 + run] = CLS_SP
        sign = rng.choice([-1, 1], ktot)
        x = points[rng.integers(0, len(points), ktot)] + 1j * points[rng.integers(0, len(points), ktot)]
        pilot = (cls == CLS_SP) | (cls == CLS_CP)
        x[pilot] = sign[pilot] * np.where(cls[pilot] == CLS_CP, amp_cp, amp)
        ref = np.where(pilot, sign * np.where(cls == CLS_CP, amp_cp_code, amp_code), 0)
        noise = np.sqrt(sigma2 / 2) * (rng.standard_normal(ktot) + 1j * rng.standard_normal(ktot))
        h_est = h_true + np.sqrt(sigma2 / 20 / 2) * (rng.standard_normal(ktot) + 1j * rng.standard_normal(ktot))
        if args.wiener:
            noise = estimate["noise"][sym]
            h_est = estimate["h"][sym]
        # a DVB-T symbol windowed before the pilot phase was confirmed, whose
        # estimate rests on pilots at the wrong carriers
        unconfirmed = sym < args.unconfirmed
        if unconfirmed:
            h_est = h_est * np.exp(1j * np.pi / 3)
        y = gain * (h_true * x + noise)
        h2 = np.zeros(ktot, dtype=complex)
        if args.miso:
            for a, b in sent_pairs(cls):
                y[a] = gain * (h_true[a] * x[a] - h2_true[a] * np.conj(x[b]) + noise[a])
                y[b] = gain * (h_true[b] * x[b] + h2_true[b] * np.conj(x[a]) + noise[b])
            h2 = gain * (h2_true + np.sqrt(sigma2 / 20 / 2) * (rng.standard_normal(ktot) + 1j * rng.standard_normal(ktot)))
        h = gain * h_est
        # corner cells: a zero estimate, a deep fade, an over-range cell
        if sym == 1:
            h[5] = 0
            h[7] *= 1e-4
            y[9] = 20 * h[9]
        ec, eh = block_exp(y), block_exp(np.concatenate([h, h2]))
        yr, yi = [v.tolist() for v in quant(y, ec)]
        hr, hi = [v.tolist() for v in quant(h, eh)]
        gr, gi = [v.tolist() for v in quant(h2, eh)]
        ref = [int(v) for v in ref]
        for c in range(ktot):
            word = (yr[c] & 0xFFFF) | (yi[c] & 0xFFFF) << 16 | (hr[c] & 0xFFFF) << 32
            word |= (hi[c] & 0xFFFF) << 48 | (ref[c] & 0xFFFF) << 64 | (c & 0xFFFF) << 80
            word |= int(cls[c]) << 96 | int(c == 0) << 99 | int(c == ktot - 1) << 100
            word |= (ec & 0x3F) << 101 | (eh & 0x3F) << 107 | (sym & 1) << 113
            stype = STYPE_P2 if sym == args.p2_symbol else STYPE_TDATA if args.dvbt else STYPE_DATA
            word |= stype << 114 | (sym & 0x7FF) << 117
            word |= (gr[c] & 0xFFFF) << 128 | (gi[c] & 0xFFFF) << 144
            word |= window_offset(args, sym) << 160 | int(unconfirmed) << 176
            beats.append(word)
        yr, yi, hr, hi, gr, gi = (np.array(v) for v in (yr, yi, hr, hi, gr, gi))
        symbols.append(dict(yq=(yr + 1j * yi) * 2.0**ec, hq=(hr + 1j * hi) * 2.0**eh, cls=cls,
                            h2q=(gr + 1j * gi) * 2.0**eh,
                            ref=np.array(ref) / 2.0**14, ec=ec, eh=eh, unconfirmed=unconfirmed,
                            snr=np.abs(h_true) ** 2 / sigma2))
    return ktot, beats, symbols


def window_offset(args, sym):
    """Window offset of a symbol, moved by MOVE_SAMPLES from --move-symbol on."""
    return MOVE_SAMPLES if 0 <= args.move_symbol <= sym else 0


def causal_factor(base, index, alpha, dy, dvbt=False):
    """Factor of data symbol `index` of a frame in causal mode.

    Every column restarts at the frame from an estimate with the noise of one
    observation, so its noise gain exceeds the steady state beta / (2 - beta)
    by (1 - v) q^n after n observations, q = (1 - beta)^2. Over the phases of
    symbol `index` the excess is X = 2 (2^alpha - 1) q^m (1 - (r / Dy)(1 - q))
    steady states, with index + 1 = m Dy + r, and the factor c / (1 + (1 - c) X).
    In DVB-T the first observation loads the column, so n counts one less and
    index + 1 - Dy, at least 0, takes the place of index + 1.
    """
    beta = 2.0**-alpha
    q = (1.0 - beta) ** 2
    observed = max(index + 1 - dy, 0) if dvbt else index + 1
    rounds, extra = divmod(observed, dy)
    excess = 2.0 * (2**alpha - 1) * q**rounds * (1.0 - extra / dy * (1.0 - q))
    c = base / 2**15
    return base / (1.0 + (1.0 - c) * excess)


def float_model(args, symbols, ktot):
    """Floating-point receiver on the quantized inputs."""
    cells, csi, mer_syms = [], [], []
    nv, taken, loaded, settled = 0.0, 0, False, 0
    nv_sym = []
    for index, sym in enumerate(symbols):
        # a window move within the time filter's look-ahead plus two symbols
        # that found an estimate restarts it
        reach = 2 if args.causal else min(args.dy - 1, 3) + 2
        if index > 0 and window_offset(args, index) != window_offset(args, index - 1) \
                and settled < reach:
            nv, taken, loaded = 0.0, 0, False
        # a symbol whose estimate has a column without observation leaves
        # the noise estimate alone and has every cell marked
        gap = index == args.gap_symbol
        sym["gap"] = gap
        if loaded and not gap:
            settled += 1
        yq, hq, cls = sym["yq"], sym["hq"], sym["cls"]
        nv_sym.append(nv)
        p = np.abs(hq) ** 2
        with np.errstate(divide="ignore", invalid="ignore"):
            x = np.where(p > 0, yq / np.where(p > 0, hq, 1), 0)
        if args.miso:
            h2q = sym["h2q"]
            for a, b in miso_pairs(cls):
                pa = abs(hq[a]) ** 2 + abs(h2q[b]) ** 2
                pb = abs(hq[b]) ** 2 + abs(h2q[a]) ** 2
                xa = (np.conj(hq[a]) * yq[a] + h2q[b] * np.conj(yq[b])) / pa
                xb = (np.conj(hq[b]) * yq[b] - h2q[a] * np.conj(yq[a])) / pb
                x[a], x[b], p[a], p[b] = xa, xb, pa, pb
        with np.errstate(divide="ignore", invalid="ignore"):
            c = np.where(nv > 0, np.where(p == 0, 0.0, p / max(nv, 1e-300)), np.nan)
        cells.append(x)
        csi.append(c)
        # continual pilots away from the band edges, each residual times the
        # data factor
        p2 = sym is symbols[args.p2_symbol] if args.p2_symbol >= 0 else False
        spacing = P2_SPACING if p2 else WIENER_DX if args.wiener else 12
        factor = (args.factor_p2 if p2 else args.nf_data if args.nf_data
                  else args.factor_causal if args.causal else args.factor)
        if args.causal and not p2:
            factor = causal_factor(factor, index, args.causal, args.dy, args.dvbt)
        k = np.arange(ktot)
        inside = (k >= 3 * spacing) & (k <= ktot - 1 - 4 * spacing)
        # a symbol that starts with no estimate takes its own continual
        # pilots as they pass, each from the next carrier on
        track = not loaded
        sym["track"] = track
        # every cell stays marked until the estimate rests on 2^nvsh pilots
        sym["few"] = taken < 2**args.nvsh
        # a symbol of an unconfirmed pilot phase, or one with a column that had
        # no observation, leaves the estimate alone
        taken_cp = (np.zeros(0, dtype=int) if (sym["unconfirmed"] or gap)
                    else np.nonzero((cls == CLS_CP) & inside)[0])
        for idx in taken_cp:
            # H ref is rounded to the cell's LSB, half up, as the residual is
            # formed; with a single pilot loading the estimate this matters
            href = hq[idx] * sym["ref"][idx] / 2.0**sym["ec"]
            href = np.floor(href.real + 0.5) + 1j * np.floor(href.imag + 0.5)
            r2 = abs(yq[idx] - href * 2.0**sym["ec"]) ** 2 * factor / 2**15
            # the n-th pilot after a restart has gain 2^-min(ceil(log2 n), nvsh)
            nv += (r2 - nv) / 2**min(int(taken).bit_length(), args.nvsh)
            taken += 1
            loaded = True
            if track:
                with np.errstate(divide="ignore", invalid="ignore"):
                    c[idx + 1:] = np.where(nv > 0, np.where(p[idx + 1:] == 0, 0.0,
                                                            p[idx + 1:] / max(nv, 1e-300)),
                                           np.nan)
        xc = np.clip(x.real, -8, 8 - 2**-12) + 1j * np.clip(x.imag, -8, 8 - 2**-12)
        err = np.where(cls == CLS_DATA, xc - decide(xc, args.const), 0)
        pil = (cls == CLS_SP) | (cls == CLS_CP)
        err = np.where(pil, xc - sym["ref"], err)
        # a symbol with a column without observation stays out of the MER table
        if not p2 and not sym["unconfirmed"] and not gap:
            mer_syms.append(np.abs(err) ** 2)
    # sums over each complete period of the counted symbols
    period = args.mer_period if args.mer_period else len(mer_syms)
    mer_acc = [np.sum(mer_syms[start:start + period], axis=0)
               for start in range(0, len(mer_syms) - period + 1, period)]
    return cells, csi, mer_acc, nv_sym


def model_spread(args, ktot):
    """Mean CSI error of the float receiver over further seeds."""
    errors = []
    for seed in range(1000, 1000 + args.model_seeds):
        rng = np.random.default_rng(seed)
        _, _, symbols = make_stimulus(args, rng)
        _, csi, _, _ = float_model(args, symbols, ktot)
        ratios = []
        for index in range(args.csi_first, args.symbols):
            # an erased symbol carries no SNR estimate
            if symbols[index]["gap"]:
                continue
            data = symbols[index]["cls"] == CLS_DATA
            ratio = np.mean(np.minimum(csi[index][data], HALF_MAX)) / np.mean(symbols[index]["snr"][data])
            ratios.append(10 * np.log10(ratio))
        errors.append(float(np.mean(ratios)))
    return np.array(errors)


def parse(path):
    streams, current = {}, None
    for line in open(path):
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "P":
            current = streams.setdefault(parts[1], {"O": [], "R": [], "V": []})
            continue
        key = parts[0]
        if key in ("M", "N", "S", "T", "W", "Q", "X", "Z", "E", "F"):
            streams.setdefault(key, []).append([int(v) for v in parts[1:]])
        else:
            current[key].append([int(v) for v in parts[1:]])
    return streams


def check_drain(res, symbols, args, ktot, period, complete):
    """Stream D: symbols of the old generation equalized after a restart
    must leave the new generation's noise estimate and MER sets as the
    restart left them, so the new generation leaves exactly as stream A did
    from reset."""
    failures = []
    if "D" not in res:
        return ["stream D: no output"]
    rows_a = np.array(res["A"]["O"])
    rows_d = np.array(res["D"]["O"])
    if rows_d.shape != rows_a.shape:
        return [f"stream D: {len(rows_d)} new-generation cells out of {len(rows_a)}"]
    first = rows_d[:ktot]
    differ = int(np.sum(np.any(rows_d != rows_a, axis=1)))
    marks = [row[0] == -128 for row in res["D"]["V"]]
    exact = period_words(rows_d, symbols, args, ktot, period)
    table = np.array([row[1] for row in res["E"]])
    word = res["F"][0][0]
    table_ok = word == (complete | period << 16) and np.array_equal(table, exact[complete - 1])
    print(f"FIGURE eq restart drain: first new-generation symbol {int(first[:, 9].sum())} of "
          f"{ktot} cells marked CSI invalid, no-estimate mark {marks[0]}, {differ} cells "
          f"differing from stream A (target 0), period word {word:#x} (expected "
          f"{complete | period << 16:#x}), MER set of new-generation symbols only {table_ok}")
    if not np.all(first[:, 9] == 1) or not marks[0]:
        failures.append("stream D: first new-generation symbol not marked as resting on no estimate")
    if differ:
        failures.append(f"stream D: {differ} new-generation cells differ from stream A")
    if not table_ok:
        failures.append("stream D: MER set or period word holds old-generation symbols")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log2n", type=int, default=10)
    parser.add_argument("--symbols", type=int, default=6)
    parser.add_argument("--const", type=int, default=2)
    parser.add_argument("--snr", type=float, default=25.0)
    parser.add_argument("--nvsh", type=int, default=6)
    parser.add_argument("--miso", action="store_true")
    parser.add_argument("--miso-gaps", default="9,6",
                        help="runs of pilots after the first cell of a pair in symbol 3")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--name", default="eq_cells")
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--random-init", type=int, default=0)
    parser.add_argument("--wbank", type=int, default=1, help="Wiener bank of the data symbols")
    parser.add_argument("--factor", type=int, default=0x6000,
                        help="data noise factor of the bank, Q1.15")
    parser.add_argument("--wiener", action="store_true",
                        help="estimates from the bank's Wiener filter, factor from the table set, "
                             "CSI checked against the true SNR")
    parser.add_argument("--csi-tol", type=float, default=0.3)
    parser.add_argument("--model-seeds", type=int, default=0,
                        help="further seeds of the float receiver for the CSI limit")
    parser.add_argument("--csi-first", type=int, default=3,
                        help="first symbol of the CSI check against the true SNR")
    parser.add_argument("--factor-written", type=int, default=-1,
                        help="data factor field as written, if other than --factor")
    parser.add_argument("--p2-symbol", type=int, default=-1, help="symbol sent as a P2 symbol")
    parser.add_argument("--move-symbol", type=int, default=-1,
                        help="first symbol whose window offset is moved")
    parser.add_argument("--gap-symbol", type=int, default=-1,
                        help="symbol whose estimate has a column without observation")
    parser.add_argument("--read-gap", type=int, default=39,
                        help="longest idle gap of the table reader in traffic, cycles")
    parser.add_argument("--drain", action="store_true",
                        help="stream D: a restart while old-generation symbols are equalized")
    parser.add_argument("--mer-period", type=int, default=0,
                        help="counted symbols of a MER period, all of them if zero")
    parser.add_argument("--amp-sp", type=float, default=None,
                        help="scattered-pilot amplitude, the table set's if not given")
    parser.add_argument("--amp-cp", type=float, default=None,
                        help="continual-pilot amplitude, that of the scattered pilots if not given")
    parser.add_argument("--config-factor", action="store_true",
                        help="data factor for the amplitudes in C_CFG_NOISE, the bank's for a ratio "
                             "of 1")
    parser.add_argument("--causal", type=int, default=0,
                        help="causal time filter with this CFG_ALPHA, 0 for the non-causal one")
    parser.add_argument("--dvbt", action="store_true",
                        help="DVB-T data symbols, whose causal recursion loads a column at its "
                             "first observation")
    parser.add_argument("--unconfirmed", type=int, default=0,
                        help="first DVB-T symbols windowed before the pilot phase was confirmed")
    parser.add_argument("--dy", type=int, default=2,
                        help="scattered-pilot period in symbols of the Wiener stimulus")
    parser.add_argument("--factor-causal", type=int, default=0x7000,
                        help="causal data noise factor of the bank, Q1.15")
    parser.add_argument("--factor-p2", type=int, default=0x5000,
                        help="P2 noise factor of the bank above, Q1.15")
    args = parser.parse_args()
    if args.wiener:
        bank = bol_tables.wiener_banks(WIENER_DX, 1024, 256)[args.wbank]
        data_factor, _ = bol_tables.wiener_noise_factors(bank, WIENER_DX, args.dy)
        args.factor = bol_tables.factor_code(data_factor)
        causal_factor, _ = bol_tables.wiener_noise_factors(bank, WIENER_DX, args.dy,
                                                           max(args.causal, 2))
        args.factor_causal = bol_tables.factor_code(causal_factor)
    # The bank keeps the factor of equal amplitudes, and the configuration
    # carries the one of its own amplitude ratio.
    args.nf_data = 0
    if args.config_factor:
        table = bol_tables.amplitudes()[0]
        gain = (1.0 / (args.factor / 2**15) - 1.0) / (table["cp"] / table["sp"]) ** 2
        amp_sp = table["sp"] if args.amp_sp is None else args.amp_sp
        amp_cp = amp_sp if args.amp_cp is None else args.amp_cp
        args.nf_data = bol_tables.factor_code(1.0 / (1.0 + (amp_cp / amp_sp) ** 2 * gain))

    written = args.factor if args.factor_written < 0 else args.factor_written
    counted = args.symbols - (1 if 0 <= args.p2_symbol < args.symbols else 0) - args.unconfirmed \
        - (1 if 0 <= args.gap_symbol < args.symbols else 0)
    period = args.mer_period if args.mer_period else counted
    rng = np.random.default_rng(args.seed)
    build = os.path.join(ROOT, "build", "eq", args.name)
    os.makedirs(build, exist_ok=True)
    ktot, beats, symbols = make_stimulus(args, rng)
    stim = os.path.join(build, "stim.hex")
    with open(stim, "w") as handle:
        for word in beats:
            handle.write(f"{word:045x}\n")
    out = os.path.join(build, "out.txt")
    cmd = [os.path.join(ROOT, "tools", "sim"), "--top", "tb_eq", "--build", build,
           "-f", "rtl/common/common.f", "-f", "rtl/macros/macros.f", "-f", "rtl/eq/eq.f",
           "dv/checkers/eq_chk.sv", "dv/unit/eq/tb_eq.sv",
           f"+stim={stim}", f"+out={out}", f"+beats={len(beats)}", f"+ktot={ktot}",
           f"+const={args.const}", f"+nvsh={args.nvsh}", f"+mern={period}",
           f"+miso={int(args.miso)}", f"+wbank={args.wbank}", f"+factor_data={args.factor}",
           f"+factor_p2={args.factor_p2}", f"+factor_written={written}",
           f"+causal={args.causal}", f"+factor_causal={args.factor_causal}", f"+dy={args.dy}",
           f"+nf_data={args.nf_data}", f"+drain={int(args.drain)}",
           f"+p2dx={P2_SPACING}", f"+read_gap={args.read_gap}", f"+dx={WIENER_DX if args.wiener else 12}",
           f"+gap_sym={args.gap_symbol}"]
    if args.verilator:
        cmd.insert(1, "--verilator")
    env = dict(os.environ)
    if args.random_init:
        cmd[1:1] = ["--random-init", str(args.random_init)]
        env["RANDOM_INIT_MODULE"] = "bol_eq"
    proc = subprocess.run(cmd, cwd=ROOT, env=env, capture_output=True, text=True)
    sys.stdout.write(proc.stdout[-3000:])
    if proc.returncode != 0 or "stream done" not in proc.stdout:
        sys.stdout.write(proc.stderr[-3000:])
        print("ERROR simulation failed")
        return 1

    cells, csi, mer_acc, nv_sym = float_model(args, symbols, ktot)
    res = parse(out)
    failures = []
    for name in ("A", "C"):
        rows = np.array(res[name]["O"])
        if len(rows) != len(beats):
            failures.append(f"stream {name}: {len(rows)} cells out of {len(beats)}")
            continue
        x_ref = np.concatenate(cells)
        c_ref = np.concatenate(csi)
        # a symbol with a column without observation leaves with a CSI of zero
        c_ref[np.concatenate([np.full(ktot, sym["gap"]) for sym in symbols])] = 0.0
        # a cell of a pair that the equalizer split must carry the mark and
        # leave erased, and no other cell may
        mark_ref = np.concatenate([split_cells(sym["cls"]) if args.miso
                                   else np.zeros(ktot, dtype=bool) for sym in symbols])
        c_ref[mark_ref] = 0.0
        x_rtl = (rows[:, 1] + 1j * rows[:, 2]) / 4096.0
        k_rtl = rows[:, 0]
        if not np.array_equal(k_rtl, np.tile(np.arange(ktot), args.symbols)):
            failures.append(f"stream {name}: carrier order")
        mark_rtl = rows[:, 8].astype(bool) if rows.shape[1] > 8 else np.zeros(len(rows), dtype=bool)
        print(f"FIGURE eq split MISO cells {int(mark_ref.sum())}, marked {int(mark_rtl.sum())}, "
              f"mismatches {int(np.sum(mark_ref != mark_rtl))} (target 0)")
        if np.any(mark_ref != mark_rtl):
            failures.append(f"stream {name}: split-pair marks {int(np.sum(mark_ref != mark_rtl))} wrong")
        if args.miso:
            failures += check_pairs(rows, symbols, ktot, name)
        sat = (np.abs(x_ref.real) >= 8 - 2**-12) | (np.abs(x_ref.imag) >= 8 - 2**-12)
        err = np.abs(x_rtl[~sat] - x_ref[~sat])
        rms = 10 * np.log10(np.mean(err**2))
        peak = np.max(err) * 4096
        sat_ok = np.all(np.abs(rows[sat, 1:3]).max(axis=1) >= 32767)
        print(f"FIGURE eq cell error vs float {name} rms {rms:.1f} dB of unit power, "
              f"peak {peak:.2f} LSB (target -66 dB, 2 LSB rms, peak 4 LSB)")
        if rms > -66 or peak > 4 or not sat_ok:
            failures.append(f"stream {name}: cell error rms {rms:.1f} dB peak {peak:.2f} LSB sat {sat_ok}")
        # CSI: binary16 within its rounding of the float value, 1.0 (0x3C00)
        # and marked invalid without an estimate, 0x7BFF and marked above the
        # range, zero below it
        csi_word = rows[:, 3]
        csi_rtl = half_value(csi_word)
        invalid = rows[:, 9].astype(bool) if rows.shape[1] > 9 else np.zeros(len(rows), dtype=bool)
        none = np.isnan(c_ref)
        value = np.nan_to_num(c_ref, nan=0.0)
        near = lambda edge: np.abs(value / edge - 1) <= 2.0**-10
        over = ~none & (value > HALF_MAX) & ~near(HALF_MAX)
        tiny = ~none & (value > 0) & (value < HALF_MIN) & ~near(HALF_MIN)
        zero = ~none & (value == 0)
        normal = ~none & ~over & ~tiny & ~zero & ~near(HALF_MAX) & ~near(HALF_MIN)
        rel = np.abs(csi_rtl[normal] - value[normal]) / value[normal]
        print(f"FIGURE eq csi error vs float {name} max relative {rel.max():.2e} "
              f"(target 2^-11 + 0.2 % = {2.0**-11 + 0.002:.2e}), no estimate {int(none.sum())}, "
              f"above range {int(over.sum())}, below range {int(tiny.sum())}, marked invalid "
              f"{int(invalid.sum())}")
        if np.any(rel > 2.0**-11 + 0.002):
            failures.append(f"stream {name}: CSI error {rel.max():.2e} relative")
        # every cell of a symbol that began with no estimate is marked
        track = np.concatenate([np.full(ktot, sym["track"]) for sym in symbols])
        gapped = np.concatenate([np.full(ktot, sym["gap"]) for sym in symbols])
        few = np.concatenate([np.full(ktot, sym["few"]) for sym in symbols])
        valid = (normal | zero | tiny) & ~track & ~few & ~gapped & ~mark_ref
        if not (np.all(invalid[mark_ref]) and np.all(csi_word[mark_ref] == 0)):
            failures.append(f"stream {name}: {int(np.sum(~invalid[mark_ref]))} cells of a split "
                            f"pair not marked invalid or CSI not zero")
        if args.gap_symbol >= 0:
            print(f"FIGURE eq cells of the symbol with a column without observation marked "
                  f"invalid {int(np.sum(invalid[gapped]))} of {int(gapped.sum())}")
        if not np.all(invalid[gapped]):
            failures.append(f"stream {name}: {int(np.sum(~invalid[gapped]))} cells of a symbol "
                            f"with a column without observation not marked invalid")
        if np.any(invalid[valid]):
            failures.append(f"stream {name}: {int(np.sum(invalid[valid]))} valid CSI marked invalid")
        if not np.all(invalid[track]):
            failures.append(f"stream {name}: {int(np.sum(~invalid[track]))} cells of a symbol "
                            f"without an estimate not marked invalid")
        if not np.all(invalid[few]):
            failures.append(f"stream {name}: {int(np.sum(~invalid[few]))} cells of a symbol "
                            f"whose estimate rests on fewer than 2^{args.nvsh} pilots not "
                            f"marked invalid")
        if not (np.all(csi_word[none] == CSI_NOMINAL) and np.all(invalid[none])):
            failures.append(f"stream {name}: CSI without an estimate not 0x3C00 and invalid")
        if not (np.all(csi_word[over] == 0x7BFF) and np.all(invalid[over])):
            failures.append(f"stream {name}: CSI above the range not 0x7BFF and invalid")
        if not (np.all(csi_word[zero | tiny] == 0)):
            failures.append(f"stream {name}: CSI of a zero estimate or below the range not zero")
        if np.any(csi_word >= 0x7C00):
            failures.append(f"stream {name}: CSI sign, infinity or NaN")
        # the variance exponent reads -128 in the first symbol after a reset
        # or a window move that restarts the estimate, which rests on no
        # estimate, and a value in every other one
        marks = [row[0] == -128 for row in res[name]["V"]]
        if marks != [bool(sym["track"]) for sym in symbols]:
            failures.append(f"stream {name}: no-estimate marks {marks}")
    # CSI against the true SNR of each data cell, after the estimate has settled
    if args.wiener:
        rows = np.array(res["A"]["O"])
        csi_rtl = half_value(rows[:, 3]).reshape(args.symbols, ktot)
        invalid = rows[:, 9].reshape(args.symbols, ktot).astype(bool)
        ratios = []
        for index in range(args.csi_first, args.symbols):
            # an erased symbol carries no SNR estimate
            if symbols[index]["gap"]:
                continue
            data = symbols[index]["cls"] == CLS_DATA
            ratio = np.mean(csi_rtl[index][data]) / np.mean(symbols[index]["snr"][data])
            ratios.append(10 * np.log10(ratio))
        mean = float(np.mean(ratios))
        # the first symbol after the reset follows its own continual pilots;
        # its figure is printed, the limit applies from csi_first on
        data = symbols[0]["cls"] == CLS_DATA
        valid = data & ~np.isnan(csi[0])
        first = 10 * np.log10(np.mean(csi_rtl[0][valid]) / np.mean(symbols[0]["snr"][valid]))
        marked = np.mean(np.isnan(csi[0][data]))
        print(f"FIGURE eq mean CSI vs true SNR of symbol 0 (no estimate at its start, every "
              f"cell marked invalid) {first:+.3f} dB over its data cells with an estimate, "
              f"{marked:.1%} of its data cells with none")
        flagged = [index for index, sym in enumerate(symbols) if sym["few"] or sym["track"]]
        print(f"FIGURE eq symbols flagged for no estimate or few pilots {flagged}")
        later = np.mean(invalid[args.csi_first:][:, symbols[0]["cls"] == CLS_DATA])
        print(f"FIGURE eq data cells marked invalid from symbol {args.csi_first} on {later:.2%}")
        print(f"FIGURE eq mean CSI vs true SNR {mean:+.3f} dB over symbols {args.csi_first} to "
              f"{args.symbols - 1}, "
              f"worst symbol {max(ratios, key=abs):+.3f} dB, factor "
              f"{(args.nf_data or (args.factor_causal if args.causal else args.factor)) / 2**15:.4f} "
              f"(limit {args.csi_tol} dB)")
        if args.model_seeds:
            # One draw of the estimate has about 0.15 dB of spread at 8K, so the
            # float receiver's mean over further seeds is checked as well.
            spread = model_spread(args, ktot)
            centre = float(np.mean(spread))
            print(f"FIGURE eq mean CSI vs true SNR over {len(spread)} seeds of the float receiver: "
                  f"mean {centre:+.3f} dB, 5 % {np.percentile(spread, 5):+.3f} dB, 95 % "
                  f"{np.percentile(spread, 95):+.3f} dB, {np.mean(np.abs(spread) > args.csi_tol):.0%} "
                  f"of seeds beyond {args.csi_tol} dB (limit {args.csi_tol} dB on the mean)")
            if abs(centre) > args.csi_tol:
                failures.append(f"mean CSI over seeds {centre:+.3f} dB from the true SNR")
        if abs(mean) > args.csi_tol:
            failures.append(f"mean CSI {mean:+.3f} dB from the true SNR")

    # noise variance of the last symbol
    stat = res["S"][0]
    nv_rtl = stat[0] * 2.0 ** stat[1]
    nv_err = 10 * np.log10(nv_rtl / nv_sym[-1])
    print(f"FIGURE eq noise variance vs float {nv_err:+.3f} dB (target 0.1 dB)")
    if abs(nv_err) > 0.1:
        failures.append(f"noise variance {nv_err:.3f} dB")
    # per-carrier MER of the last complete period
    complete = counted // period
    for key in ("M", "N"):
        acc = np.array([row[1] for row in res[key]], dtype=float) / 2**16
        ok = (mer_acc[complete - 1] > 1e-6) & (acc > 0)
        mer_rtl = 10 * np.log10(period / acc[ok])
        mer_flt = 10 * np.log10(period / mer_acc[complete - 1][ok])
        diff = np.abs(mer_rtl - mer_flt)
        print(f"FIGURE eq per-carrier MER vs float table {key}: mean {mer_flt.mean():.2f} dB, "
              f"max difference {diff.max():.3f} dB, median {np.median(diff):.4f} dB (target 0.1 dB)")
        if np.median(diff) > 0.1 or np.percentile(diff, 99) > 0.5:
            failures.append(f"MER table {key}: difference {diff.max():.3f} dB")
    # Every table word belongs to one complete period, exactly as the period
    # word read before and after it says. A read that meets a swap may hold
    # either period.
    for name, key, index in (("A", "M", 0), ("C", "N", 1)):
        exact = period_words(np.array(res[name]["O"]), symbols, args, ktot, period)
        final = np.array([row[1] for row in res[key]])
        word = res["Q"][index][0]
        if word != (complete | period << 16) or not np.array_equal(final, exact[complete - 1]):
            failures.append(f"stream {name}: final table or period word {word:#x} is not "
                            f"period {complete} of {period} symbols")
    if res["Z"][0][0] != 0:
        failures.append(f"{res['Z'][0][0]} nonzero MER table reads after a restart")
    exact = period_words(np.array(res["A"]["O"]), symbols, args, ktot, period)
    # A read whose RAM cycle is the swap cycle returns the period complete
    # before the swap, the one that the period word read before it names.
    bad, swaps, periods_seen, swap_cycle_bad = 0, 0, set(), 0
    for addr, data, before, after, in_swap in res["A"]["R"]:
        allowed = set()
        for word in ({before} if in_swap else {before, after}):
            number, length = word & 0xFFFF, word >> 16
            if number == 0:
                allowed.add(0 if length == 0 else -1)
            elif length == period and number <= len(exact):
                allowed.add(int(exact[number - 1][addr]))
                periods_seen.add(number)
            else:
                allowed.add(-1)
        swaps += before != after
        bad += data not in allowed
        swap_cycle_bad += bool(in_swap) and data not in allowed
    print(f"FIGURE eq table reads in traffic {len(res['A']['R'])}, {swaps} across a swap, "
          f"{res['X'][0][0]} in the swap cycle, {res['Z'][0][0]} nonzero after a restart, "
          f"periods seen {sorted(periods_seen)}, {bad} not a word of the period read beside "
          f"them (target 0), {swap_cycle_bad} reads in the swap cycle not of the period read "
          f"before them (target 0), longest wait {res['W'][0][0]} cycles (limit 64)")
    if bad or res["W"][0][0] > 64 or not res["A"]["R"]:
        failures.append(f"table reads in traffic: {bad} not of a complete period")
    # a test of short periods must meet the swap itself
    if args.mer_period and (swaps == 0 or res["X"][0][0] == 0):
        failures.append("no table read across a swap or in the swap cycle")
    if args.drain:
        failures += check_drain(res, symbols, args, ktot, period, complete)
    beats_n, cycles = res["T"][0]
    print(f"FIGURE eq throughput {cycles / beats_n:.2f} cycles a cell (target 4 or fewer)")
    if cycles / beats_n > 4:
        failures.append("throughput")
    for failure in failures:
        print("ERROR", failure)
    if failures:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
