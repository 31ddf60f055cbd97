#!/usr/bin/env python3
# ============================================================================
# grid_sweep.py : middle grid of the metric model against the path midpoint
# ============================================================================
"""Runs the bit-exact metric model on T2 1K streams with a second path and
prints, per seed, how far the middle grid of the guard found and the
symbol start of its last peak lie from the midpoint of the two paths.

The stream has a 2,048-sample burst of the symbols' power before every
frame of seven symbols, the P1 detected 4,810 samples after its start, the
firmware's seven 1K guards, threshold 1,638 and average 3."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gi_metric_model as model  # noqa: E402

N = 1024
SYMBOLS = 7
ACTIVE = 853
HYPS = [(10, 256), (10, 152), (10, 128), (10, 76), (10, 64), (10, 32), (10, 8)]

# name: guard, delay of the second path in samples, its power in dB, its
# phase in rad
CASES = {
    "single": (64, 0, -200.0, 0.0),
    "a": (64, 30, 0.0, 0.46),
    "b": (64, 46, 0.0, -3.12),
    "unequal": (64, 40, -6.0, 1.0),
    "near_guard": (128, 120, 0.0, 1.082),
}


def stream(seed, guard, delay, power_db, phase, snr_db, total):
    rng = np.random.default_rng(seed)
    pieces, starts, p1s, count, symbol = [], [], [], 0, 0
    while count < total + 12000:
        if symbol % SYMBOLS == 0:
            p1s.append(count)
            starts.append(count)
            burst = rng.choice([-1, 1], 2048) + 1j * rng.choice([-1, 1], 2048)
            pieces.append(burst * np.sqrt(1.0 / N))
            count += 2048
        carriers = np.zeros(N, complex)
        index = (np.arange(ACTIVE) - ACTIVE // 2) % N
        carriers[index] = rng.choice([-1, 1], ACTIVE) + 1j * rng.choice([-1, 1], ACTIVE)
        body = np.fft.ifft(carriers) * np.sqrt(N / ACTIVE)
        starts.append(count)
        pieces.append(np.concatenate([body[-guard:], body]))
        count += N + guard
        symbol += 1
    x = np.concatenate(pieces)
    offset = int(rng.integers(0, 2048 + SYMBOLS * (N + guard)))
    x = x[offset:offset + total]
    starts = np.array(starts) - offset
    p1s = [p - offset for p in p1s if 0 <= p - offset < total]
    y = x.copy()
    if delay:
        gain = 10 ** (power_db / 20) * np.exp(1j * phase)
        y = y + gain * np.concatenate([np.zeros(delay), x[:-delay]])
    noise = np.sqrt(np.mean(np.abs(y) ** 2) / 10 ** (snr_db / 10) / 2)
    y = y + noise * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    scale = 350.0 / np.sqrt(np.mean(np.abs(y) ** 2))
    yi = np.clip(np.round(y.real * scale), -2048, 2047)
    yq = np.clip(np.round(y.imag * scale), -2048, 2047)
    return (yi + 1j * yq).astype(complex), starts, p1s


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--seeds", type=int, default=12)
    parser.add_argument("--snr", type=float, default=25.0)
    args = parser.parse_args()
    guard, delay, power_db, phase = CASES[args.case]
    midpoint = delay / 2.0 if power_db > -100 else 0.0
    total = 90000
    middles, lasts = [], []
    for seed in range(args.seeds):
        x, starts, p1s = stream(3000 + seed, guard, delay, power_db, phase, args.snr, total)
        dets = [(p + 4810, p) for p in p1s if p + 4810 < total]
        grid = []
        _, found = model.run(x, 0, 1300 + 97 * seed, HYPS, len(HYPS), 1638, 3, 0, 10, dets,
                             grid=grid)
        if found is None or found[0] != guard:
            print(f"seed {seed}: guard found {None if found is None else found[0]}")
            continue
        last = found[2]
        middle = last + grid[0][0]
        nearest = starts[np.argmin(np.abs(starts - middle))]
        middles.append(middle - nearest - midpoint)
        lasts.append(last - nearest - midpoint)
        print(f"seed {seed}: middle grid {middles[-1]:+.1f}, last peak {lasts[-1]:+.1f} samples "
              f"from the path midpoint")
    if middles:
        print(f"FIGURE gi grid_sweep {args.case} at {args.snr:.0f} dB: middle grid "
              f"{min(middles):+.1f} to {max(middles):+.1f}, last peak {min(lasts):+.1f} to "
              f"{max(lasts):+.1f} samples from the path midpoint over {len(middles)} of "
              f"{args.seeds} seeds, margin {(guard - delay) / 2:.0f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
