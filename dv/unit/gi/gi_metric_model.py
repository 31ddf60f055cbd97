#!/usr/bin/env python3
# ============================================================================
# gi_metric_model.py : NumPy model of the guard-interval metric
# ============================================================================
"""Bit-exact model of the guard-interval metric as doc/unit_gi.rst section 3
describes it, written from that description and the adaptive guard-interval
synchronization reference (section 3, the metric and its adaptive filter).

The metric of hypothesis h at sample m is

    M(m) = |P(m)| - rho/2 * E(m)
    P(m) = sum_{k=m-L+1}^{m} r_k conj(r_{k-N})
    E(m) = sum_{k=m-L+1}^{m} |r_k|^2 + |r_{k-N}|^2

with the magnitude approximated and rho taken from the average normalized
peak of earlier symbols. At 16K and 32K P is formed at the lags N + d for d
within the span of the size, E at the lag N, and the lag of the largest
magnitude is taken at every sample. The larger neighbour of that lag less
the smaller one, over the best magnitude plus that difference, is the fine
offset of the copy from the lag.

At 16K and 32K in T2 the guard is also decided on the guard of the P2 symbol
that follows a decoded P1, from the sums of every hypothesis at the end of
its own guard there (section 3.5 of the same description).
"""
import numpy as np

Q_ONE = 4095
RUN = 12
MISS_MAX = 2
P1_LEN = 2048
P1_WAIT = 8192
LAG_GI_MIN = 64
MASK32 = (1 << 32) - 1


def s32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def magnitude(re, im):
    hi, lo = max(abs(re), abs(im)), min(abs(re), abs(im))
    alt = hi - (hi >> 3) + (lo >> 1)
    return max(alt, hi)


def quality(mag, energy):
    if energy == 0:
        return 0
    if 2 * mag >= energy:
        return Q_ONE
    q = (8192 * mag) // energy
    return Q_ONE if q >= 4096 else q


class Hypothesis:
    def __init__(self, log2n, gi):
        self.log2n = log2n
        self.n = 1 << log2n
        self.gi = gi
        self.ng = self.n + gi
        self.lmin = 1 if gi < 4 else gi >> 2
        self.step = 1 if gi < 8 else gi >> 3
        self.length = gi
        self.rho = Q_ONE
        self.span = 0 if gi < LAG_GI_MIN else {15: 2, 14: 1}.get(log2n, 0)
        self.acc_re = [0] * (2 * self.span + 1)
        self.acc_im = [0] * (2 * self.span + 1)
        self.acc_e = 0
        self.warm = 0
        self.fill = 0
        self.clear = True
        self.per = 0
        self.per_ok = True
        self.seen = False
        self.pk = None
        self.pred = 0
        self.anchored = False
        self.cut = False
        self.defer = False
        self.defer_dev = 0
        self.hits = 0
        self.missed = 0
        self.nev = 0
        self.pend = False
        self.pend_sidx = 0
        self.run_lo = 0
        self.run_hi = 0
        self.drift = 0


