# ============================================================================
# taps.py : stage errors of the block and the float receiver
# ============================================================================
"""Error of each stage at the accuracy taps, for the block and the receiver.

Every figure is a signal-to-error ratio in dB, formed the same way on both
sides. The verification plan lists the taps and how each error is formed.
"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))),
                                "model"))
import bol_rx  # noqa: E402

FIT_TAPS = 24
FIT_BLOCK = 2048


def db(signal, error):
    return 99.0 if error <= 0 else 10.0 * np.log10(signal / error)


def load_ce(path):
    """Symbols of the estimator tap: header fields and per-carrier rows."""
    symbols = []
    if not os.path.exists(path):
        return symbols
    with open(path) as handle:
        current = None
        rows = []
        for line in handle:
            if line.startswith("T "):
                if current is not None:
                    symbols.append((current, np.array(rows, dtype=float)))
                current = [int(v) for v in line.split()[1:]]
                rows = []
            elif current is not None:
                rows.append([int(v) for v in line.split()])
        if current is not None:
            symbols.append((current, np.array(rows, dtype=float)))
    return symbols


def known_cells(frame, sym, sent):
    """Transmitted value of every active carrier, NaN where none is known."""
    cls = frame.classes(sym)
    x = frame.pilots(sym, cls).astype(complex)
    x[cls == bol_rx.CLS_RT] = np.nan
    data = np.nonzero(cls == bol_rx.CLS_DATA)[0]
    if len(data) != len(sent):
        return None, cls
    x[data] = sent
    return x, cls


def frame_errors(entries, frame, centre_span):
    """Transform and estimate errors of the symbols of one frame.

    entries: sym -> (y, h, x, cls). The mean channel is the average of y / x
    over the symbols, each turned by its own common phase and linear phase
    against the first, so a moved window or a CPE step is not counted.
    """
    syms = sorted(entries)
    k = np.arange(frame.ktot)
    ratio = {}
    for s in syms:
        y, h, x, cls = entries[s]
        ok = np.isfinite(x) & (np.abs(x) > 0)
        r = np.full(frame.ktot, np.nan + 0j)
        r[ok] = y[ok] / x[ok]
        ratio[s] = r
    reference = ratio[syms[0]]
    aligned = []
    for s in syms:
        both = np.isfinite(ratio[s]) & np.isfinite(reference)
        q = np.where(both, ratio[s] * np.conj(reference), 0)
        slope = np.angle(np.sum(q[1:] * np.conj(q[:-1])))
        turn = np.exp(-1j * slope * k)
        gain = np.sum(q * turn) / max(np.sum(np.abs(np.where(both, reference, 0)) ** 2), 1e-30)
        aligned.append((s, turn / gain))
    mean = np.nanmean(np.array([ratio[s] * t for s, t in aligned]), axis=0)
    centre = np.abs(k - frame.ktot // 2) <= centre_span
    out = []
    for s, t in aligned:
        y, h, x, cls = entries[s]
        truth = mean / t
        data = cls == bol_rx.CLS_DATA
        ok = np.isfinite(ratio[s]) & np.isfinite(truth)
        power = np.abs(truth) ** 2
        fft_err = np.abs(ratio[s] - truth) ** 2
        est_err = np.abs(h - truth) ** 2
        row = {"sym": s, "stype": frame.stype(s)}
        for name, mask in (("all", ok & data), ("centre", ok & data & centre),
                           ("other", ok & data & ~centre)):
            row[name] = (float(np.sum(power[mask])), float(np.sum(fft_err[mask])),
                         float(np.sum(est_err[mask])))
        out.append(row)
    return out


def summarize(rows, label, figure):
    for stype, name in ((bol_rx.STYPE_P2, "p2"), (bol_rx.STYPE_DATA, "data"),
                        (bol_rx.STYPE_FC, "fc")):
        picked = [r for r in rows if r["stype"] == stype]
        if not picked:
            continue
        parts = []
        for where in ("all", "centre", "other"):
            p = sum(r[where][0] for r in picked)
            parts.append((db(p, sum(r[where][1] for r in picked)),
                          db(p, sum(r[where][2] for r in picked))))
        figure(f"tap {label} {name}: transform {parts[0][0]:.2f} dB (centre {parts[1][0]:.2f}, "
               f"other {parts[2][0]:.2f}), estimate {parts[0][1]:.2f} dB (centre "
               f"{parts[1][1]:.2f}, other {parts[2][1]:.2f}) over {len(picked)} symbols")


def dut_entries(build, frame, tx_symbols, dut_cells):
    """DUT symbols of the estimator tap, tied to the sent frame by the output cells."""
    by_frame = {}
    for (_, sym, _, exp_cell, exp_h, _), rows in load_ce(
            os.path.join(build, "tap_ce_ch0.txt")):
        if len(rows) != frame.ktot or rows[0, 0] != 0:
            continue
        y = (rows[:, 2] + 1j * rows[:, 3]) * 2.0 ** exp_cell
        h = (rows[:, 4] + 1j * rows[:, 5]) * 2.0 ** exp_h
        cls = frame.classes(sym)
        data = cls == bol_rx.CLS_DATA
        best = None
        for key, (_, cells) in dut_cells.items():
            if key[1] != sym or len(cells) != int(np.sum(data)):
                continue
            with np.errstate(divide="ignore", invalid="ignore"):
                eq = y[data] / h[data]
            miss = float(np.nanmean(np.abs(eq - np.array(cells)) ** 2))
            if best is None or miss < best[0]:
                best = (miss, key)
        if best is None or best[0] > 1e-3 or best[1] not in tx_symbols:
            continue
        x, cls = known_cells(frame, sym, tx_symbols[best[1]][1])
        if x is None:
            continue
        by_frame.setdefault(best[1][0], {})[sym] = (y, h, x, cls)
    return by_frame


def model_entries(taps, frame, tx_symbols):
    by_frame = {}
    for name in taps.files:
        if not name.startswith("y_"):
            continue
        _, tx_frame, sym = name.split("_")
        key = (int(tx_frame), int(sym))
        if key not in tx_symbols:
            continue
        x, cls = known_cells(frame, key[1], tx_symbols[key][1])
        if x is None:
            continue
        by_frame.setdefault(key[0], {})[key[1]] = (taps[name], taps[f"h_{tx_frame}_{sym}"],
                                                   x, cls)
    return by_frame


def stream_error(dut, ref, step=1):
    """Error of dut against the best FIT_TAPS-tap filter of ref, per block.

    ref runs at step times the rate of dut. The lag between the two is found
    by correlation over the second half of the record, after lock, which
    alone is compared. Each block gets its own filter, so slow gain, phase or
    timing changes are not counted, but everything faster is.
    """
    size = min(len(dut), len(ref) // step)
    if size < 8 * FIT_BLOCK:
        return None
    part = slice(size // 2, size)
    length = 1 << int(np.ceil(np.log2(size)))
    best = None
    for phase in range(step):
        coarse = ref[phase::step][:size]
        corr = np.fft.ifft(np.fft.fft(dut[part], length) *
                           np.conj(np.fft.fft(coarse[part], length)))
        peak = int(np.argmax(np.abs(corr)))
        if best is None or abs(corr[peak]) > best[0]:
            best = (abs(corr[peak]), peak if peak <= length // 2 else peak - length, phase)
    _, lag, phase = best

    # A carrier offset between the two turns the phase within a block, which
    # no filter follows, so it is measured over the blocks and taken out
    # before the error is formed.
    half = FIT_TAPS // 2
    blocks = []
    for first in range(size // 2, size - 2 * FIT_BLOCK, FIT_BLOCK):
        n = np.arange(first, first + FIT_BLOCK)
        m = (n - lag) * step + phase
        if m[0] - half >= 0 and m[-1] + half < len(ref) and n[-1] < len(dut):
            blocks.append((n, m))
    if len(blocks) < 4:
        return None
    # The fit is widened by a constant and by a filter of the conjugate, so
    # that the error taken out by each is the DC and the image of the block.
    turn = 0.0
    for _ in range(2):
        sig = 0.0
        err = np.zeros(3)
        angles = []
        for n, m in blocks:
            basis = np.stack([ref[m + t - half] for t in range(FIT_TAPS)], axis=1)
            target = dut[n] * np.exp(-1j * turn * n)
            coeff, *_ = np.linalg.lstsq(basis, target, rcond=None)
            angles.append(np.angle(np.sum(coeff)))
            sig += float(np.sum(np.abs(target) ** 2))
            err[0] += float(np.sum(np.abs(target - basis @ coeff) ** 2))
            wider = np.concatenate((basis, np.ones((FIT_BLOCK, 1))), axis=1)
            coeff, *_ = np.linalg.lstsq(wider, target, rcond=None)
            err[1] += float(np.sum(np.abs(target - wider @ coeff) ** 2))
            wider = np.concatenate((wider, np.conj(basis * np.exp(1j * turn * n)[:, None])),
                                   axis=1)
            coeff, *_ = np.linalg.lstsq(wider, target, rcond=None)
            err[2] += float(np.sum(np.abs(target - wider @ coeff) ** 2))
        used = turn
        centres = np.array([n[FIT_BLOCK // 2] for n, _ in blocks], dtype=float)
        turn += np.polyfit(centres, np.unwrap(angles), 1)[0]
    if sig <= 0:
        return None
    return db(sig, err[0]), lag, used, db(sig, err[0] - err[1]), db(sig, err[1] - err[2]), \
        db(sig, err[2])


def load_stream(path, first, second):
    raw = np.loadtxt(path, dtype=np.int64)
    return (raw[:, first] + 1j * raw[:, second]).astype(complex)


def compare(build, model, dut_cells, tx_symbols, centre_span, figure):
    """Stage figures of the block and the receiver; returns failures."""
    failures = []
    l1 = model.get("l1")
    path = os.path.join(build, "taps_model.npz")
    if not l1 or not os.path.exists(path):
        return ["no receiver taps to compare with"]
    taps = np.load(path)
    frame = bol_rx.Frame(l1["log2n"], l1["guard"], l1["dx"], l1["dy"], l1["p2dx"], l1["np2"],
                         l1["ldata"], l1["fc"], l1.get("ext", False))
    sides = (("DUT", dut_entries(build, frame, tx_symbols, dut_cells)),
             ("model", model_entries(taps, frame, tx_symbols)))
    for label, by_frame in sides:
        rows = []
        for number in sorted(by_frame):
            if len(by_frame[number]) == frame.np2 + frame.ldata:
                rows += frame_errors(by_frame[number], frame, centre_span)
        if not rows:
            failures.append(f"no whole frame at the estimator tap of the {label}")
            continue
        summarize(rows, label, figure)

    # time-domain streams after the front end and after the resampler
    streams = (("front end", "tap_fe_ch0.txt", "fe", 2, bol_rx.ADC_RATE / 2),
               ("resampler", "tap_smp_ch0.txt", "smp", 1, bol_rx.ELEM_RATE))
    for label, name, key, step, rate in streams:
        path = os.path.join(build, name)
        if not os.path.exists(path) or os.path.getsize(path) == 0:
            failures.append(f"no {label} tap written")
            continue
        result = stream_error(load_stream(path, 1, 2), taps[key], step)
        if result is None:
            failures.append(f"{label} tap too short to compare")
            continue
        figure(f"tap stream {label}: output against the receiver {result[0]:.2f} dB (lag "
               f"{result[1]} samples, {FIT_TAPS}-tap fit per {FIT_BLOCK} samples), carrier "
               f"offset against the receiver {result[2] / (2 * np.pi) * rate:+.1f} Hz; parts: "
               f"DC {result[3]:.2f} dB, image {result[4]:.2f} dB, rest {result[5]:.2f} dB")
    return failures
