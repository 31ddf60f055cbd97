#!/usr/bin/env python3
# ============================================================================
# bol_tb_prep.py : table images and channel filter for the top testbench
# ============================================================================
"""Writes the table set images and the channel filter image into one folder.

The channel filter is a 63-tap symmetric FIR at 24 MS/s, designed by weighted
least squares for the inverse of the cubic B-spline droop, sinc(f)^-4, up to
the passband edge and zero from the output rate minus that edge.
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bol_tables  # noqa: E402

IN_RATE = 24.0e6
OUT_RATE = 64.0e6 / 7.0
PASS_EDGE = 3.9e6
TAPS = 63


def channel_filter(pass_edge=PASS_EDGE, stop_edge=None, stop_weight=30.0):
    if stop_edge is None:
        stop_edge = OUT_RATE - pass_edge
    half = TAPS // 2
    freq = np.linspace(0.0, 0.5, 4000)
    hz = freq * IN_RATE
    passband = hz <= pass_edge
    stopband = hz >= stop_edge
    desired = np.where(passband, 1.0 / np.sinc(freq) ** 4, 0.0)
    weight = np.where(passband, 1.0, np.where(stopband, stop_weight, 0.0))
    basis = np.cos(2 * np.pi * freq[:, None] * np.arange(half + 1)[None, :])
    basis[:, 1:] *= 2.0
    coeff, *_ = np.linalg.lstsq(basis * weight[:, None], desired * weight, rcond=None)
    taps = np.concatenate((coeff[:0:-1], coeff))
    return taps


def chfilt_words(taps):
    codes = np.clip(np.round(taps * 32768.0), -32768, 32767).astype(int)
    return [int(codes[n]) & 0xFFFF for n in range(TAPS // 2 + 1)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()
    bol_tables.write_all(args.out)
    bol_tables.write_hex(os.path.join(args.out, "chfilt.hex"), chfilt_words(channel_filter()))


if __name__ == "__main__":
    main()
