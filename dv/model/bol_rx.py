#!/usr/bin/env python3
# ============================================================================
# bol_rx.py : floating-point reference receiver
# ============================================================================
"""Float receiver run on the ADC samples that the top-level testbench dumps.

It follows the algorithms of the architecture specification: the C-A-B
correlators of the P1 detector, the integer offset and S1/S2 from the
transform of part A, the guard-interval metric, least-squares pilot estimates
with linear time interpolation and Wiener frequency interpolation, and
zero-forcing equalization. Its results are written as JSON.
"""
import argparse
import json
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bol_tables as tables  # noqa: E402

ADC_RATE = 48.0e6
ELEM_RATE = 64.0e6 / 7.0
DECIM = ADC_RATE / ELEM_RATE          # 5.25 ADC samples per elementary sample
TX_ORIGIN = 64                        # elementary index of the first ADC sample
GAIN_TAU = 2.0e-6

SETTLE = 2048                         # elementary samples of AGC settling
STYPE_P2, STYPE_DATA, STYPE_FC = 1, 2, 3
S1_FEF = 2
S1_MISO = 1
MISO_P2DX = 3
CLS_DATA, CLS_SP, CLS_CP, CLS_P2P, CLS_RT = 0, 1, 2, 3, 5


# ---------------------------------------------------------------------------
# Input conditioning
# ---------------------------------------------------------------------------
def load_adc(path):
    raw = np.loadtxt(path, dtype=np.int64)
    return raw[:, 0].astype(float), raw[:, 1].astype(float), raw[:, 2].astype(float)


def tuner_gain(words):
    """Effective tuner gain in dB, the first-order lag of the testbench tuner."""
    alpha = 1.0 - np.exp(-1.0 / (ADC_RATE * GAIN_TAU))
    target = words / 16.0
    gain = np.empty_like(target)
    state = 20.0
    # The word changes rarely, so each run of one word is a geometric decay
    # towards it, taken in closed form.
    edges = np.concatenate(([0], np.nonzero(np.diff(target))[0] + 1, [len(target)]))
    for first, end in zip(edges[:-1], edges[1:]):
        if end <= first:
            continue
        decay = (1.0 - alpha) ** np.arange(1, end - first + 1)
        gain[first:end] = target[first] + (state - target[first]) * decay
        state = gain[end - 1]
    return gain


def condition(i, q, words, frontend=None, tuner_db=None):
    """DC, IQ and tuner gain removal.

    With frontend (dc, gain_db, phase_deg, adc_w) the testbench's own analog
    errors are inverted exactly; otherwise DC is the record mean and the IQ
    correction is blind. With tuner_db the testbench holds the tuner at that
    gain and ignores the words that the block writes.
    """
    if tuner_db is None:
        amp = 10 ** (tuner_gain(words) / 20.0)
    else:
        amp = 10 ** (tuner_db / 20.0)
    if frontend is not None:
        dc, gain_db, phase_deg, adc_w = frontend
        full = 2.0 ** (adc_w - 1)
        g = 10 ** (gain_db / 40.0)
        ph = np.radians(phase_deg)
        vi = i / full - dc
        vq = q / full + 0.5 * dc
        re = vi / g
        im = (vq * g - re * np.sin(ph)) / np.cos(ph)
        return (re + 1j * im) * full / amp
    i = i - np.mean(i)
    q = q - np.mean(q)
    cross = np.mean(i * q) / np.mean(i * i)
    q = q - cross * i
    q = q * np.sqrt(np.mean(i * i) / np.mean(q * q))
    return (i + 1j * q) / amp


def kaiser(length, beta):
    n = np.arange(length)
    r = 2.0 * n / (length - 1) - 1.0
    return np.i0(beta * np.sqrt(np.clip(1.0 - r * r, 0.0, None))) / np.i0(beta)


def resample(x, sampling_ppm=0.0, half=168):
    """ADC rate to the elementary rate with a Kaiser-windowed sinc."""
    step = DECIM / (1.0 + sampling_ppm * 1e-6)
    count = int((len(x) - 2 * half - 2) / step)
    out = np.empty(count, dtype=complex)
    cutoff = 1.0 / DECIM
    taps = np.arange(-half + 1, half + 1)
    window = kaiser(2 * half + 1, 8.0)
    chunk = 8192

    def kernel(frac):
        tau = taps[None, :] - frac[:, None]
        h = cutoff * np.sinc(cutoff * tau)
        h *= np.interp(tau, np.arange(-half, half + 1), window)
        return h

    # Without a sampling offset the fraction takes a few values only, so the
    # kernel of each is made once and every output row takes its own.
    phases = None
    if sampling_ppm == 0.0:
        t = half + np.arange(count) * step
        fracs = t - np.floor(t)
        values, which = np.unique(fracs, return_inverse=True)
        if len(values) <= 64:
            phases = (kernel(values), which)
    for first in range(0, count, chunk):
        n = np.arange(first, min(first + chunk, count))
        t = half + n * step
        base = np.floor(t).astype(int)
        if phases is None:
            h = kernel(t - base)
        else:
            h = phases[0][phases[1][n]]
        out[n] = np.sum(x[base[:, None] + taps[None, :]] * h, axis=1)
    origin = TX_ORIGIN + half / DECIM
    return out, origin


# ---------------------------------------------------------------------------
# P1
# ---------------------------------------------------------------------------
def moving_sum(x, length):
    c = np.concatenate(([0], np.cumsum(x)))
    out = np.zeros_like(x)
    out[length - 1:] = c[length:] - c[:-length]
    out[:length - 1] = c[1:length]
    return out


def p1_correlate(r):
    """Combined C-A-B product P and normalized metric mu = 16 |P| / E^2,
    indexed by the newest sample of the A-B sum. E is the energy of the 2,590
    samples that the two sums span, scaled by 2048/2590."""
    total = len(r)
    shifted = r * np.exp(-2j * np.pi * np.arange(total) / 1024.0)
    c_ca = np.zeros(total, dtype=complex)
    c_ab = np.zeros(total, dtype=complex)
    c_ca[542:] = shifted[:-542] * np.conj(r[542:])
    c_ab[482:] = shifted[482:] * np.conj(r[:-482])
    s_ca = np.zeros(total, dtype=complex)
    s_ca[1024:] = moving_sum(c_ca, 1024)[:-1024]
    s_ab = moving_sum(c_ab, 1024)
    energy = P1_SPAN_SCALE * moving_sum(np.abs(r) ** 2, P1_SPAN)
    product = np.conj(s_ca) * s_ab
    metric = 16.0 * np.abs(product) / np.maximum(energy, 1e-30) ** 2
    return product, metric


P1_SPAN = 2590           # energy span, r[m-2589] to r[m], every sample of both sums
P1_SPAN_SCALE = 2048.0 / 2590.0   # energy scale, mu at constant power as over 2,048 samples
P1_PRE = 1024            # metric history kept ahead of the trigger
P1_POST = 3072           # samples collected after the trigger
P1_CENTRE = 2338         # region centre less the start of part C, noiseless P1
P1_LEAD = 1928           # region start less the start of part C of the first path
P1_GROUP = 4             # metric samples a history group
P1_GROUPS = 256          # groups in the area sum
P1_FULL = 4095           # samples written before a trigger
P1_AREA = 72             # area limit, in thresholds
P1_GUARD = 3.0 / 4.0     # one group of the area window at this part of the threshold
P1_SEARCH = 65           # integer search, one beyond the range for a wrapped fraction
P1_MATCH = 1024          # largest distance of a detection from the sent P1 it stands for
P1_WIDE = 7.0 / 8.0      # wide region level, in region limits
P1_TURN = 16             # wide region angle tolerance, in 1/256 of a turn
TOP_P1THR = 0.25         # C_P1DET threshold written by the top-level firmware
TOP_P1FRAC = 0.5         # C_P1DET split fraction written by the top-level firmware


def p1_area(metric, base, threshold):
    """Area condition of every sample from base on, as the unit forms it.

    Groups of four samples start at base. At a sample the area sum holds the
    maxima of the last 256 complete groups, not the group of the sample
    itself, and needs at least 72 thresholds and one group at or above 3/4 of
    the threshold. The condition is false until 256 groups are complete."""
    count = (len(metric) - base) // P1_GROUP
    groups = metric[base:base + count * P1_GROUP].reshape(count, P1_GROUP).max(axis=1)
    sums = moving_sum(groups, P1_GROUPS)
    high = moving_sum((groups >= P1_GUARD * threshold).astype(float), P1_GROUPS)
    done = np.arange(len(metric) - base) // P1_GROUP
    area = np.zeros(len(metric) - base, dtype=bool)
    ready = (done >= P1_GROUPS) & (done <= count)
    last = done[ready] - 1
    area[ready] = (sums[last] >= P1_AREA * threshold) & (high[last] > 0)
    return area, ready


