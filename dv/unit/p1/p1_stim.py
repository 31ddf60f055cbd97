#!/usr/bin/env python3
# ============================================================================
# p1_stim.py : P1 transmitter, channel and 12-bit stimulus
# ============================================================================
"""P1 frames built from the project table set, sent through a channel with
frequency offset, an optional echo, CW tones and AWGN, and quantized to the
12-bit elementary-rate stream that bol_p1 takes."""
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import bol_tables  # noqa: E402

P1_LEN = 2048
PART_C = 542
PART_B = 482
FFT_N = 1024
WARMUP = 5120
LEAD_MIN = 512
LEAD_SPAN = 256
TAIL = 3072
RMS_TARGET = 360.0


def p1_part_a(s1, s2):
    """Part A of a P1, unit mean power, from the table set."""
    bits = bol_tables.p1_bits(s1, s2)
    diff = np.empty(bol_tables.P1_ACTIVE)
    state = 1.0
    for index, bit in enumerate(bits):
        state = -state if bit else state
        diff[index] = state
    spectrum = np.zeros(FFT_N, dtype=complex)
    bins = bol_tables.p1_carrier_map() - bol_tables.P1_CENTRE
    spectrum[bins % FFT_N] = diff
    return np.fft.ifft(spectrum) * FFT_N / np.sqrt(bol_tables.P1_ACTIVE)


def p1_symbol(s1, s2):
    """The 2,048 samples C-A-B."""
    part_a = p1_part_a(s1, s2)
    t_c = np.arange(PART_C)
    t_b = np.arange(FFT_N + PART_C, P1_LEN)
    part_c = part_a[:PART_C] * np.exp(2j * np.pi * t_c / FFT_N)
    part_b = part_a[PART_C:] * np.exp(2j * np.pi * t_b / FFT_N)
    return np.concatenate((part_c, part_a, part_b))


def filler(rng, count):
    return (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)


