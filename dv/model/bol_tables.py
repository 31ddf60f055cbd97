#!/usr/bin/env python3
# ============================================================================
# bol_tables.py : the project's own table set and its hex images
# ============================================================================
"""Table set with the shapes of the standard's tables.

The values are the project's own, drawn from fixed seeds. They are not the
standard's values and nothing built on them claims conformance. Only the
active-carrier counts are the usual ones, because the requirements name them.

Packing of the hex images (one 32-bit word a line, as the table bus takes it):
  bitmaps and bit sequences: element 32*w + b is bit b of word w;
  carrier flags:             carrier 8*w + j is nibble j of word w, with
                             bit 1 reserved tone, bit 2 TPS (bit 0 is zero);
  continual-pilot lists:     one carrier a word in increasing order, then
                             an end word 0x8000;
  TPS synchronization word:  bit i of word 0 is sync bit i;
  Wiener banks:              word b*256 + p*8 + t, signed Q1.14 in [15:0];
                             bits [31:16] of words b*256, b*256 + 1 and
                             b*256 + 2 hold the data, P2 and causal data
                             noise factors of bank b, unsigned Q1.15 (see
                             wiener_noise_factors).

Run with --hex DIR to write every image into DIR.
"""
import argparse
import os

import numpy as np

P1_CARRIERS = 853
P1_ACTIVE = 384
P1_CENTRE = 426
S1_BITS = 64
S2_BITS = 256

_K_NORMAL = {10: 853, 11: 1705, 12: 3409, 13: 6817, 14: 13633, 15: 27265}
_K_EXTENDED = {13: 6913, 14: 13921, 15: 27841}


# ---------------------------------------------------------------------------
# P1
# ---------------------------------------------------------------------------
def p1_carrier_map():
    """Sorted indices (0..852) of the 384 P1 carriers that carry signalling."""
    rng = np.random.default_rng(0x5031_0001)
    chosen = rng.choice(np.arange(1, P1_CARRIERS - 1), P1_ACTIVE - 2, replace=False)
    return np.sort(np.concatenate(([0, P1_CARRIERS - 1], chosen))).astype(int)


def _balanced_patterns(seed, count, length, min_distance):
    rng = np.random.default_rng(seed)
    patterns = []
    while len(patterns) < count:
        candidate = rng.integers(0, 2, length)
        if all(np.sum(candidate != p) >= min_distance for p in patterns):
            patterns.append(candidate)
    return np.array(patterns, dtype=int)


def s1_patterns():
    """Eight 64-bit S1 patterns, one row each."""
    return _balanced_patterns(0x5031_0002, 8, S1_BITS, 24)


def s2_patterns():
    """Sixteen 256-bit S2 patterns, one row each."""
    return _balanced_patterns(0x5031_0003, 16, S2_BITS, 100)


def p1_scramble():
    """The 384-bit P1 scrambling sequence."""
    return np.random.default_rng(0x5031_0004).integers(0, 2, P1_ACTIVE).astype(int)


def p1_bits(s1, s2):
    """The 384 signalling bits of a P1 before DBPSK: S1 | S2 | S1, scrambled."""
    seq = np.concatenate((s1_patterns()[s1], s2_patterns()[s2], s1_patterns()[s1]))
    return seq ^ p1_scramble()


S2_LOG2 = {0: 11, 1: 13, 2: 12, 3: 10, 4: 14, 5: 15, 6: 13, 7: 15}


def s2_for_log2(log2n):
    """An S2 value whose bits 3..1 select this FFT size (bit 0 clear)."""
    for field, size in S2_LOG2.items():
        if size == log2n:
            return field << 1
    raise ValueError(log2n)


# ---------------------------------------------------------------------------
# Carrier sets
# ---------------------------------------------------------------------------
def k_total(log2n, ext=False):
    if ext:
        return _K_EXTENDED[log2n]
    return _K_NORMAL[log2n]


def _positions(seed, count, ktot, exclude=()):
    rng = np.random.default_rng(seed)
    pool = np.setdiff1d(np.arange(1, ktot - 1), np.asarray(exclude, dtype=int))
    return np.sort(rng.choice(pool, count, replace=False)).astype(int)


# T2 pilot patterns by (Dx, Dy), and the share of continual pilots in each
PILOT_PATTERNS = {(3, 4): 1, (6, 2): 2, (6, 4): 3, (12, 2): 4, (12, 4): 5, (24, 2): 6,
                  (24, 4): 7, (6, 16): 8}