def p1_detect(r, threshold=0.6, fraction=0.5, with_kind=False):
    """P1 start positions (first sample of part C) and fractional offsets.

    A detection starts where mu reaches the threshold, or where the area
    condition of p1_area holds, which catches a peak split by an echo into two
    parts below the threshold. Both need 4,095 samples and 256 groups of
    history since the start or the last detection. The start is the centre of
    the region from the first sample of its first group of four to the last
    sample of its last group, in the history of 1,024 samples before the
    trigger to the group that holds the 3,072nd sample after it. A group
    belongs to the region when its maximum reaches fraction times the peak, or
    7/8 of that level with the angle of P at the maximum within 1/16 turn of
    the angle at the peak. The
    weaker part of a peak split by an echo carries the angle of the stronger
    one, while the shoulder that a CW raises does not. Part A is decoded
    from "lead", the first sample of that region, which lands on the first
    path of an echo channel, where part A holds the whole first path. A
    window at the centre cuts both paths and nulls the carriers deeper. The
    fraction is the
    angle of the sum of mu-weighted unit phasors of P over the collected
    samples at or above half the threshold, so both parts of a split peak
    contribute. A detection with no such sample, as after an area trigger
    that comes once the peak has passed, is dropped, and the search starts
    again after its collection as after a report."""
    product, metric = p1_correlate(r)
    found = []
    base = 0
    while base < len(r) - P1_POST:
        area, ready = p1_area(metric, base, threshold)
        ready &= np.arange(base, len(r)) >= P1_FULL
        hit = np.nonzero(ready & ((metric[base:] >= threshold) | area))[0]
        hit = hit[hit + base < len(r) - P1_POST]
        if len(hit) == 0:
            break
        n = int(hit[0]) + base
        collect = slice(n, n + P1_POST + 1)
        peak = float(np.max(metric[collect]))
        part = np.nonzero(metric[collect] >= threshold / 2)[0] + n
        if len(part) == 0:
            base = n + P1_POST + 32
            continue
        phasors = product[part] / np.maximum(np.abs(product[part]), 1e-30) * metric[part]
        frac = np.angle(np.sum(phasors)) / (2 * np.pi)

        # region, groups of the history at the limit, or at the wide level in angle with the peak
        first = base + ((n - P1_PRE - base) // P1_GROUP) * P1_GROUP
        count = (n + P1_POST - first) // P1_GROUP + 1
        span = metric[first:first + count * P1_GROUP]
        groups = np.pad(span, (0, count * P1_GROUP - len(span))).reshape(count, P1_GROUP)
        pick = np.argmax(groups, axis=1)
        level = groups[np.arange(count), pick]
        turn = np.angle(product[np.minimum(first + P1_GROUP * np.arange(count) + pick,
                                           len(r) - 1)]) / (2 * np.pi)
        peak_turn = np.angle(product[n + int(np.argmax(metric[collect]))]) / (2 * np.pi)
        error = np.round(turn * 256.0) - np.round(peak_turn * 256.0)
        error = (error + 128) % 256 - 128
        wide = (level >= P1_WIDE * fraction * peak) & (np.abs(error) <= P1_TURN)
        region = first + P1_GROUP * np.nonzero((level >= fraction * peak) | wide)[0]
        low = region[0]
        high = region[-1] + P1_GROUP - 1
        centre = 0.5 * (low + high)
        entry = {"start": int(round(centre - P1_CENTRE)), "lead": int(low - P1_LEAD),
                 "frac": float(frac), "metric": peak}
        if with_kind:
            entry["trigger"] = n
            entry["kind"] = "threshold" if metric[n] >= threshold else "area"
            entry["terms"] = len(part)
        found.append(entry)
        # the next groups start after the collection and the history scan
        base = n + P1_POST + 32
    return found


def p1_decode(r, start, frac, limit=4.0, margin=0.1, with_ok=False):
    """Integer offset, S1 and S2 from the transform of part A.

    The integer offset is the first largest sum of limited carrier powers.
    S1 and S2 come from correlating the descrambled differential products of
    consecutive map carriers, and the second-order products that skip one
    carrier, with every pattern. Each order is summed per carrier gap before
    squaring, so the constant phase of one gap survives an echo, and the
    second order keeps the pattern visible through carriers nulled by it."""
    part_a = r[start + 542:start + 1566] * np.exp(-2j * np.pi * frac * np.arange(1024) / 1024.0)
    spectrum = np.fft.fft(part_a)
    power = np.abs(spectrum) ** 2
    bound = limit * np.mean(power)
    carriers = tables.p1_carrier_map()
    bins = carriers - tables.P1_CENTRE
    scores = [np.sum(np.minimum(power[(bins + shift) % 1024], bound))
              for shift in range(-P1_SEARCH, P1_SEARCH + 1)]
    shift = int(np.argmax(scores)) - P1_SEARCH
    cells = spectrum[(bins + shift) % 1024]

    def clip(values):
        return np.clip(values.real, -bound, bound) + 1j * np.clip(values.imag, -bound, bound)

    scramble = 1 - 2 * tables.p1_scramble()
    first = np.zeros(len(cells), dtype=complex)
    first[1:] = clip(cells[1:] * np.conj(cells[:-1])) * scramble[1:]
    second = np.zeros(len(cells), dtype=complex)
    second[2:] = clip(cells[2:] * np.conj(cells[:-2])) * scramble[2:] * scramble[1:-1]
    # gap classes 1 to 5 and 6 or more, second order 2 to 7 and 8 or more
    gap1 = np.zeros(len(cells), dtype=int)
    gap1[1:] = np.minimum(np.diff(carriers), 6) - 1
    gap2 = np.zeros(len(cells), dtype=int)
    gap2[2:] = np.minimum(carriers[2:] - carriers[:-2], 8) - 2

    def pattern_metric(stretches):
        sums1 = np.zeros(6, dtype=complex)
        sums2 = np.zeros(7, dtype=complex)
        for items, signs in stretches:
            # the first item of a stretch is the phase reference only
            np.add.at(sums1, gap1[items[1:]], first[items[1:]] * signs[1:])
            np.add.at(sums2, gap2[items[2:]], second[items[2:]] * signs[2:] * signs[1:-1])
        return float(np.sum(np.abs(sums1) ** 2) + np.sum(np.abs(sums2) ** 2))

    s1_metric = []
    for pattern in tables.s1_patterns():
        signs = 1 - 2 * pattern
        s1_metric.append(pattern_metric([(np.arange(0, 64), signs),
                                         (np.arange(319, 384), np.concatenate(([1], signs)))]))
    s2_metric = []
    for pattern in tables.s2_patterns():
        signs = 1 - 2 * pattern
        s2_metric.append(pattern_metric([(np.arange(63, 320), np.concatenate(([1], signs)))]))

    def clear(values):
        ordered = np.sort(values)
        return ordered[-1] - ordered[-2] >= margin * ordered[-1] and ordered[-1] > ordered[-2]

    s1 = int(np.argmax(s1_metric))
    s2 = int(np.argmax(s2_metric))
    if with_ok:
        return shift, s1, s2, bool(clear(s1_metric) and clear(s2_metric))
    return shift, s1, s2


# ---------------------------------------------------------------------------
# Guard interval
# ---------------------------------------------------------------------------
GI_FRACTIONS = ((1, 4), (19, 128), (1, 8), (19, 256), (1, 16), (1, 32), (1, 128))
GI_RUN = 12
GI_MISS_MAX = 2
P1_LEN = 2048
# a carry waits this long for its P1 detection, which arrives this late
GI_P1_WAIT = 8192
GI_P1_DELAY = 4810


def _gi_metric(r, start, stop, n, length, rho):
    """Float guard-interval metric of the adaptive synchronization reference
    at samples start to stop - 1: |P| - rho / 2 E over a window of length."""
    lo = start - length + 1 - n
    seg = r[lo:stop]
    prod = seg[n:] * np.conj(seg[:-n])
    energy = np.abs(seg[n:]) ** 2 + np.abs(seg[:-n]) ** 2
    cp = np.concatenate(([0], np.cumsum(prod)))
    ce = np.concatenate(([0.0], np.cumsum(energy)))
    p = cp[length:] - cp[:-length]
    e = ce[length:] - ce[:-length]
    return p, e, np.abs(p) - rho / 2 * e


def guard_detect(r, frame_start, log2n, thr=0.4, avg=3, t2=True, fractions=GI_FRACTIONS,
                 limit=None, p1_starts=()):
    """Guard by the run rule of the guard-interval unit specification
    (section 3.1) on a floating-point metric: periods of N + N_G from
    frame_start, the first maximum of each period as its peak, anchored runs
    with a tolerance of 3 N_G / 4, GI_RUN hits to find, and the filter length
    shortened on a low average peak or a broken run. p1_starts are the
    detected P1 starts, each known GI_P1_DELAY samples later, which confirm
    a carry."""
    n = 1 << log2n
    p1_starts = sorted(p1_starts)

    def confirmed(peak, now):
        known = [s for s in p1_starts if s + GI_P1_DELAY <= now]
        return bool(known) and P1_LEN + n // 2 <= peak - known[-1] <= P1_LEN + 4 * n

    stop_all = len(r) if limit is None else min(len(r), limit)
    hyps = []
    for num, den in fractions:
        g = n * num // den
        if g:
            hyps.append(dict(g=g, ng=n + g, length=g, lmin=max(g >> 2, 1), step=max(g >> 3, 1),
                             rho=None, nev=0, start=frame_start, anchored=False, pred=0,
                             hits=0, missed=0, acc=0j, pend=None))
    found = None
    # periods are walked in time order so the first run to complete wins
    pending = {h: max(hyp["start"], n + hyp["length"]) for h, hyp in enumerate(hyps)}
    while True:
        best = None
        for h, hyp in enumerate(hyps):
            end = pending[h] + hyp["ng"]
            if end <= stop_all and (best is None or (end, h) < best):
                best = (end, h)
        if best is None:
            break
        end, h = best
        hyp = hyps[h]
        begin = pending[h]
        pending[h] = end
        rho = hyp["rho"] if hyp["rho"] is not None else 1.0
        p, e, m = _gi_metric(r, begin, end, n, hyp["length"], rho)
        k = int(np.argmax(m))
        peak = begin + k
        q = min(2 * abs(p[k]) / e[k], 4095 / 4096) if e[k] > 0 else 0.0
        if hyp["nev"] == 0:
            hyp["rho"] = q
        else:
            shift = min(hyp["nev"].bit_length() - 1, avg)
            hyp["rho"] += (q - hyp["rho"]) / (1 << shift)
        hyp["nev"] += 1
        tol = hyp["g"] / 2 + hyp["g"] / 4
        delta = peak - hyp["pred"]
        near = hyp["anchored"] and abs(delta) <= tol
        in_carry = (t2 and hyp["anchored"]
                    and any(abs(delta - P1_LEN + j * hyp["ng"]) <= hyp["g"] / 4 for j in range(3)))
        pend_open = hyp["pend"] is not None and not confirmed(hyp["pend"], end)
        expire = pend_open and peak - hyp["pend"] >= GI_P1_WAIT
        # a confirmed carry wins over a peak also within the tolerance
        take = in_carry and confirmed(peak, end) and not pend_open
        cons = near and not take
        carry = in_carry and (not near or take) and not pend_open
        hit = (cons or carry) and q >= thr and not expire
        broken = hyp["anchored"] and not hit and (hyp["missed"] == GI_MISS_MAX or expire)
        if carry:
            pend_next = None if confirmed(peak, end) else peak
        else:
            pend_next = hyp["pend"] if pend_open else None
        hyp["pend"] = hyp["pend"] if pend_open else None
        if (hyp["rho"] < thr or broken) and hyp["length"] > hyp["lmin"]:
            hyp["length"] = max(hyp["length"] - hyp["step"], hyp["lmin"])
            hyp["anchored"] = False
            hyp["hits"] = 0
            hyp["pend"] = None
            # the sums refill over one period, as in the block
            pending[h] = end + hyp["ng"]
        elif hit:
            hyp["pred"] = (peak if carry else hyp["pred"]) + hyp["ng"]
            hyp["hits"] += 1
            hyp["missed"] = 0
            hyp["acc"] += p[k]
            hyp["pend"] = pend_next
            if hyp["hits"] >= GI_RUN and pend_next is None and found is None:
                found = h
                break
        elif hyp["anchored"] and hyp["missed"] < GI_MISS_MAX and not expire:
            hyp["pred"] += hyp["ng"]
            hyp["missed"] += 1
        else:
            hyp["anchored"] = q >= thr
            hyp["pred"] = peak + hyp["ng"]
            hyp["hits"] = 0
            hyp["missed"] = 0
            hyp["pend"] = None
            hyp["acc"] = p[k] if hyp["anchored"] else 0j
    if found is None:
        return None, 0.0, 0.0
    hyp = hyps[found]
    # P correlates each sample with the one N earlier, so its phase is +2 pi eps
    fine = np.angle(hyp["acc"]) / (2 * np.pi)
    return hyp["g"], float(hyp["rho"]), float(fine)


def guard_p2(r, p1_start, log2n, thr=0.4, fractions=GI_FRACTIONS):
    """Guard from the P2 guard after the P1 at p1_start, by the segment rule
    of the guard-interval unit specification (section 3.5): the correlation
    of the copy from the P2 start to every listed guard at its best lag, the
    segments between consecutive guards and one of the shortest guard past
    the longest, the last high segment taken when every later one is low.
    Returns the guard, or None where the rule refuses."""
    n = 1 << log2n
    span = {15: 2, 14: 1}.get(log2n, 0)
    guards = sorted({n * num // den for num, den in fractions if 0 < n * num // den < 8192})
    ends = guards + [guards[-1] + guards[0]]
    a = p1_start + P1_LEN
    if a + n + ends[-1] + span > len(r) or a - span < 0:
        return None
    k = np.arange(ends[-1])
    late = r[a + n + k]
    cp = [np.concatenate(([0], np.cumsum(late * np.conj(r[a + k - d])))) for d in range(-span, span + 1)]
    ce = np.concatenate(([0.0], np.cumsum(np.abs(late) ** 2 + np.abs(r[a + k]) ** 2)))
    # cumulative magnitude at the best lag, the tail from the longest sum shifted
    mags = [max(abs(c[g]) for c in cp) for g in guards]
    tail = max(abs(c[ends[-1]] - c[guards[0]]) for c in cp)
    prev_m, prev_e = 0.0, 0.0
    qmax, cand = 0.0, None
    for i, g in enumerate(ends):
        tail_seg = i == len(guards)
        if tail_seg:
            dm = tail - mags[-1] + mags[0]
            de = ce[g] - ce[guards[-1]]
        else:
            dm = mags[i] - prev_m
            de = ce[g] - prev_e
        q = min(2 * dm / de, 4095 / 4096) if dm > 0 and de > 0 else 0.0
        qmax = max(q, qmax)
        high = not tail_seg and q >= thr and 8 * q >= 7 * qmax
        low = cand is not None and 4 * q <= cand[1]
        if tail_seg:
            # the tail counts only behind the longest guard
            if cand is not None and cand[0] == guards[-1] and not low:
                cand = None
        elif high:
            cand = (g, q)
        elif not low:
            cand = None
        if not tail_seg:
            prev_m, prev_e = mags[i], ce[g]
    return cand[0] if cand is not None else None


# ---------------------------------------------------------------------------
# Carrier maps
# ---------------------------------------------------------------------------
# Continual pilots that a test adds to the table set of every T2 size, as the
# testbench's +cp_run does
EXTRA_CP = []


class Frame:
    def __init__(self, log2n, guard, dx, dy, p2dx, np2, ldata, fc, ext=False, seed=0x7FF,
                 miso=False):
        self.miso = miso
        self.n = 1 << log2n
        self.log2n = log2n
        self.guard = guard
        self.dx, self.dy, self.p2dx = dx, dy, p2dx
        self.np2, self.ldata, self.fc = np2, ldata, fc
        self.ktot = tables.k_total(log2n, ext)
        self.cp = np.zeros(self.ktot, dtype=bool)
        # continual pilots of the data symbols, by pilot pattern
        self.cp[tables.cp_positions(log2n, ext, tables.pilot_pattern(dx, dy))] = True
        self.cp[[k for k in EXTRA_CP if k < self.ktot]] = True
        self.w = tables.ref_prbs(self.ktot, seed)
        self.pn = tables.pn_sequence()
        amp, _ = tables.amplitudes()
        self.amp = amp

    def stype(self, sym):
        if sym < self.np2:
            return STYPE_P2
        if self.fc and sym == self.np2 + self.ldata - 1:
            return STYPE_FC
        return STYPE_DATA

    def classes(self, sym):
        k = np.arange(self.ktot)
        cls = np.zeros(self.ktot, dtype=int)
        st = self.stype(sym)
        if st == STYPE_DATA:
            cls[self.cp] = CLS_CP
        if st == STYPE_P2:
            pil = (k % self.p2dx) == 0
            pil[-1] = True
            cls[pil] = CLS_P2P
        elif st == STYPE_FC:
            pil = (k % self.dx) == 0
            pil[0] = pil[-1] = True
            cls[pil] = CLS_P2P
        else:
            sp = (k % (self.dx * self.dy)) == self.dx * (sym % self.dy)
            sp[0] = sp[-1] = True
            cls[sp] = CLS_SP
        return cls

    def pilots(self, sym, cls):
        sign = 1.0 - 2.0 * (self.w ^ self.pn[sym])
        amp = np.zeros(self.ktot)
        st = self.stype(sym)
        amp[cls == CLS_SP] = self.amp["sp"]
        amp[cls == CLS_CP] = self.amp["cp"]
        amp[cls == CLS_P2P] = self.amp["p2"] if st == STYPE_P2 else self.amp["fc"]
        return sign * amp

    def symbol_length(self):
        return self.n + self.guard

    def frame_length(self):
        return 2048 + (self.np2 + self.ldata) * self.symbol_length()


# ---------------------------------------------------------------------------
# Channel estimation
# ---------------------------------------------------------------------------
def wiener_coeff(spacing, bank):
    """Float coefficients of one bank, as the table images are made."""
    return tables.wiener_banks(spacing, 1024, 256)[bank]


def miso_wiener_coeff(spacing, bank):
    """Float coefficients of one MISO bank, as the MISO table images are made."""
    return tables.miso_wiener_banks(spacing, 1024, 256)[bank]


def freq_interp(columns, values, spacing, ktot, coeff):
    """Wiener interpolation from estimates on carriers that are multiples of spacing."""
    grid = np.zeros(ktot // spacing + 2, dtype=complex)
    idx = columns // spacing
    grid[idx] = values
    last = (ktot - 1) // spacing
    k = np.arange(ktot)
    base = k // spacing
    phase = k % spacing
    h = np.zeros(ktot, dtype=complex)
    for t in range(tables.WIENER_TAPS):
        col = np.clip(base + t - 3, 0, last)
        h += coeff[phase, t] * grid[col]
    return h


def miso_interp(values, spacing, ktot, coeff):
    """Both transmitters' channels from the columns of one MISO symbol.

    Column j (carrier j * spacing) carries H1 + H2 for even j and H1 - H2 for
    odd j. The taps of odd t sum the class of the carrier's own column (A),
    those of even t the other class (B), with H1 = (A + B) / 2 and
    H2 = (-1)^j (A - B) / 2. An index i below 0 takes column i mod 2, and one
    above the last column L takes L when i - L is even and L - 1 when odd, so
    the edge keeps the class of the tap.
    """
    last = len(values) - 1
    k = np.arange(ktot)
    base = k // spacing
    phase = k % spacing
    own = np.zeros(ktot, dtype=complex)
    other = np.zeros(ktot, dtype=complex)
    for t in range(tables.WIENER_TAPS):
        col = base + t - 3
        col = np.where(col < 0, col % 2, col)
        col = np.where(col > last, np.where((col - last) % 2 == 0, last, last - 1), col)
        term = coeff[phase, t] * values[col]
        if t in tables.MISO_OWN_TAPS:
            own += term
        else:
            other += term
    sign = np.where(base % 2 == 1, -1.0, 1.0)
    return 0.5 * (own + other), 0.5 * sign * (own - other)


def column_values(estimate, spacing, ktot):
    """H1 + H2 on columns of even index and H1 - H2 on odd ones, every carrier."""
    k = np.arange(ktot)
    sign = np.where(((k // spacing) % 2) == 1, -1.0, 1.0)
    return estimate[0] + sign * estimate[1]


def alamouti(y, h1, h2):
    """Combined cells of carrier pairs (A, B) in order, with their gain.

    The first transmitter sends (x_A, x_B) and the second (-conj(x_B),
    conj(x_A)). An unpaired last cell is equalized with the first channel.
    """
    x = np.zeros(len(y), dtype=complex)
    gain = np.zeros(len(y))
    pairs = len(y) // 2 * 2
    a = np.arange(0, pairs, 2)
    b = a + 1
    den_a = np.abs(h1[a]) ** 2 + np.abs(h2[b]) ** 2
    den_b = np.abs(h1[b]) ** 2 + np.abs(h2[a]) ** 2
    x[a] = (np.conj(h1[a]) * y[a] + h2[b] * np.conj(y[b])) / den_a
    x[b] = (np.conj(h1[b]) * y[b] - h2[a] * np.conj(y[a])) / den_b
    gain[a] = den_a
    gain[b] = den_b
    if pairs < len(y):
        x[-1] = y[-1] / h1[-1]
        gain[-1] = np.abs(h1[-1]) ** 2
    return x, gain


OUT_LIMIT = 8.0
FIRST_PATH_DB = 12.0


# ---------------------------------------------------------------------------
# Centre-carrier line
# ---------------------------------------------------------------------------
# Twelve-point Lagrange weights at the centre from one to six column steps on
# either side, and the largest shift of the average, as the firmware sets it
CENTRE_WEIGHTS = (6 / 7, -15 / 28, 5 / 21, -1 / 14, 1 / 77, -1 / 924)
CENTRE_SHIFT = 4


class CentreLine:
    """Average of the line at the centre carrier, measured on the pilots.

    The line is measured on symbols whose own pilots give the columns and
    subtracted from the centre carrier of every later symbol, as bol_chest
    does once the configuration carries data symbols.
    """

    def __init__(self, shift=CENTRE_SHIFT):
        self.value = None
        self.gear = 0
        self.count = 0
        self.shift = shift

    def subtract(self, y, centre):
        if self.value is None:
            return 0.0
        y[centre] -= self.value
        return self.value

    def measure(self, h_at, y_centre, x_centre, subtracted, centre, step, advance, n):
        """h_at(k): the column estimate at carrier k, before the turn."""
        h = 0.0
        for m, weight in enumerate(CENTRE_WEIGHTS, start=1):
            for side in (1, -1):
                turn = np.exp(2j * np.pi * side * m * step * advance / n)
                h += weight * h_at(centre + side * m * step) * turn
        line = y_centre - h * x_centre + subtracted
        # the n-th measurement is taken with a gain of 2^-ceil(log2 n)
        if self.value is None:
            self.value = line
            self.gear = min(1, self.shift)
            self.count = 1
        else:
            self.value += (line - self.value) / 2.0 ** self.gear
            if self.gear < self.shift:
                self.count += 1
                if self.count == 2 ** self.gear:
                    self.gear += 1


def saturate(cells):
    """Equalized cells limited to the range of the cell interface (signed Q3.12).

    Zero-forcing at the notch of a 0 dB echo gives cells far outside any
    constellation. The block saturates them at its output, and the receiver
    does the same so that both MER figures count the same error there.
    """
    limit = OUT_LIMIT - 2.0 ** -12
    return np.clip(cells.real, -OUT_LIMIT, limit) + 1j * np.clip(cells.imag, -OUT_LIMIT, limit)


def window_move(taps, spacing, advance):
    """Window move in samples from the tap powers of one impulse response.

    Taps are read as delays within half a span either side of the advance,
    where the window places the midpoint of the first and last path, and the
    paths are the taps within FIRST_PATH_DB of the strongest. spacing is the
    delay between taps in samples."""
    period = len(taps) * spacing
    lower = advance - period / 2
    delay = np.mod(np.arange(len(taps)) * spacing - lower, period) + lower
    strong = taps >= 10 ** (-FIRST_PATH_DB / 10) * taps.max()
    midpoint = 0.5 * (np.min(delay[strong]) + np.max(delay[strong]))
    return int(np.floor(midpoint + 0.5)) - advance


class Receiver:
    def __init__(self, r, frame, wbank, advance):
        self.r = r
        self.f = frame
        self.wbank = wbank
        self.advance = advance
        # P2 symbols use the next bank, loaded for the P2 pilot spacing. A
        # MISO bank interpolates each sign class of columns apart.
        coeff = miso_wiener_coeff if frame.miso else wiener_coeff
        self.coeff_dx = coeff(frame.dx, wbank)
        self.coeff_p2 = coeff(frame.p2dx, (wbank + 1) % 8)
        # the acquisition configuration (no data symbols) is not corrected
        self.centre = CentreLine() if frame.ldata else None
        # accuracy taps: transform output and estimate of every symbol
        self.taps = None
        # time-filtered pilot columns of the data symbols of the last frame,
        # before the turn, which the impulse response is taken from
        self.columns = {}

    def spectrum(self, start):
        f = self.f
        x = self.r[start:start + f.n]
        if len(x) < f.n:
            return None
        spec = np.fft.fft(x) / np.sqrt(f.n)
        bins = (np.arange(f.ktot) - (f.ktot - 1) // 2) % f.n
        return spec[bins]

    def first_path(self, y, sym):
        """Window move that places the path midpoint at the advance, from the P2 pilots."""
        f = self.f
        cls = f.classes(sym)
        ref = f.pilots(sym, cls)
        cols = np.arange(0, f.ktot, f.p2dx)
        h = y[cols] / ref[cols]
        span = f.n // f.p2dx
        if f.miso:
            # both classes, H1 + H2 from the columns of even index and H1 - H2
            # from the odd ones, so transmitters in antiphase are still seen
            span = f.n // (2 * f.p2dx)
            taps = (np.abs(np.fft.ifft(h[0::2], span)) ** 2
                    + np.abs(np.fft.ifft(h[1::2], span)) ** 2)
            return window_move(taps, f.n / (2 * f.p2dx * span), self.advance)
        taps = np.abs(np.fft.ifft(h, span)) ** 2
        return window_move(taps, f.n / (f.p2dx * span), self.advance)

    def centre_frame(self, ys, cls, ref):
        f = self.f
        centre = (f.ktot - 1) // 2
        pilot = (CLS_SP, CLS_CP, CLS_P2P)
        for s, y in enumerate(ys):
            subtracted = self.centre.subtract(y, centre)
            st = f.stype(s)
            spacing = f.p2dx if st == STYPE_P2 else f.dx
            if st == STYPE_DATA or cls[s][centre] not in pilot or centre % spacing:
                continue
            step = 2 * spacing if f.miso else spacing
            self.centre.measure(lambda k, s=s: ys[s][k] / ref[s][k], y[centre],
                                ref[s][centre], subtracted, centre, step, self.advance, f.n)

    def run_frame(self, frame_start, window_shift):
        """Equalized data cells of every symbol of one frame."""
        f = self.f
        symlen = f.symbol_length()
        nsym = f.np2 + f.ldata
        ys = []
        for sym in range(nsym):
            start = frame_start + 2048 + sym * symlen + f.guard - self.advance + window_shift
            y = self.spectrum(start)
            if y is None:
                return None
            ys.append(y)
        cls = [f.classes(s) for s in range(nsym)]
        ref = [f.pilots(s, cls[s]) for s in range(nsym)]

        # The banks fit a profile centred on zero delay, so the pilots are
        # turned by the window advance, where the window places the first path
        last_p2 = f.np2 - 1
        k = np.arange(f.ktot)
        rot = np.exp(2j * np.pi * k * self.advance / f.n)

        # centre-carrier line, measured on the P2 and closing pilots
        if self.centre is not None:
            self.centre_frame(ys, cls, ref)

        # P2 and closing symbols from their own pilots
        own = {}
        for s in range(nsym):
            st = f.stype(s)
            if st in (STYPE_P2, STYPE_FC):
                spacing = f.p2dx if st == STYPE_P2 else f.dx
                coeff = self.coeff_p2 if st == STYPE_P2 else self.coeff_dx
                cols = np.arange(0, f.ktot, spacing)
                h = ys[s][cols] / ref[s][cols] * rot[cols]
                if f.miso:
                    own[s] = tuple(part / rot for part in miso_interp(h, spacing, f.ktot, coeff))
                else:
                    own[s] = freq_interp(cols, h, spacing, f.ktot, coeff) / rot

        # scattered-pilot columns, linear in time between observations
        cols = np.arange(0, f.ktot, f.dx)
        data_syms = [s for s in range(nsym) if f.stype(s) == STYPE_DATA]
        obs = {}
        for s in data_syms:
            sp = np.nonzero(cls[s] == CLS_SP)[0]
            obs[s] = dict(zip(sp.tolist(), (ys[s][sp] / ref[s][sp]).tolist()))
        p2_est = own[last_p2]
        fc_sym = nsym - 1 if f.fc else None
        fc_est = own[fc_sym] if f.fc else None
        if f.miso:
            # a data column carries the sum or the difference, so the P2 and
            # closing estimates are combined the same way at its carrier
            p2_est = column_values(own[last_p2], f.dx, f.ktot)
            if f.fc:
                fc_est = column_values(own[fc_sym], f.dx, f.ktot)
        out = {}
        for s in range(nsym):
            st = f.stype(s)
            if st != STYPE_DATA:
                h = own[s]
            else:
                hc = np.zeros(len(cols), dtype=complex)
                for i, c in enumerate(cols.tolist()):
                    earlier = [t for t in data_syms if t <= s and c in obs[t]]
                    later = [t for t in data_syms if t >= s and c in obs[t]]
                    if earlier:
                        t0, h0 = earlier[-1], obs[earlier[-1]][c]
                    else:
                        t0, h0 = last_p2, p2_est[c]
                    if later:
                        t1, h1 = later[0], obs[later[0]][c]
                    elif fc_sym is not None:
                        t1, h1 = fc_sym, fc_est[c]
                    else:
                        t1, h1 = t0, h0
                    hc[i] = h0 if t1 == t0 else h0 + (h1 - h0) * (s - t0) / (t1 - t0)
                self.columns[s] = hc
                if f.miso:
                    h = tuple(part / rot for part in miso_interp(hc * rot[cols], f.dx, f.ktot,
                                                                 self.coeff_dx))
                else:
                    h = freq_interp(cols, hc * rot[cols], f.dx, f.ktot, self.coeff_dx) / rot
            data = cls[s] == CLS_DATA
            if f.miso:
                cells, gain = alamouti(ys[s][data], h[0][data], h[1][data])
                out[s] = (st, saturate(cells), gain)
            else:
                out[s] = (st, saturate(ys[s][data] / h[data]), np.abs(h[data]) ** 2)
            if self.taps is not None:
                self.taps[s] = (ys[s], h)
        return out


def channel_snr(frame, symbols, tx_symbols, tx_frame):
    """Channel SNR of the data cells of each symbol of a frame, |H|^2 / sigma^2.

    symbols: sym -> (y, h) from run_frame. On a static channel the mean of
    y / x over the frame, each symbol scaled and turned by its own complex
    gain, is the channel free of the estimate's noise, so the error of
    y against it is the channel noise alone. The mean holds each cell with its
    own weight, which takes that share of the noise out of the error, and the
    share is given back. Symbols whose cells are not known give no figure.
    """
    known = {}
    for sym, (y, _) in symbols.items():
        sent = tx_symbols.get((tx_frame, sym))
        cls = frame.classes(sym)
        data = cls == CLS_DATA
        if sent is None or len(sent[1]) != int(np.sum(data)):
            continue
        x = frame.pilots(sym, cls).astype(complex)
        x[data] = sent[1]
        ok = (np.abs(x) > 0) & (cls != CLS_RT)
        ratio = np.full(frame.ktot, np.nan + 0j)
        ratio[ok] = y[ok] / x[ok]
        known[sym] = (ratio, x, data)
    if len(known) < 2:
        return {}
    # least-squares mean, each cell weighted by its power, so that the inner
    # points of a constellation do not carry their larger ratio noise into it;
    # the gains are fitted against the mean with the same weights
    def weighted_mean(turns):
        num = np.zeros(frame.ktot, dtype=complex)
        den = np.zeros(frame.ktot)
        for sym, (ratio, x, _) in known.items():
            ok = np.isfinite(ratio)
            power = np.where(ok, np.abs(x) ** 2, 0.0)
            num += np.where(ok, ratio * turns[sym], 0) * power
            den += power
        return np.where(den > 0, num / np.maximum(den, 1e-30), np.nan), den

    turns = {sym: np.ones(frame.ktot, dtype=complex) for sym in known}
    for _ in range(3):
        mean, den = weighted_mean(turns)
        for sym, (ratio, x, _) in known.items():
            both = np.isfinite(ratio) & np.isfinite(mean)
            q = np.where(both, ratio * np.conj(mean) * np.abs(x) ** 2, 0)
            scale = np.sum(np.where(both, np.abs(mean * x) ** 2, 0))
            turns[sym] = turns[sym] * scale / np.sum(q * turns[sym])
    mean, den = weighted_mean(turns)
    out = {}
    for sym, (ratio, x, data) in known.items():
        truth = mean / turns[sym]
        power = np.abs(x[data]) ** 2
        noise = np.sum(np.abs(ratio[data] - truth[data]) ** 2 * power)
        share = np.sum(1.0 - power / den[data])
        out[sym] = float(np.mean(np.abs(truth[data]) ** 2) / max(noise / share, 1e-30))
    return out


# ---------------------------------------------------------------------------
# L1 signalling
# ---------------------------------------------------------------------------
L1_BITS = 160
L1_REPEAT = 4
L1_CLIP = 2.0
L1_SCR_SEED = 0x2A5
L1_MULT = (1, 67, 113, 29)
L1_ADD = (0, 53, 107, 31)


def l1_bit_of():
    """Bit index of every L1 cell: copy r of bit b lies on cell
    L1_BITS r + (L1_MULT[r] b + L1_ADD[r]) mod L1_BITS."""
    bit_of = np.zeros(L1_BITS * L1_REPEAT, dtype=int)
    for r in range(L1_REPEAT):
        for b in range(L1_BITS):
            bit_of[L1_BITS * r + (L1_MULT[r] * b + L1_ADD[r]) % L1_BITS] = b
    return bit_of


def l1_soft(cells, csi):
    """Soft values of the L1 bits from P2 symbol 0, as the firmware stand-in forms them.

    The copies of a bit lie on the cells of l1_bit_of(), each sign scrambled
    by the reference-sequence generator loaded with L1_SCR_SEED. Each real
    part is clipped to L1_CLIP and weighted by the CSI of its cell, and the
    copies are summed.
    """
    copies = min(L1_REPEAT, len(cells) // L1_BITS)
    count = L1_BITS * copies
    sign = 1.0 - 2.0 * tables.ref_prbs(count, L1_SCR_SEED)
    value = np.clip(np.real(cells[:count]) * sign, -L1_CLIP, L1_CLIP) * csi[:count]
    soft = np.zeros(L1_BITS)
    np.add.at(soft, l1_bit_of()[:count], value)
    return soft


def l1_words(bits):
    """Five register images from 160 decided bits, bit b in word b / 32."""
    return [int(sum(int(bits[32 * w + b]) << b for b in range(32))) for w in range(5)]


HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "sw", "bol_regs.h")


def header_fields(path=HEADER):
    """Word index, shift and mask of every CFG_ field, from the register header."""
    with open(path) as handle:
        text = handle.read()
    define = dict(re.findall(r"#define\s+(BOL_\w+)\s+(\S+)", text))
    fields = {}
    for name in re.findall(r"#define\s+BOL_CFG_(\w+)_SHIFT\b", text):
        register = define[f"BOL_CFG_{name}_REG"]
        offset = int(define[register].rstrip("uU"), 0)
        fields[name] = (offset // 4, int(define[f"BOL_CFG_{name}_SHIFT"]),
                        int(define[f"BOL_CFG_{name}_MASK"].rstrip("uU"), 0))
    return fields


def frame_from_words(words):
    """Frame fields from the L1 register images, decoded with the header's fields."""
    fields = header_fields()

    def field(name):
        index, shift, mask = fields[name]
        return (words[index] & mask) >> shift if index < len(words) else 0

    return {
        "log2n": field("LOG2"), "ext": bool(field("EXT")), "constel": field("CONST"),
        "causal": field("CAUSAL"), "wbank": field("WBANK"), "fc": field("FC"),
        "guard": field("GI"), "dx": field("DX"), "dy": field("DY"), "p2dx": field("P2DX"),
        "ldata": field("LDATA"), "np2": field("NP2"), "fefint": field("FEFINT"),
        "ktot": field("KTOT"), "miso": field("MISO"),
    }


# ---------------------------------------------------------------------------
# Transmitted cells
# ---------------------------------------------------------------------------
def decide(cells, constel):
    """Nearest point of the square grid of unit average power, per axis."""
    levels = 2 << constel
    step = 2.0 / np.sqrt(2.0 * (levels * levels - 1) / 3.0)
    top = (levels - 1) / 2.0

    def axis(value):
        index = np.clip(np.round(value / step - 0.5) + 0.5, -top, top)
        return index * step

    return axis(cells.real) + 1j * axis(cells.imag)


def load_fef(path):
    """FEF parts of the transmitted record: number, frame before, start, length."""
    parts = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("E "):
                v = [int(x) for x in line.split()[1:]]
                parts.append({"fef": v[0], "after": v[1], "start": v[2], "len": v[3]})
    return parts


def load_tx(path):
    frames = {}
    symbols = {}
    with open(path) as handle:
        lines = handle.read().split("\n")
    i = 0
    while i < len(lines):
        line = lines[i]
        if line.startswith("F "):
            v = [int(x) for x in line.split()[1:]]
            frames[v[0]] = {"log2n": v[1], "guard": v[2], "dx": v[3], "dy": v[4], "p2dx": v[5],
                            "np2": v[6], "ldata": v[7], "fc": v[8], "constel": v[9],
                            "start": v[10], "miso": v[11] if len(v) > 11 else 0}
            i += 1
        elif line.startswith("S "):
            v = [int(x) for x in line.split()[1:]]
            count = v[4]
            values = np.array([[float(a) for a in lines[i + 1 + c].split()] for c in range(count)])
            cells = values[:, 0] + 1j * values[:, 1] if count else np.zeros(0, dtype=complex)
            symbols[(v[0], v[1])] = (v[2], cells)
            i += 1 + count
        else:
            i += 1
    return frames, symbols


# ---------------------------------------------------------------------------
# Whole run
# ---------------------------------------------------------------------------
def run(adc_path, tx_path, advance_div=16, wbank=None, sampling_ppm=0.0, frontend=None,
        genie_offset=None, tap_path=None, cir_symbol=None, keep_cells=False, offset_step=None,
        cir_symbols=(), tuner_db=None, p2_spacing=None):
    """Receives the dumped record.

    With genie_offset (carriers of the FFT size sent) the carrier offset is
    removed by that value instead of the estimate, and sampling_ppm gives the
    true sampling offset, which makes a genie-synchronized receiver. With
    tap_path the conditioned input, the elementary-rate stream and the
    transform output and estimate of every received symbol are saved there.
    With cir_symbol (sent frame, symbol) the time-filtered pilot columns of that
    data symbol are returned as cir_columns, and with cir_symbols, a list of
    such pairs, those of each as cir_columns_at keyed by "frame:symbol". The
    columns of a MISO symbol are those of both classes in carrier order. With
    keep_cells the equalized
    cells of every symbol are returned as cells, and the decision-directed
    error of every data and closing cell as carrier_errors, both keyed by
    "frame:symbol", the errors in data-carrier order. With offset_step (sent
    sample, carriers) the carrier offset is known to step at that sample, and
    the receiver removes the step from there on. With tuner_db the tuner gain
    of the testbench is fixed at that value. p2_spacing is the SISO P2 pilot
    spacing of the first frames, before L1 gives it, when the testbench sends
    another than its usual one.
    """
    i, q, words = load_adc(adc_path)
    x = condition(i, q, words, frontend, tuner_db)
    r, origin = resample(x, sampling_ppm)
    taps = {"fe": x, "smp": r, "origin": origin} if tap_path else None
    tx_frames, tx_symbols = load_tx(tx_path)
    result = {"p1": [], "frames": {}, "mer": {}, "frame_shifts": {}, "gate_misses": []}

    # P1 search over the whole record. Detections in the first SETTLE samples
    # are dropped, as the block discards P1 events while its AGC settles.
    p1 = [det for det in p1_detect(r, threshold=TOP_P1THR, fraction=TOP_P1FRAC)
          if min(det["start"], det["lead"]) >= 0 and det["start"] + origin >= SETTLE]
    if not p1:
        result["error"] = "no P1 found"
        return result
    for det in p1:
        shift, s1, s2 = p1_decode(r, det["lead"], det["frac"])
        det.update({"int": shift, "s1": s1, "s2": s2, "tx_start": det["start"] + origin})
        result["p1"].append(det)

    # T2 frames only from here on, FEF parts carry S1 = 2
    p1 = [det for det in p1 if det["s1"] != S1_FEF]
    if not p1:
        result["error"] = "no T2 P1 found"
        return result

    # FFT size, guard and offset from the first whole frame
    first = p1[0]
    log2n = tables.S2_LOG2[(first["s2"] >> 1) & 7]
    frame_start = first["start"]
    # a known step is removed before the guard gives the fine offset
    if offset_step is not None:
        start = min(max(int(round(offset_step[0] - origin)), 0), len(r))
        r = r.copy()
        r[start:] = r[start:] * np.exp(-2j * np.pi * offset_step[1] *
                                       np.arange(len(r) - start) / (1 << log2n))
    guard, gi_metric, fine = guard_detect(r, frame_start + 2048, log2n,
                                          p1_starts=[det["start"] for det in result["p1"]])
    if log2n >= 14 and len(p1) > 1:
        # The block decides on the P2 guard of the first T2 P1 after its
        # search begins, the second one here, and keeps the run otherwise.
        # The run still gives the fine offset.
        p2_guard = guard_p2(r, p1[1]["start"], log2n)
        result["gi_p2"] = p2_guard
        if p2_guard is not None:
            guard = p2_guard
    n = 1 << log2n
    offset = first["int"] + first["frac"]
    total = (offset * n / 1024.0)
    total = np.round(total - fine) + fine
    if genie_offset is not None:
        total = genie_offset
    result.update({"log2n": log2n, "guard": guard, "gi_metric": gi_metric,
                   "offset_carriers": float(total), "offset_p1": float(offset)})
    r = r * np.exp(-2j * np.pi * total * np.arange(len(r)) / n)

    # L1 from the first P2 symbol, window placed on the first path
    advance = max(guard // advance_div, 1)
    np2 = {10: 8, 11: 8, 12: 4, 13: 2, 14: 1, 15: 1}[log2n]
    first_miso = first["s1"] == S1_MISO
    p2dx = MISO_P2DX if first_miso or log2n == 15 else 6
    if p2_spacing and not first_miso:
        p2dx = p2_spacing
    probe = Frame(log2n, guard, 6, 1, p2dx, np2, 0, 0, miso=first_miso)
    rx = Receiver(r, probe, 0 if first_miso else 3, advance)
    y0 = rx.spectrum(frame_start + 2048 + guard - advance)
    window_shift = rx.first_path(y0, 0)
    probe_rx = rx

    def frame_shift(start):
        # Each frame is placed from its own P2 pilots, because the P1 timing
        # of one frame can be 20 samples off that of another, while the
        # block's window follows the paths from symbol to symbol.
        y = probe_rx.spectrum(start + 2048 + guard - advance)
        return window_shift if y is None else probe_rx.first_path(y, 0)

    soft = np.zeros(L1_BITS)
    for det in p1[:3]:
        out = rx.run_frame(det["start"], frame_shift(det["start"]))
        if out is not None:
            soft += l1_soft(out[0][1], out[0][2])
    bits = (soft < 0).astype(int)
    words = l1_words(bits)
    l1 = frame_from_words(words)
    result["l1"] = l1
    result["l1_words"] = words
    result["window_shift"] = window_shift

    if l1["np2"] == 0 or l1["ldata"] == 0 or l1["guard"] == 0:
        result["error"] = f"L1 decoded as {l1}, which gives no frame to receive"
        return result
    frame = Frame(l1["log2n"], l1["guard"], l1["dx"], l1["dy"], l1["p2dx"], l1["np2"],
                  l1["ldata"], l1["fc"], l1["ext"], miso=bool(l1["miso"]))
    bank = l1["wbank"] if wbank is None else wbank
    rx = Receiver(r, frame, bank, advance)
    first_rx = rx
    announced = None

    # every whole frame, tied to the transmitted frame by its P1 position
    sig = {}
    err = {}
    per_symbol = {}
    kept_cells = {}
    carrier_errors = {}
    carrier_err = np.zeros(frame.ktot)
    carrier_count = np.zeros(frame.ktot)
    expected = None
    length = frame.frame_length()
    for det in p1:
        # P1 gate at lock
        # A detection more than the guard from the start that the frame before
        # predicts, but within half a P1 of it, misses the gate, and the frame
        # runs from the prediction as the block's flywheel does. A level step
        # at the P1 moves the detector's timing that far. A detection further
        # off starts the frame timing anew.
        start = det["start"]
        det["gate"] = "taken"
        if expected is not None and frame.guard < abs(start - expected) < P1_MATCH:
            start = expected
            det["gate"] = "missed"
            result["gate_misses"].append({"detected": det["start"], "used": start})
        expected = start + length

        tx_frame = None
        # The P1 timing of a 0 dB pair lies near the midpoint of the paths,
        # which is 72 samples from the sent P1 at 1K past the guard, so the
        # match allows half a P1.
        for number, info in tx_frames.items():
            if abs(info["start"] - (start + origin)) < P1_MATCH:
                tx_frame = number
        if tx_frame is None:
            continue
        # A frame whose S1 differs from the first one (SISO and MISO) takes
        # the configuration that the L1 of the frame before announced.
        rx = first_rx
        if det["s1"] != first["s1"] and announced is not None:
            rx = Receiver(r, Frame(announced["log2n"], announced["guard"], announced["dx"],
                                   announced["dy"], announced["p2dx"], announced["np2"],
                                   announced["ldata"], announced["fc"], announced["ext"],
                                   miso=det["s1"] == S1_MISO),
                          announced["wbank"] if wbank is None else wbank, advance)
        rx.taps = {}
        length = rx.f.frame_length()
        expected = start + length
        shift = frame_shift(start)
        result["frame_shifts"][str(tx_frame)] = shift
        out = rx.run_frame(start, shift)
        if out is None:
            continue
        if out[0][0] == STYPE_P2 and len(out[0][1]) >= L1_BITS:
            decoded = frame_from_words(l1_words((l1_soft(out[0][1], out[0][2]) < 0).astype(int)))
            if decoded["log2n"] == log2n and decoded["np2"] and decoded["ldata"] and \
                    decoded["guard"]:
                announced = decoded
        channel = {} if rx.f.miso else channel_snr(rx.f, rx.taps, tx_symbols, tx_frame)
        if taps is not None:
            for sym, (y, h) in rx.taps.items():
                taps[f"y_{tx_frame}_{sym}"] = y
                taps[f"h_{tx_frame}_{sym}"] = h
        if cir_symbol is not None and tx_frame == cir_symbol[0] and cir_symbol[1] in rx.columns:
            result["cir_columns"] = [[float(v.real), float(v.imag)]
                                     for v in rx.columns[cir_symbol[1]]]
        for cir_frame, cir_sym in cir_symbols:
            if tx_frame == cir_frame and cir_sym in rx.columns:
                result.setdefault("cir_columns_at", {})[f"{cir_frame}:{cir_sym}"] = \
                    [[float(v.real), float(v.imag)] for v in rx.columns[cir_sym]]
        for sym, (st, cells, gain) in out.items():
            sent = tx_symbols.get((tx_frame, sym))
            if sent is None or len(sent[1]) != len(cells):
                continue
            e = np.abs(cells - sent[1]) ** 2
            s = np.abs(sent[1]) ** 2
            # per-cell SNR |H|^2 / sigma^2, the noise variance from the errors
            # before equalization
            variance = max(float(np.mean(gain * e)), 1e-30)
            snr = float(np.mean(gain) / variance)
            per_symbol[f"{tx_frame}:{sym}"] = [int(st), float(np.sum(s)), float(np.sum(e)), snr,
                                               channel.get(sym, 0.0)]
            if keep_cells:
                kept_cells[f"{tx_frame}:{sym}"] = [[float(v.real), float(v.imag)] for v in cells]
                if st in (STYPE_DATA, STYPE_FC):
                    decided = np.abs(cells - decide(cells, l1["constel"])) ** 2
                    carrier_errors[f"{tx_frame}:{sym}"] = [float(v) for v in decided]
            if st == STYPE_DATA:
                carriers = np.nonzero(rx.f.classes(sym) == CLS_DATA)[0]
                carrier_err[carriers] += np.abs(cells - decide(cells, l1["constel"])) ** 2
                carrier_count[carriers] += 1
            sig[st] = sig.get(st, 0.0) + float(np.sum(s))
            err[st] = err.get(st, 0.0) + float(np.sum(e))
        result["frames"][str(tx_frame)] = start
    result["mer"] = {str(st): 10 * np.log10(sig[st] / err[st]) for st in sig}
    result["per_symbol"] = per_symbol
    if keep_cells:
        result["cells"] = kept_cells
        result["carrier_errors"] = carrier_errors
    if taps is not None:
        taps["offset"] = total
        np.savez(tap_path, **taps)
    used = np.nonzero(carrier_count)[0]
    result["carrier_mer"] = [[int(k), float(10 * np.log10(carrier_count[k] /
                                                        max(carrier_err[k], 1e-30)))]
                             for k in used]
    return result


# ---------------------------------------------------------------------------
# DVB-T
# ---------------------------------------------------------------------------
STYPE_TDATA = 4
CLS_TPS = 4
DVBT_SYMBOLS = 68
DVBT_DX, DVBT_DY = 3, 4
DVBT_HYPOTHESES = [(log2n, div) for log2n in (11, 13) for div in (4, 8, 16, 32)]
DVBT_FRACTIONS = ((1, 4), (1, 8), (1, 16), (1, 32))
DVBT_SKIP = 8192                      # elementary samples left out while the AGC settles
CP_RANGE = 8


def dvbt_guard_search(r, symbols=24):
    """Size, guard, symbol start and fractional offset from the guard-interval metric.

    For each hypothesis the product r[m] conj(r[m + N]) is summed over the
    guard length and folded over the symbol period, and the hypothesis with
    the largest normalized peak wins. The peak lies on the last sample of the
    guard, and the angle of the sum gives the fractional carrier offset.
    """
    best = None
    for log2n, div in DVBT_HYPOTHESES:
        n = 1 << log2n
        g = n // div
        period = n + g
        count = min(symbols, (len(r) - DVBT_SKIP - n) // period - 1)
        if count < 2:
            continue
        seg = r[DVBT_SKIP:DVBT_SKIP + count * period + n]
        prod = seg[:count * period] * np.conj(seg[n:n + count * period])
        power = 0.5 * (np.abs(seg[:count * period]) ** 2 + np.abs(seg[n:n + count * period]) ** 2)
        p_sum = np.roll(moving_sum(prod, g), -(g - 1))
        e_sum = np.roll(moving_sum(power, g), -(g - 1))
        folded_p = p_sum.reshape(count, period).sum(axis=0)
        folded_e = e_sum.reshape(count, period).sum(axis=0)
        metric = np.abs(folded_p) / np.maximum(folded_e, 1e-30)
        m = int(np.argmax(metric))
        if best is None or metric[m] > best["metric"]:
            best = {"log2n": log2n, "guard": g, "start": DVBT_SKIP + m,
                    "metric": float(metric[m]), "frac": float(-np.angle(folded_p[m]) / (2 * np.pi))}
    return best


class DvbtFrame:
    """Carrier classes and pilot values of DVB-T symbols by their index in the frame."""

    def __init__(self, log2n, guard, seed=0x7FF):
        self.n = 1 << log2n
        self.log2n = log2n
        self.guard = guard
        self.ktot = tables.k_total(log2n)
        self.cp = np.zeros(self.ktot, dtype=bool)
        self.cp[tables.cp_positions(log2n)] = True
        self.tps = np.zeros(self.ktot, dtype=bool)
        self.tps[tables.tps_positions(log2n)] = True
        self.w = tables.ref_prbs(self.ktot, seed)
        self.amp = tables.amplitudes()[0]

    def classes(self, sym):
        k = np.arange(self.ktot)
        cls = np.zeros(self.ktot, dtype=int)
        cls[self.tps] = CLS_TPS
        cls[self.cp] = CLS_CP
        sp = (k % (DVBT_DX * DVBT_DY)) == DVBT_DX * (sym % DVBT_DY)
        sp[0] = sp[-1] = True
        cls[sp] = CLS_SP
        return cls

    def pilots(self, cls):
        sign = 1.0 - 2.0 * self.w
        amp = np.zeros(self.ktot)
        amp[cls == CLS_SP] = self.amp["sp"]
        amp[cls == CLS_CP] = self.amp["cp"]
        return sign * amp


def dvbt_spectra(r, frame, first, count, advance):
    """Active carriers of count symbols whose guards start at first, one row each."""
    period = frame.n + frame.guard
    bins = (np.arange(frame.ktot) - (frame.ktot - 1) // 2) % frame.n
    rows = []
    for j in range(count):
        start = first + j * period + frame.guard - advance
        x = r[start:start + frame.n]
        if start < 0 or len(x) < frame.n:
            break
        rows.append((np.fft.fft(x) / np.sqrt(frame.n))[bins])
    return np.array(rows)


def dvbt_integer_offset(r, frame, first, advance, symbols=8):
    """Integer carrier offset from the continual pilots of consecutive symbols."""
    period = frame.n + frame.guard
    scores = []
    spectra = []
    for j in range(symbols + 1):
        start = first + j * period + frame.guard - advance
        spectra.append(np.fft.fft(r[start:start + frame.n]))
    spectra = np.array(spectra)
    products = spectra[1:] * np.conj(spectra[:-1])
    cp_bins = (np.nonzero(frame.cp)[0] - (frame.ktot - 1) // 2) % frame.n
    for shift in range(-CP_RANGE, CP_RANGE + 1):
        scores.append(float(np.sum(np.abs(np.sum(products[:, (cp_bins + shift) % frame.n],
                                                  axis=0)))))
    return int(np.argmax(scores)) - CP_RANGE


def dvbt_pilot_phase(ys):
    """Offset p such that received symbol j carries the pattern of symbol j + p."""
    k = np.arange(ys.shape[1])
    scores = []
    for p in range(DVBT_DY):
        total = 0.0
        for j in range(len(ys)):
            sp = (k % (DVBT_DX * DVBT_DY)) == DVBT_DX * ((j + p) % DVBT_DY)
            total += float(np.mean(np.abs(ys[j][sp]) ** 2))
        scores.append(total)
    return int(np.argmax(scores))


def dvbt_tps_bits(ys, frame, phase):
    """Differential TPS bit of every received symbol after the first (-1 for the first)."""
    bits = [-1]
    for j in range(1, len(ys)):
        both = (frame.classes(j + phase) == CLS_TPS) & (frame.classes(j - 1 + phase) == CLS_TPS)
        product = np.sum(np.real(ys[j][both] * np.conj(ys[j - 1][both])))
        bits.append(int(product < 0))
    return bits


def dvbt_tps_sync(bits):
    """First received symbol of each frame whose synchronization word is seen, with its parity."""
    sync = tables.tps_sync_word()
    found = []
    for j in range(len(bits) - tables.TPS_SYNC_BITS - 1):
        word = np.array(bits[j + 1:j + 1 + tables.TPS_SYNC_BITS])
        for parity in (0, 1):
            if np.array_equal(word, sync ^ parity):
                found.append((j, parity))
    return found


def dvbt_tps_fields(bits, start):
    values = {}
    for name, (first, width) in tables.TPS_FIELDS.items():
        chunk = bits[start + first:start + first + width]
        if len(chunk) < width or min(chunk) < 0:
            return None
        values[name] = int("".join(str(b) for b in chunk), 2)
    return values


def dvbt_equalize(ys, frame, phase, wbank, advance, centre_line=True, with_tps=False):
    """Zero-forcing cells of every received symbol, the estimate from the scattered pilots.

    Each pilot column (every third carrier) is observed every fourth symbol,
    interpolated linearly in time between observations and held before the
    first and after the last, then interpolated in frequency by the Wiener
    bank of spacing 3, turned so that the window advance sits at zero delay.
    With with_tps the TPS cells and their channel power follow the data ones.
    """
    count = len(ys)
    cols = np.arange(0, frame.ktot, DVBT_DX)
    ref_sign = 1.0 - 2.0 * frame.w
    amp = frame.amp["sp"]

    def columns():
        hcol = np.zeros((count, len(cols)), dtype=complex)
        for i, c in enumerate(cols.tolist()):
            if c in (0, frame.ktot - 1):
                seen = np.arange(count)
            else:
                seen = np.array([j for j in range(count)
                                 if (c % (DVBT_DX * DVBT_DY)) == DVBT_DX * ((j + phase) % DVBT_DY)])
            if len(seen) == 0:
                continue
            values = ys[seen, c] / (ref_sign[c] * amp)
            hcol[:, i] = (np.interp(np.arange(count), seen, values.real) +
                          1j * np.interp(np.arange(count), seen, values.imag))
        return hcol

    hcol = columns()
    if centre_line:
        # the line at the centre carrier, measured on its scattered pilots from
        # the columns on either side and removed from every later symbol
        ys = np.array(ys, dtype=complex)
        centre = (frame.ktot - 1) // 2
        line = CentreLine()
        for j in range(count):
            subtracted = line.subtract(ys[j], centre)
            cls = frame.classes(j + phase)
            if cls[centre] not in (CLS_SP, CLS_CP) or centre % DVBT_DX:
                continue
            pilot = ref_sign[centre] * (amp if cls[centre] == CLS_SP else frame.amp["cp"])
            line.measure(lambda k, j=j: hcol[j, k // DVBT_DX], ys[j][centre], pilot, subtracted,
                         centre, DVBT_DX, advance, frame.n)
        hcol = columns()
    k = np.arange(frame.ktot)
    rot = np.exp(2j * np.pi * k * advance / frame.n)
    coeff = wiener_coeff(DVBT_DX, wbank)
    out = []
    for j in range(count):
        h = freq_interp(cols, hcol[j] * rot[cols], DVBT_DX, frame.ktot, coeff) / rot
        data = frame.classes(j + phase) == CLS_DATA
        cells = (saturate(ys[j][data] / h[data]), np.abs(h[data]) ** 2)
        if with_tps:
            tps = frame.classes(j + phase) == CLS_TPS
            cells += (saturate(ys[j][tps] / h[tps]), np.abs(h[tps]) ** 2)
        out.append(cells)
    return out


def dvbt_first_path(ys, frame, phase, advance):
    """Window move that places the path midpoint at the advance, from four symbols of pilots."""
    cols = np.arange(0, frame.ktot, DVBT_DX)
    h = np.zeros(len(cols), dtype=complex)
    ref_sign = 1.0 - 2.0 * frame.w
    for j in range(DVBT_DY):
        sp = np.nonzero(frame.classes(j + phase)[cols] == CLS_SP)[0]
        h[sp] = ys[j][cols[sp]] * ref_sign[cols[sp]] / frame.amp["sp"]
    span = frame.n // DVBT_DX
    taps = np.abs(np.fft.ifft(h, span)) ** 2
    return window_move(taps, frame.n / (DVBT_DX * span), advance)


def run_dvbt(adc_path, tx_path, advance_div=2, wbank=1, frontend=None, keep_cells=False):
    """Receives a dumped DVB-T record: size and guard, offsets, pilot phase, TPS and cells.

    With keep_cells the data and TPS cells of every symbol tied to a sent one
    are kept, with the signal and error power of its TPS cells against the
    sent TPS cells.
    """
    i, q, words = load_adc(adc_path)
    x = condition(i, q, words, frontend)
    r, origin = resample(x)
    tx_frames, tx_symbols = load_tx(tx_path)
    result = {"p1": [], "frames": {}, "mer": {}}

    # size, guard and fractional offset
    found = dvbt_guard_search(r)
    if found is None:
        result["error"] = "record too short for the guard search"
        return result
    log2n, guard = found["log2n"], found["guard"]
    n = 1 << log2n

    # the run rule of the guard-interval unit on the same samples must agree
    rule = []
    for size in (11, 13):
        period_max = (1 << size) * 5 // 4
        g, _, _ = guard_detect(r, DVBT_SKIP, size, t2=False, fractions=DVBT_FRACTIONS,
                               limit=DVBT_SKIP + 40 * period_max)
        if g:
            rule.append([size, g])
    result["gi_rule"] = rule
    if [log2n, guard] not in rule:
        result["error"] = (f"guard search found 2^{log2n} guard {guard}, the run rule "
                           f"{rule}")
        return result
    frame = DvbtFrame(log2n, guard)
    period = n + guard
    advance = max(guard // advance_div, 1)
    first = found["start"] % period
    r = r * np.exp(-2j * np.pi * found["frac"] * np.arange(len(r)) / n)
    skip = (DVBT_SKIP // period + 1) * period
    integer = dvbt_integer_offset(r, frame, first + skip, advance)
    total = integer + found["frac"]
    r = r * np.exp(-2j * np.pi * integer * np.arange(len(r)) / n)
    result.update({"log2n": log2n, "guard": guard, "gi_metric": found["metric"],
                   "offset_carriers": float(total)})

    # window on the first path, then every whole symbol of the record
    count = (len(r) - first - skip) // period - 1
    ys = dvbt_spectra(r, frame, first + skip, count, advance)
    phase = dvbt_pilot_phase(ys[:16])
    window_shift = dvbt_first_path(ys, frame, phase, advance)
    ys = dvbt_spectra(r, frame, first + skip + window_shift, count, advance)
    result["window_shift"] = window_shift
    result["pilot_phase"] = phase

    # TPS: frame starts, fields and the frame index of every symbol
    bits = dvbt_tps_bits(ys, frame, phase)
    starts = dvbt_tps_sync(bits)
    if not starts:
        result["error"] = "no TPS synchronization word found"
        return result
    fields = dvbt_tps_fields(bits, starts[0][0])
    result["tps"] = fields
    result["tps_starts"] = [j for j, _ in starts]
    if fields is not None:
        result["tps_log2n"] = 13 if fields["mode"] else 11
        result["tps_guard"] = (1 << result["tps_log2n"]) // {0: 32, 1: 16, 2: 8, 3: 4}[fields["guard"]]
        result["constel"] = fields["constel"]
    base = starts[0][0]
    if (base + phase) % DVBT_DY != 0:
        result["error"] = f"pilot phase {phase} disagrees with the TPS frame start {base}"
        return result

    # symbols tied to the sent frames by the position of their frame start
    cells = dvbt_equalize(ys, frame, phase, wbank, advance, with_tps=keep_cells)
    tx_tps = load_tx_tps(tx_path) if keep_cells else {}
    sig = {}
    err = {}
    per_symbol = {}
    kept = {}
    kept_tps = {}
    per_tps = {}
    start_of = {number: info["start"] for number, info in tx_frames.items()}
    for j in range(len(ys)):
        sym = (j - base) % DVBT_SYMBOLS
        # the guard start of the first path, which the window shift measures
        frame_first = first + skip + window_shift + (j - sym) * period
        tx_frame = None
        for number, start in start_of.items():
            if abs(start - (frame_first + origin)) < 64:
                tx_frame = number
        if tx_frame is None:
            continue
        sent = tx_symbols.get((tx_frame, sym))
        values, gain = cells[j][:2]
        if sent is None or len(sent[1]) != len(values):
            continue
        if keep_cells:
            key = f"{tx_frame}:{sym}"
            kept[key] = [[float(v.real), float(v.imag)] for v in values]
            tps_values = cells[j][2]
            kept_tps[key] = [[float(v.real), float(v.imag)] for v in tps_values]
            tps_sent = tx_tps.get((tx_frame, sym))
            if tps_sent is not None and len(tps_sent) == len(tps_values):
                per_tps[key] = [float(np.sum(np.abs(tps_sent) ** 2)),
                                float(np.sum(np.abs(tps_values - tps_sent) ** 2))]
        e = np.abs(values - sent[1]) ** 2
        p = np.abs(sent[1]) ** 2
        variance = max(float(np.mean(gain * e)), 1e-30)
        per_symbol[f"{tx_frame}:{sym}"] = [STYPE_TDATA, float(np.sum(p)), float(np.sum(e)),
                                           float(np.mean(gain) / variance)]
        sig[STYPE_TDATA] = sig.get(STYPE_TDATA, 0.0) + float(np.sum(p))
        err[STYPE_TDATA] = err.get(STYPE_TDATA, 0.0) + float(np.sum(e))
        result["frames"][str(tx_frame)] = int(frame_first)
    result["mer"] = {str(st): 10 * np.log10(sig[st] / err[st]) for st in sig}
    result["per_symbol"] = per_symbol
    if keep_cells:
        result["cells"] = kept
        result["tps_cells"] = kept_tps
        result["per_tps"] = per_tps
    return result


def load_tx_tps(path):
    """Sent TPS cells of every DVB-T symbol of the record, (frame, symbol) -> cells."""
    tps = {}
    with open(path) as handle:
        lines = handle.read().split("\n")
    i = 0
    while i < len(lines):
        if lines[i].startswith("T "):
            frame, symbol, count = (int(x) for x in lines[i].split()[1:4])
            values = [lines[i + 1 + c].split() for c in range(count)]
            tps[(frame, symbol)] = np.array([complex(float(v[0]), float(v[1])) for v in values])
            i += 1 + count
        else:
            i += 1
    return tps


def main():
    parser = argparse.ArgumentParser(description="float reference receiver")
    parser.add_argument("--adc", required=True)
    parser.add_argument("--tx", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sro-ppm", type=float, default=0.0)
    parser.add_argument("--advance-div", type=int, default=16)
    parser.add_argument("--frontend", nargs=4, type=float, metavar=("DC", "GAIN_DB", "PHASE_DEG", "ADC_W"),
                        help="invert the testbench's analog errors exactly")
    args = parser.parse_args()
    result = run(args.adc, args.tx, args.advance_div, sampling_ppm=args.sro_ppm,
                 frontend=args.frontend)
    with open(args.out, "w") as handle:
        json.dump(result, handle, indent=1)
    for det in result["p1"]:
        print(f"model P1 at {det['tx_start']:.1f} int {det['int']} frac {det['frac']:+.3f} "
              f"S1 {det['s1']} S2 {det['s2']} metric {det['metric']:.3f}")
    print(f"model FFT {1 << result.get('log2n', 0)} guard {result.get('guard')} "
          f"offset {result.get('offset_carriers', 0):+.3f} carriers")
    print(f"model L1 {result.get('l1')}")
    for st, mer in result["mer"].items():
        print(f"model MER type {st} {mer:.2f} dB")


if __name__ == "__main__":
    main()