def build(frames, seed, echo_delay=0, echo_gain_db=None, cw=None, snr_db=0.0,
          offsets=None, with_p1=True, dropout=()):
    """Returns (samples int16 [N, 2], frame list).

    Every frame entry holds the P1 start index, S1, S2, the integer and the
    fractional offset in P1 spacings and the echo delay. offsets is a list of
    (integer, fraction) pairs, one a frame. The P1 of every frame in dropout
    is left silent, so only the channel noise is received there.
    """
    rng = np.random.default_rng(seed)
    pieces = [filler(rng, WARMUP)]
    position = WARMUP
    info = []
    for frame in range(frames):
        lead = LEAD_MIN + int(rng.integers(0, LEAD_SPAN))
        s1 = int(rng.integers(0, 8))
        s2 = int(rng.integers(0, 16))
        integer, fraction = offsets[frame]
        pieces.append(filler(rng, lead))
        start = position + lead
        if frame in dropout:
            pieces.append(np.zeros(P1_LEN, dtype=complex))
        else:
            pieces.append(p1_symbol(s1, s2) if with_p1 else filler(rng, P1_LEN))
        pieces.append(filler(rng, TAIL))
        position = start + P1_LEN + TAIL
        info.append({"start": start, "s1": s1, "s2": s2, "int": integer,
                     "frac": fraction, "offset": integer + fraction, "echo": echo_delay,
                     "end": position, "dropout": frame in dropout})
    # a closing stretch lets the last detection window end with an echo
    pieces.append(filler(rng, TAIL))
    info[-1]["end"] = position + TAIL
    signal = np.concatenate(pieces)
    total = len(signal)

    bounds = [0] + [entry["end"] for entry in info]
    bounds[-1] = total

    # echo, 0 dB by default, with a new random phase in every frame
    if echo_gain_db is not None:
        gain = np.empty(total, dtype=complex)
        for frame, entry in enumerate(info):
            entry["echo_phase"] = float(rng.random())
            gain[bounds[frame]:bounds[frame + 1]] = np.exp(2j * np.pi * entry["echo_phase"])
        gain *= 10 ** (echo_gain_db / 20)
        delayed = np.concatenate((np.zeros(echo_delay, dtype=complex), signal[:total - echo_delay]))
        signal = (signal + gain * delayed) / np.sqrt(1 + 10 ** (echo_gain_db / 10))

    # frequency offset, held through each frame, phase continuous
    index = np.arange(total)
    phase = np.zeros(total)
    accum = 0.0
    for frame, entry in enumerate(info):
        first, last = bounds[frame], bounds[frame + 1]
        step = 2 * np.pi * entry["offset"] / FFT_N
        phase[first:last] = accum + step * (index[first:last] - first)
        accum = phase[last - 1] + step
    signal = signal * np.exp(1j * phase)
    power = 1.0

    # CW tones, placed relative to the received signal of each frame
    if cw is not None:
        tone = np.zeros(total, dtype=complex)
        tone_phase = 0.0
        for frame, entry in enumerate(info):
            first, last = bounds[frame], bounds[frame + 1]
            if cw[frame] is None:
                freq = 0.0
                amplitude = 0.0
            else:
                kind, carrier = cw[frame]
                freq = 0.0 if kind == "dc" else (carrier - bol_tables.P1_CENTRE) + entry["offset"]
                amplitude = np.sqrt(power)
            step = 2 * np.pi * freq / FFT_N
            span = np.arange(last - first)
            tone[first:last] = amplitude * np.exp(1j * (tone_phase + step * span))
            tone_phase = tone_phase + step * (last - first)
            entry["cw"] = None if cw[frame] is None else cw[frame][0]
        signal = signal + tone

    # AWGN against the signal power
    noise_power = power * 10 ** (-snr_db / 10)
    noise = (rng.standard_normal(total) + 1j * rng.standard_normal(total)) * np.sqrt(noise_power / 2)
    received = signal + noise

    rms = np.sqrt(np.mean(np.abs(received) ** 2))
    scaled = received * (RMS_TARGET / rms)
    samples = np.stack((np.round(scaled.real), np.round(scaled.imag)), axis=1)
    samples = np.clip(samples, -2048, 2047).astype(np.int64)
    return samples, info


def build_chunks(frames, seed, chunk, offsets=None, **kwargs):
    """build() in pieces of at most chunk frames, for a stream too long to
    hold at once. Yields (samples, frame list) of every piece with the sample
    indices of the whole stream. The first piece takes seed itself, so a
    stream of one piece equals build(); piece k takes the seed pair (seed, k).
    Every piece opens with its own warm-up filler, which joins the first
    frame of that piece."""
    position = 0
    for first in range(0, frames, chunk):
        count = min(chunk, frames - first)
        piece_seed = seed if first == 0 else [seed, first // chunk]
        piece_offsets = None if offsets is None else offsets[first:first + count]
        samples, info = build(count, piece_seed, offsets=piece_offsets, **kwargs)
        for entry in info:
            entry["start"] += position
            entry["end"] += position
        position += len(samples)
        yield samples, info


def write_samples(path, samples, append=False):
    codes = samples.astype(np.int64) & 0xFFF
    lines = np.char.add(np.char.add(np.char.zfill(np.char.mod("%x", codes[:, 0]), 3), " "),
                        np.char.zfill(np.char.mod("%x", codes[:, 1]), 3))
    with open(path, "a" if append else "w") as handle:
        handle.write("\n".join(lines.tolist()))
        handle.write("\n")


def write_frames(path, info):
    with open(path, "w") as handle:
        for entry in info:
            handle.write(f"{entry['end']}\n")


def write_tables(directory):
    bol_tables.write_hex(os.path.join(directory, "p1_map.hex"), bol_tables.p1_map_words())
    bol_tables.write_hex(os.path.join(directory, "s12.hex"), bol_tables.s12_words())
    bol_tables.write_hex(os.path.join(directory, "p1_scr.hex"), bol_tables.p1_scr_words())