_CP_SHARE = {0: 0.022, 1: 0.020, 2: 0.022, 3: 0.024, 4: 0.022, 5: 0.020, 6: 0.018, 7: 0.022,
             8: 0.024}
CPL_END = 0x8000


def pilot_pattern(dx, dy):
    """Pattern number 1 to 8 of a T2 pilot spacing, 0 for any other spacing."""
    return PILOT_PATTERNS.get((dx, dy), 0)


def cp_positions(log2n, ext=False, pp=0):
    """Continual-pilot carriers of a T2 data symbol of pattern pp.

    The set depends on the FFT size, the carrier mode and the pilot pattern,
    as in the standard. Pattern 0 is the DVB-T set, which depends on the size
    only, and serves a spacing that is no T2 pattern.
    """
    ktot = k_total(log2n, ext)
    seed = 0x4350_0000 + 0x100 * pp + 2 * log2n + int(ext)
    return _positions(seed, int(round(ktot * _CP_SHARE[pp])), ktot)


def cp_union(log2n, ext=False):
    return np.unique(np.concatenate([cp_positions(log2n, ext, pp) for pp in _CP_SHARE]))


def rt_positions(log2n, ext=False):
    """Reserved-tone carriers, about 1 % of the active carriers, no CP of any pattern."""
    ktot = k_total(log2n, ext)
    return _positions(0x5254_0000 + 2 * log2n + int(ext), int(round(ktot * 0.01)), ktot,
                      cp_union(log2n, ext))