class P2Decision:
    """Segment rule on the P2 guard: each hypothesis at the sample that ends
    its guard past the P2 start gives the sum from that start, consecutive
    guards bound the segments, and the longest hypothesis a shortest guard
    later gives the segment past the longest guard."""

    def __init__(self, enabled, active, log2n, thr, start_sidx):
        self.enabled = enabled
        self.active = active
        self.log2n = log2n
        self.thr = thr
        self.start_sidx = start_sidx
        self.state = "idle" if enabled else "off"
        gis = [(hyp.gi, h) for h, hyp in enumerate(active) if hyp is not None]
        self.long_gi = max(g for g, _ in gis) if gis else 0
        self.long_h = min(h for g, h in gis if g == self.long_gi) if gis else 0
        self.short_gi = min(g for g, _ in gis) if gis else 0
        self.segments = []
        self.found = None

    @property
    def hold(self):
        return self.enabled and self.state != "done"

    def decode(self, log2n, start):
        ahead = s32(start + P1_LEN - self.start_sidx)
        if self.state != "idle" or log2n != self.log2n or ahead < 0:
            return
        self.state = "armed"
        self.base = (start + P1_LEN + (1 << self.log2n)) & MASK32
        self.seen = set()
        self.void = False
        self.prev = (0, 0)
        self.first = None
        self.qmax = 0
        self.cand = None
        self.cur_gi = 0

    def beat(self, h, sidx, ok, mag, energy, lag, nbd, up):
        if self.state != "armed":
            return
        gi = self.active[h].gi
        tail_end = (self.base + self.long_gi + self.short_gi - 1) & MASK32
        seg = sidx == (self.base + gi - 1) & MASK32
        tail = h == self.long_h and sidx == tail_end
        if s32(sidx - tail_end) > 0:
            self.state = "done"
            return
        if seg and gi == self.cur_gi:
            self.seen.add(h)
            return
        if not (seg or tail):
            return
        if seg:
            self.seen.add(h)
            self.cur_gi = gi
        if not ok:
            self.void = True
        dm = mag - self.prev[0] + (self.first[0] if tail else 0)
        de = energy - self.prev[1] + (self.first[1] if tail else 0)
        q = 0 if dm <= 0 or de <= 0 else quality(dm, de)
        qmax = max(q, self.qmax)
        high = not tail and q >= self.thr and 8 * q >= 7 * qmax
        low = self.cand is not None and 4 * q <= self.cand[1]
        self.segments.append((h, int(tail), q))
        if high:
            self.cand = (h, q, sidx, mag, lag, nbd, up)
        elif not low and not tail:
            self.cand = None
        self.qmax = qmax
        if not tail:
            self.prev = (mag, energy)
            if self.first is None:
                self.first = (mag, energy)
            return
        self.state = "done"
        act = {i for i, hyp in enumerate(self.active) if hyp is not None}
        # the tail counts only behind the longest guard
        tail_ok = self.cand is not None and (self.cand[0] != self.long_h or low)
        if tail_ok and self.seen == act and not self.void:
            ch, cq, csidx, cmag, clag, cnbd, cup = self.cand
            den = cmag + cnbd
            frac = ((cnbd << 13) // den if den else 0) >> 6
            off = clag * 128 + (frac if cup else -frac)
            hyp = self.active[ch]
            self.found = (hyp.gi, hyp.log2n, (csidx + 1) & MASK32, ch, cq, off)


def lag_sums(xi, xq, n, a, b, c):
    """New and leaving correlation terms at one lag."""
    in_re = xi[n] * xi[a] + xq[n] * xq[a]
    in_im = xq[n] * xi[a] - xi[n] * xq[a]
    out_re = xi[b] * xi[c] + xq[b] * xq[c]
    out_im = xq[b] * xi[c] - xi[b] * xq[c]
    return in_re, in_im, out_re, out_im


def middle_offset(low, high, dev, gi, length):
    """Middle grid of a run less the grid of its last peak: the middle of the
    earliest and latest peak of the anchor and the first 12 hits on the
    nominal grid, the last peak taken back to that grid, and the middle of
    the spread of a shortened filter."""
    short = gi - length
    moff = ((low + high + 1) >> 1) - dev - (short - (short >> 1))
    return max(-32768, min(32767, moff))


def run(samples, sidx0, start, hyps, gin, thr, giavg, dvbt, t2_log2, dets=(), corr=None,
        decs=(), p2=None, grid=None):
    """samples: complex int array from reset; start: index of the first
    sample the metric processes; dets: P1 detections as (sample index at
    which the detection arrives, P1 start); corr: a list that takes every
    97th full beat of the guard correlation to tracking as (hypothesis,
    sidx, re, im, e), the sums at the best lag; decs: decoded T2 P1s as
    (sample index at which the decode arrives, P1 start), all of the size of
    S2; p2: a list that takes the P2 decision object; grid: a list that
    takes (middle offset, P1 detected, P1 start) of the guard found. Returns
    (evals, found)."""
    xi = samples.real.astype(np.int64).tolist()
    xq = samples.imag.astype(np.int64).tolist()
    active = []
    for index, (log2n, gi) in enumerate(hyps):
        ok = index < gin and gi != 0 and (dvbt or log2n == t2_log2)
        active.append(Hypothesis(log2n, gi) if ok else None)
    evals = []
    found = None
    dets = sorted(dets)
    decs = sorted(decs)
    det_start = None
    det_prev = None
    decision = P2Decision(not dvbt and t2_log2 >= 14, active, t2_log2, thr,
                          (sidx0 + start) & MASK32)
    if p2 is not None:
        p2.append(decision)
    for n in range(start, len(samples)):
        sidx = (sidx0 + n) & MASK32
        while dets and dets[0][0] <= n:
            det_prev = det_start
            det_start = dets.pop(0)[1] & MASK32
        while decs and decs[0][0] <= n:
            decision.decode(t2_log2, decs.pop(0)[1] & MASK32)
        pending = []
        for h, hyp in enumerate(active):
            if hyp is None or n < hyp.ng:
                continue
            span = hyp.span
            b = n - hyp.length
            if hyp.clear:
                hyp.acc_re = [0] * (2 * span + 1)
                hyp.acc_im = [0] * (2 * span + 1)
                hyp.acc_e = 0
                hyp.fill = 0
                hyp.clear = False
            if hyp.warm < 2 * span:
                # the lag lines fill, and the sums stay empty
                hyp.warm += 1
                hyp.acc_re = [0] * (2 * span + 1)
                hyp.acc_im = [0] * (2 * span + 1)
                hyp.acc_e = 0
                hyp.fill = 0
            else:
                full = hyp.fill == hyp.length
                for j in range(2 * span + 1):
                    d = j - span
                    a = n - hyp.n - d
                    c = n - hyp.length - hyp.n - d
                    in_re, in_im, out_re, out_im = lag_sums(xi, xq, n, a, b, c)
                    if full:
                        hyp.acc_re[j] += int(in_re - out_re)
                        hyp.acc_im[j] += int(in_im - out_im)
                    else:
                        hyp.acc_re[j] += int(in_re)
                        hyp.acc_im[j] += int(in_im)
                a = n - hyp.n
                c = n - hyp.length - hyp.n
                in_e = xi[n] ** 2 + xq[n] ** 2 + xi[a] ** 2 + xq[a] ** 2
                out_e = xi[b] ** 2 + xq[b] ** 2 + xi[c] ** 2 + xq[c] ** 2
                if full:
                    hyp.acc_e += int(in_e - out_e)
                else:
                    hyp.acc_e += int(in_e)
                    hyp.fill += 1
            full_after = hyp.fill == hyp.length
            # first largest magnitude over the lags, shortest lag first
            mags = [magnitude(hyp.acc_re[j], hyp.acc_im[j]) for j in range(2 * span + 1)]
            mags += [0] * (5 - len(mags))
            best = 0
            for j in range(1, 2 * span + 1):
                if mags[j] > mags[best]:
                    best = j
            mag, lag = mags[best], best - span
            down = mags[best - 1] if best > 0 else 0
            upper = mags[best + 1] if best < 4 else 0
            up = upper > down
            nbd = abs(upper - down)
            energy = hyp.acc_e
            decision.beat(h, sidx, full_after and hyp.length == hyp.gi, mag, energy, lag, nbd, up)
            if found is None and decision.found is not None:
                found = decision.found
                if grid is not None:
                    grid.append((0, int(det_start is not None), det_start or 0))
            if corr is not None and full_after and sidx % 97 == 0:
                corr.append((h, sidx, hyp.acc_re[best], hyp.acc_im[best], energy))
            metric = mag - ((hyp.rho * energy) >> 13)
            better = full_after and (not hyp.seen or metric > hyp.pk[0])
            if hyp.per == hyp.ng - 1:
                if hyp.per_ok and full_after:
                    peak = (metric, mag, energy, sidx, lag, nbd, up) if better else hyp.pk
                    # a peak on the last sample of its period was still rising
                    pending.append((h, peak, better))
                hyp.per = 0
                hyp.seen = False
                hyp.per_ok = True
            else:
                hyp.per += 1
                if not full_after:
                    hyp.per_ok = False
                if better:
                    hyp.seen = True
                    hyp.pk = (metric, mag, energy, sidx, lag, nbd, up)
        for h, peak, cut in sorted(pending):
            hyp = active[h]
            _, mag, energy, pk_sidx, pk_lag, pk_nbd, pk_up = peak
            den = mag + pk_nbd
            frac = ((pk_nbd << 13) // den if den else 0) >> 6
            pk_off = pk_lag * 128 + (frac if pk_up else -frac)
            q = quality(mag, energy)
            nev = hyp.nev
            msb = nev.bit_length() - 1 if nev else 0
            shift = min(msb, giavg)
            rho_new = q if nev == 0 else (hyp.rho + ((q - hyp.rho) >> shift)) & 0xFFF
            delta = s32(pk_sidx - hyp.pred)
            tol = (hyp.gi >> 1) + (hyp.gi >> 2)
            near = hyp.anchored and -tol <= delta <= tol
            # the position already counted, and the one after the expected one
            back = hyp.anchored and -tol <= delta + hyp.ng <= tol
            ahead = hyp.anchored and -tol <= delta - hyp.ng <= tol
            carry_d = delta - P1_LEN
            # the peak may lie anywhere on the plateau of a shortened filter
            ctol = (hyp.gi >> 2) + min(hyp.gi - hyp.length, hyp.gi >> 2)
            in_carry = (not dvbt and hyp.anchored
                        and any(-ctol <= carry_d + j * hyp.ng <= ctol for j in range(3)))

            # a carry counts once a P1 start fits before its peak
            def confirmed(peak_sidx):
                if det_start is None:
                    return False
                dist = (peak_sidx - det_start) & MASK32
                return P1_LEN + (hyp.n >> 1) <= dist <= P1_LEN + 4 * hyp.n

            pend_open = hyp.pend and not confirmed(hyp.pend_sidx)
            expire = pend_open and ((pk_sidx - hyp.pend_sidx) & MASK32) >= P1_WAIT
            # a confirmed carry wins over a peak also within the tolerance
            take = in_carry and confirmed(pk_sidx) and not pend_open
            cons = near and not take
            skip = ahead and not take
            carry = in_carry and (not (near or back or ahead) or take) and not pend_open
            hit = (cons or skip or carry) and q >= thr and not expire
            passed = back and not take and not expire
            forgive = (hyp.anchored and not hit and not passed and hyp.missed < MISS_MAX
                       and not expire)
            broken = hyp.anchored and not hit and not passed and (hyp.missed == MISS_MAX or expire)
            pend_next = (not confirmed(pk_sidx)) if carry else pend_open
            low = rho_new < thr and q < thr
            shrink = (low or broken) and hyp.length > hyp.lmin and not decision.hold
            evals.append((h, q, pk_sidx, hyp.length, rho_new, pk_lag))
            length_before = hyp.length
            hyp.rho = rho_new
            hyp.nev = min(nev + 1, 255)
            hyp.pend = pend_open
            regrid = hyp.cut and q >= thr
            hyp.cut = False
            # a cut hit enters the set now, or the uncut peak in its place
            set_lo, set_hi = hyp.run_lo, hyp.run_hi
            if hyp.defer:
                fold = (hyp.drift + delta + hyp.ng if passed and q >= thr
                        else hyp.defer_dev)
                set_lo, set_hi = min(set_lo, fold), max(set_hi, fold)
            hyp.defer = False
            mid_lo, mid_hi = set_lo, set_hi
            if shrink:
                hyp.length = (hyp.length - hyp.step if hyp.length > hyp.lmin + hyp.step
                              else hyp.lmin)
                hyp.clear = True
                hyp.anchored = False
                hyp.hits = 0
                hyp.pend = False
            elif hit:
                if carry:
                    hyp.drift += next(carry_d + j * hyp.ng for j in range(3)
                                      if -ctol <= carry_d + j * hyp.ng <= ctol)
                    dev = hyp.drift
                    hyp.pred = (pk_sidx + hyp.ng) & MASK32
                else:
                    dev = (delta - hyp.ng if skip else delta) + hyp.drift
                    hyp.pred = (hyp.pred + (2 if skip else 1) * hyp.ng) & MASK32
                if hyp.hits != RUN:
                    mid_lo, mid_hi = min(set_lo, dev), max(set_hi, dev)
                if hyp.hits != RUN and not cut:
                    hyp.run_lo, hyp.run_hi = mid_lo, mid_hi
                else:
                    hyp.run_lo, hyp.run_hi = set_lo, set_hi
                hyp.defer = cut and hyp.hits != RUN
                hyp.defer_dev = dev
                hyp.hits = min(hyp.hits + 1, RUN)
                hyp.missed = 0
                hyp.pend = pend_next
                hyp.cut = carry and cut
                if carry:
                    hyp.pend_sidx = pk_sidx
            elif passed:
                # the grid was set on a peak that the period boundary cut
                if regrid:
                    hyp.pred = (pk_sidx + hyp.ng) & MASK32
                    if hyp.hits == 0:
                        hyp.drift = hyp.run_lo = hyp.run_hi = 0
                    else:
                        hyp.drift += delta + hyp.ng
                        hyp.run_lo, hyp.run_hi = set_lo, set_hi
                else:
                    hyp.run_lo, hyp.run_hi = set_lo, set_hi
            elif forgive:
                hyp.pred = (hyp.pred + hyp.ng) & MASK32
                hyp.missed += 1
                hyp.run_lo, hyp.run_hi = set_lo, set_hi
            else:
                hyp.anchored = q >= thr
                hyp.cut = q >= thr and cut
                hyp.run_lo = 0
                hyp.run_hi = 0
                hyp.drift = 0
                hyp.pred = (pk_sidx + hyp.ng) & MASK32
                hyp.hits = 0
                hyp.missed = 0
                hyp.pend = False
            if not shrink and hit and hyp.hits == RUN and not pend_next and found is None:
                found = (hyp.gi, hyp.log2n, (pk_sidx + hyp.gi - length_before + 1) & MASK32, h,
                         q, pk_off)
                # the grid is linked to the last P1 that starts before the peak
                link = det_start
                if det_start is not None and s32(pk_sidx - det_start) < 0:
                    link = det_prev
                if grid is not None:
                    grid.append((middle_offset(mid_lo, mid_hi, dev, hyp.gi, length_before),
                                 int(link is not None), link or 0))
    return evals, found


def float_quality(samples, n_fft, length, pk_index, lag=0):
    """Exact normalized correlation 2|P|/E at one sample, floating point, with
    P at the lag N + lag and E at N."""
    x = samples.astype(np.complex128)
    k = np.arange(pk_index - length + 1, pk_index + 1)
    p = np.sum(x[k] * np.conj(x[k - n_fft - lag]))
    e = np.sum(np.abs(x[k]) ** 2 + np.abs(x[k - n_fft]) ** 2)
    return 2 * abs(p) / e if e else 0.0