def tps_positions(log2n):
    """TPS carriers of a DVB-T symbol (2K and 8K)."""
    ktot = k_total(log2n)
    count = {11: 17, 13: 68}.get(log2n, ktot // 100)
    return _positions(0x5450_0000 + log2n, count, ktot, cp_positions(log2n))


TPS_BITS = 68
TPS_SYNC_BITS = 16


def tps_sync_word():
    """TPS synchronization word of the first and third frame of a superframe.

    The second and fourth frames carry its complement. Bit i is sent in TPS
    bit 1 + i.
    """
    rng = np.random.default_rng(0x5450_5359)
    while True:
        word = rng.integers(0, 2, TPS_SYNC_BITS)
        if np.sum(word) == TPS_SYNC_BITS // 2:
            return word.astype(int)


# TPS fields after the synchronization word: first bit and width
TPS_FIELDS = {"length": (17, 6), "frame": (23, 2), "constel": (25, 2), "hier": (27, 3),
              "rate_hp": (30, 3), "rate_lp": (33, 3), "guard": (36, 2), "mode": (38, 2)}
TPS_LENGTH = 23
TPS_GUARD_CODE = {32: 0, 16: 1, 8: 2, 4: 3}
TPS_MODE_CODE = {11: 0, 13: 1}


def tps_bits(frame, log2n, guard_div, constel):
    """The 68 TPS bits of one frame, bit 0 the DBPSK reference.

    Fields are written most significant bit first. The parity bits 54 to 67
    are sent as zeros, because the testbench has no BCH coder.
    """
    bits = np.zeros(TPS_BITS, dtype=int)
    sync = tps_sync_word()
    bits[1:1 + TPS_SYNC_BITS] = sync ^ (frame % 2)
    values = {"length": TPS_LENGTH, "frame": frame % 4, "constel": constel, "hier": 0,
              "rate_hp": 0, "rate_lp": 0, "guard": TPS_GUARD_CODE[guard_div],
              "mode": TPS_MODE_CODE[log2n]}
    for name, (first, width) in TPS_FIELDS.items():
        for b in range(width):
            bits[first + b] = (values[name] >> (width - 1 - b)) & 1
    return bits


# ---------------------------------------------------------------------------
# Reference sequence and pilot signs
# ---------------------------------------------------------------------------
def ref_prbs(ktot, seed=0x7FF):
    """Carrier reference bits w_k, k = 0..ktot-1.

    An 11-bit shift register s, loaded with seed (s bit i = seed bit i), gives
    w_k = s[10] and then shifts left with s[0] = s[10] xor s[1].
    """
    state = seed & 0x7FF
    out = np.zeros(ktot, dtype=int)
    for k in range(ktot):
        msb = (state >> 10) & 1
        out[k] = msb
        state = ((state << 1) | (msb ^ ((state >> 1) & 1))) & 0x7FF
    return out


def pn_sequence():
    """Frame pilot signs, bit l for symbol l of the frame (first P2 is l = 0)."""
    return np.random.default_rng(0x504E_0000).integers(0, 2, 4096).astype(int)


def pilot_sign_bits(ktot, symbol, seed=0x7FF):
    """Sign bit of every carrier of a symbol (1 means -A)."""
    return ref_prbs(ktot, seed) ^ pn_sequence()[symbol]


def amplitudes():
    """Pilot amplitudes: floats and their unsigned Q2.14 register codes."""
    values = {"sp": 4.0 / 3.0, "cp": 4.0 / 3.0, "p2": np.sqrt(31.0) / 5.0,
              "fc": np.sqrt(10.0) / 3.0, "tps": 1.0}
    codes = {name: int(round(value * 2**14)) for name, value in values.items()}
    return values, codes


def scattered_pilots(ktot, dx, dy, symbol):
    """Scattered-pilot carriers of a data symbol, edges included."""
    k = np.arange(ktot)
    mask = (k % (dx * dy)) == dx * (symbol % dy)
    mask[0] = mask[-1] = True
    return np.nonzero(mask)[0]


# ---------------------------------------------------------------------------
# Wiener banks
# ---------------------------------------------------------------------------
WIENER_TAPS = 8
WIENER_PHASES = 32


def wiener_bank(spacing, delay_fraction, snr_db=30.0):
    """Coefficients [phase][tap] for pilots `spacing` carriers apart.

    The channel is taken as a uniform power delay profile over delay_fraction
    of the useful symbol, so its frequency correlation is a sinc. Tap t sits at
    (t - 3) * spacing from the pilot column at or below the carrier.
    """
    coeff = np.zeros((WIENER_PHASES, WIENER_TAPS))
    offsets = (np.arange(WIENER_TAPS) - 3) * spacing

    def corr(delta):
        return np.sinc(delay_fraction * delta)

    noise = 10 ** (-snr_db / 10)
    r_pp = corr(offsets[:, None] - offsets[None, :]) + noise * np.eye(WIENER_TAPS)
    for phase in range(min(spacing, WIENER_PHASES)):
        r_dp = corr(phase - offsets)
        coeff[phase] = np.linalg.solve(r_pp, r_dp)
    return coeff


# Time filter assumed by the noise factors of each spacing's image: the
# non-causal filter with the Dy of the pilot pattern that uses the spacing.
WIENER_IMAGE_DY = {3: 4, 6: 2, 12: 2, 24: 2, 32: 2}
FACTOR_ONE = 2**15


def quantized_coefficients(bank):
    """Coefficients as the Q1.14 table words hold them."""
    return np.clip(np.round(np.asarray(bank) * 2**14), -2**15, 2**15 - 1) / 2**14


def time_noise_gain(offset, dy, alpha=None):
    """Noise variance of a column estimate in units of one observation's.

    offset is the symbol distance (d - p1) of the column's latest observation.
    The non-causal filter interpolates linearly between p1 and p1 + Dy and holds
    H1 where p1 + Dy lies past the look-ahead of min(Dy - 1, 3) symbols. The
    causal recursion with shift alpha is taken in its steady state.
    """
    if alpha is not None:
        beta = 2.0**-alpha
        return beta / (2.0 - beta)
    if offset == 0 or dy - offset > min(dy - 1, 3):
        return 1.0
    a = offset / dy
    return (1.0 - a)**2 + a**2


def wiener_noise_factors(bank, spacing, dy, alpha=None):
    """Data and P2 noise factors of one bank, as floats.

    The noise variance is taken from continual pilots, which give no column.
    A continual pilot at phase p of a symbol sees the residual variance
    sigma^2 (1 + (A_cp / A_col)^2 G), with G the sum over taps of w[p][t]^2
    times the time noise gain of the tap's column. The factor is 1 / (1 + ...)
    averaged over the phases a continual pilot can take: every phase and
    column offset of a data symbol except phase 0 at offset 0, where the
    carrier is a scattered pilot, and phases 1 to spacing - 1 of a P2 symbol,
    which has no time filter. Band edges and the first symbols of a frame,
    whose columns take the P2 estimate, are not modelled.
    """
    coeff = quantized_coefficients(bank)
    amp = amplitudes()[0]
    data_gains = []
    for phase in range(spacing):
        for offset in range(dy):
            if phase == 0 and offset == 0:
                continue
            gain = sum(coeff[phase][tap]**2 * time_noise_gain((offset + 3 - tap) % dy, dy, alpha)
                       for tap in range(WIENER_TAPS))
            data_gains.append(gain)
    p2_gains = [np.sum(coeff[phase]**2) for phase in range(1, spacing)]
    data = 1.0 / (1.0 + (amp["cp"] / amp["sp"])**2 * np.mean(data_gains))
    p2 = 1.0 / (1.0 + (amp["cp"] / amp["p2"])**2 * np.mean(p2_gains))
    return data, p2


def factor_code(value):
    return int(np.clip(np.round(value * FACTOR_ONE), 0, 2**16 - 1))


def wiener_banks(spacing, fft_size, guard):
    """Eight banks for one pilot spacing, bank b sized for delays up to (b+1)/8 of the guard."""
    banks = []
    for bank in range(8):
        delay = guard * (bank + 1) / 8.0 / fft_size
        banks.append(wiener_bank(spacing, max(delay, 1.0 / fft_size)))
    return np.array(banks)


# ---------------------------------------------------------------------------
# MISO Wiener banks
# ---------------------------------------------------------------------------
# In MISO the columns of even index carry H1 + H2 and the odd ones H1 - H2.
# Tap t of phase p still sits on column j + t - 3. The taps of odd t (columns
# j - 2, j, j + 2, j + 4) interpolate the class of column j, and the taps of
# even t (columns j - 3, j - 1, j + 1, j + 3) the other class, each from its
# own columns at twice the spacing.
MISO_OWN_TAPS = (1, 3, 5, 7)
MISO_OTHER_TAPS = (0, 2, 4, 6)


def miso_wiener_bank(spacing, delay_fraction, snr_db=30.0):
    """MISO coefficients [phase][tap] for columns `spacing` carriers apart."""
    coeff = np.zeros((WIENER_PHASES, WIENER_TAPS))
    noise = 10 ** (-snr_db / 10)

    def corr(delta):
        return np.sinc(delay_fraction * delta)

    for taps in (MISO_OWN_TAPS, MISO_OTHER_TAPS):
        offsets = (np.array(taps) - 3) * spacing
        r_pp = corr(offsets[:, None] - offsets[None, :]) + noise * np.eye(len(taps))
        for phase in range(min(spacing, WIENER_PHASES)):
            coeff[phase, list(taps)] = np.linalg.solve(r_pp, corr(phase - offsets))
    return coeff


def miso_wiener_banks(spacing, fft_size, guard):
    """Eight MISO banks with the delay profiles of wiener_banks."""
    banks = []
    for bank in range(8):
        delay = guard * (bank + 1) / 8.0 / fft_size
        banks.append(miso_wiener_bank(spacing, max(delay, 1.0 / fft_size)))
    return np.array(banks)


def miso_noise_factors(bank, spacing, dy):
    """Noise factors of a MISO bank, from the taps of a pilot's own class.

    A continual pilot's residual is formed with the estimate of its own sign
    class, which only the taps of odd t give.
    """
    own = np.array(bank, dtype=float)
    own[:, list(MISO_OTHER_TAPS)] = 0.0
    return wiener_noise_factors(own, spacing, dy)


# ---------------------------------------------------------------------------
# Hex images
# ---------------------------------------------------------------------------
def pack_bits(bits, words):
    out = np.zeros(words, dtype=np.uint64)
    for index, bit in enumerate(bits):
        if bit:
            out[index // 32] |= np.uint64(1 << (index % 32))
    return [int(word) for word in out]


def p1_map_words():
    bitmap = np.zeros(1024, dtype=int)
    bitmap[p1_carrier_map()] = 1
    return pack_bits(bitmap, 32)


def s12_words():
    words = []
    for pattern in s1_patterns():
        words += pack_bits(pattern, 2)
    for pattern in s2_patterns():
        words += pack_bits(pattern, 8)
    return words


def p1_scr_words():
    return pack_bits(p1_scramble(), 12)


def cflag_words(log2n, ext=False, dvbt=False):
    ktot = k_total(log2n, ext)
    nibble = np.zeros(ktot, dtype=int)
    if not dvbt:
        nibble[rt_positions(log2n, ext)] |= 2
    else:
        nibble[tps_positions(log2n)] |= 4
    words = [0] * ((ktot + 7) // 8)
    for carrier, value in enumerate(nibble):
        words[carrier // 8] |= int(value) << (4 * (carrier % 8))
    return words


def cpl_words(log2n, ext=False, pp=0):
    """Continual-pilot list of one bank, ended by the end word."""
    return [int(k) for k in cp_positions(log2n, ext, pp)] + [CPL_END]


def pn_words():
    return pack_bits(pn_sequence(), 128)


CAUSAL_ALPHA = 2


def wiener_words(banks, spacing=None, dy=None, alpha=None, miso=False):
    """Table words of eight banks, with the noise factors when spacing is given.

    The causal factor is that of the recursion's steady state with
    CFG_ALPHA = CAUSAL_ALPHA; MISO banks carry the non-causal one there."""
    words = []
    for index, bank in enumerate(banks):
        factors = (0, 0, 0)
        if spacing is not None:
            # P2 symbols interpolate with the next bank, so their factor is
            # computed from its coefficients
            factor_of = miso_noise_factors if miso else wiener_noise_factors
            data, _ = factor_of(bank, spacing, dy) if miso else factor_of(bank, spacing, dy, alpha)
            following = banks[(index + 1) % len(banks)]
            _, p2 = factor_of(following, spacing, dy) if miso else factor_of(following, spacing, dy, alpha)
            causal = data if miso else factor_of(bank, spacing, dy, CAUSAL_ALPHA)[0]
            factors = [factor_code(data), factor_code(p2), factor_code(causal)]
        for phase in range(WIENER_PHASES):
            for tap in range(WIENER_TAPS):
                code = int(round(np.clip(bank[phase][tap], -2.0, 2.0 - 2**-14) * 2**14))
                high = factors[tap] if phase == 0 and tap < 3 else 0
                words.append((code & 0xFFFF) | high << 16)
    return words


def write_hex(path, words, header=()):
    with open(path, "w") as handle:
        for line in header:
            handle.write(f"// {line}\n")
        for word in words:
            handle.write(f"{word & 0xFFFFFFFF:08x}\n")


def write_all(directory):
    os.makedirs(directory, exist_ok=True)
    write_hex(os.path.join(directory, "p1_map.hex"), p1_map_words())
    write_hex(os.path.join(directory, "s12.hex"), s12_words())
    write_hex(os.path.join(directory, "p1_scr.hex"), p1_scr_words())
    write_hex(os.path.join(directory, "pn.hex"), pn_words())
    for log2n in range(10, 16):
        write_hex(os.path.join(directory, f"cflag_{log2n}.hex"), cflag_words(log2n))
        if log2n in _K_EXTENDED:
            write_hex(os.path.join(directory, f"cflag_{log2n}_ext.hex"),
                      cflag_words(log2n, ext=True))
    for log2n in (11, 13):
        write_hex(os.path.join(directory, f"cflag_{log2n}_dvbt.hex"),
                  cflag_words(log2n, dvbt=True))
    for log2n in range(10, 16):
        for ext in (False, True) if log2n in _K_EXTENDED else (False,):
            suffix = "_ext" if ext else ""
            for pp in _CP_SHARE:
                write_hex(os.path.join(directory, f"cpl_{log2n}{suffix}_pp{pp}.hex"),
                          cpl_words(log2n, ext, pp))
    write_hex(os.path.join(directory, "tps_sync.hex"), pack_bits(tps_sync_word(), 1))
    for spacing in (3, 6, 12, 24, 32):
        banks = wiener_banks(spacing, 1024, 256)
        dy = WIENER_IMAGE_DY[spacing]
        header = (f"wiener_dx{spacing}.hex : Wiener banks for pilot spacing {spacing}",
                  "Generated by dv/model/bol_tables.py, do not edit.",
                  "Bits [31:16] of words b*256, b*256 + 1 and b*256 + 2 are the data, P2",
                  f"and causal data noise factors of bank b, for Dy {dy}, the causal one",
                  f"for the steady state of CFG_ALPHA {CAUSAL_ALPHA}.")
        write_hex(os.path.join(directory, f"wiener_dx{spacing}.hex"),
                  wiener_words(banks, spacing, dy), header)
    for spacing in (3, 6):
        banks = miso_wiener_banks(spacing, 1024, 256)
        header = (f"wiener_miso_dx{spacing}.hex : MISO Wiener banks for column spacing {spacing}",
                  "Generated by dv/model/bol_tables.py, do not edit.",
                  "Taps of odd t interpolate the class of the carrier's column, taps of",
                  "even t the other class; factors from the own-class taps, Dy 4.")
        write_hex(os.path.join(directory, f"wiener_miso_dx{spacing}.hex"),
                  wiener_words(banks, spacing, 4, miso=True), header)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--hex", required=True, help="output folder")
    args = parser.parse_args()
    write_all(args.hex)


if __name__ == "__main__":
    main()
