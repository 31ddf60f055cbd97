#!/usr/bin/env python3
# ============================================================================
# chest_model.py : NumPy reference of the channel estimator
# ============================================================================
"""Scenario builder and floating-point reference for bol_chest.

The reference follows the unit's description: least-squares estimates at the
pilot columns, rotation by the CPE and window-offset difference, linear time
interpolation with the P2 and frame-closing rules, and Wiener interpolation in
frequency with the band-edge columns repeated. It works in absolute values
(mantissa times 2^exponent) and never looks at the design.
"""
import os
import re
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import bol_tables  # noqa: E402


# ---------------------------------------------------------------------------
# Field positions from the include files
# ---------------------------------------------------------------------------
def _read_localparams(names):
    values = {}
    for name in names:
        with open(os.path.join(ROOT, "rtl", "include", name)) as handle:
            for line in handle:
                match = re.match(r"\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", line)
                if not match:
                    continue
                expr = re.sub(r"\d+'[dh]([0-9A-Fa-f_]+)",
                              lambda m: str(int(m.group(1).replace("_", ""),
                                                16 if "'h" in m.group(0) else 10)),
                              match.group(2))
                try:
                    values[match.group(1)] = int(eval(expr, {}, dict(values)))
                except Exception:
                    pass
    return values


P = _read_localparams(["bol_defs.vh", "bol_regs.vh"])

STYPE_P2 = P["STYPE_P2"]
STYPE_DATA = P["STYPE_DATA"]
STYPE_FC = P["STYPE_FC"]
STYPE_TDATA = P["STYPE_TDATA"]
STYPE_PROBE = P["STYPE_PROBE"]
CLS_DATA = P["CLS_DATA"]
CLS_SP = P["CLS_SP"]
CLS_CP = P["CLS_CP"]
CLS_P2P = P["CLS_P2P"]
TBL_PN = P["TBL_PN"]
TBL_WIENER = P["TBL_WIENER"]
TBL_CPL = P["TBL_CPL"]


def pack_tag(**fields):
    widths = {"CH": P["CH_W"], "KIND": P["KIND_W"], "LOG2": 4, "FRM": P["FRM_W"],
              "SYM": P["SYM_W"], "STYPE": P["STYPE_W"], "BANK": 1, "WSTART": P["SIDX_W"],
              "WOFF": P["WOFF_W"], "GI": P["GI_LEN_W"], "DISC": 1, "FRAC": P["PH_W"],
              "BUDGET": P["BUDGET_W"], "GEN": P["GEN_W"], "BIN0": 16, "NOUT": 16, "K0": P["K_W"]}
    tag = 0
    for name, value in fields.items():
        width = widths[name.upper()]
        tag |= (int(value) & ((1 << width) - 1)) << P["JT_%s_LSB" % name.upper()]
    return tag


def tag_field(tag, name, width):
    return (tag >> P["JT_%s_LSB" % name]) & ((1 << width) - 1)


def pack_cfg(cfg):
    vec = 0

    def put(lsb, width, value):
        nonlocal vec
        vec |= (int(value) & ((1 << width) - 1)) << lsb

    put(P["CFG_LOG2_LSB"], P["CFG_LOG2_W"], cfg["log2n"])
    put(P["CFG_CAUSAL_LSB"], 1, cfg["causal"])
    put(P["CFG_ALPHA_LSB"], P["CFG_ALPHA_W"], cfg["alpha"])
    put(P["CFG_WBANK_LSB"], P["CFG_WBANK_W"], cfg["wbank"])
    put(P["CFG_FC_LSB"], 1, cfg["fc"])
    put(P["CFG_MISO_LSB"], 1, cfg.get("miso", 0))
    put(P["CFG_DX_LSB"], P["CFG_DX_W"], cfg["dx"])
    put(P["CFG_DY_LSB"], P["CFG_DY_W"], cfg["dy"])
    put(P["CFG_P2DX_LSB"], P["CFG_P2DX_W"], cfg["p2dx"])
    put(P["CFG_LDATA_LSB"], P["CFG_LDATA_W"], cfg["ldata"])
    put(P["CFG_NP2_LSB"], P["CFG_NP2_W"], cfg["np2"])
    put(P["CFG_KTOT_LSB"], P["CFG_KTOT_W"], cfg["ktot"])
    codes = cfg["amp_codes"]
    put(P["CFG_ASP_LSB"], 16, codes["sp"])
    put(P["CFG_ACP_LSB"], 16, codes["cp"])
    put(P["CFG_AP2_LSB"], 16, codes["p2"])
    put(P["CFG_AFC_LSB"], 16, codes["fc"])
    put(P["CFG_SEED_LSB"], P["CFG_SEED_W"], cfg["seed"])
    return [(vec >> (32 * n)) & 0xFFFFFFFF for n in range(P["CFG_NREG"])]


# ---------------------------------------------------------------------------
# Configuration and tables
# ---------------------------------------------------------------------------
def make_cfg(log2n=10, dx=3, dy=4, p2dx=3, np2=1, ldata=12, fc=1, wbank=2, seed=0x5A3,
             cp=True, causal=0, alpha=2, miso=0):
    _, codes = bol_tables.amplitudes()
    ktot = bol_tables.k_total(log2n)
    return {"log2n": log2n, "dx": dx, "dy": dy, "p2dx": p2dx, "np2": np2, "ldata": ldata,
            "fc": fc, "wbank": wbank, "seed": seed, "ktot": ktot, "amp_codes": codes,
            "causal": causal, "alpha": alpha, "miso": miso,
            "cp": cp, "pp": bol_tables.pilot_pattern(dx, dy),
            "cp_pos": set(bol_tables.cp_positions(log2n, pp=bol_tables.pilot_pattern(dx, dy)))
            if cp else set()}


def wiener_tables(cfg, guard_fraction=0.25, other=None):
    """Coefficients [bank][phase][tap] as loaded (quantized) and their words.
    With a second configuration, its data and P2 banks are loaded as well."""
    size = 1 << cfg["log2n"]
    guard = int(size * guard_fraction)
    make = miso_wiener_banks if cfg.get("miso") else bol_tables.wiener_banks
    data_banks = make(cfg["dx"], size, guard)
    p2_banks = make(cfg["p2dx"], size, guard)
    banks = np.zeros((8, 32, 8))
    for bank in range(8):
        banks[bank] = data_banks[bank]
    banks[(cfg["wbank"] + 1) % 8] = p2_banks[cfg["wbank"]]
    if other is not None:
        make = miso_wiener_banks if other.get("miso") else bol_tables.wiener_banks
        banks[other["wbank"]] = make(other["dx"], size, guard)[other["wbank"]]
        banks[(other["wbank"] + 1) % 8] = make(other["p2dx"], size, guard)[other["wbank"]]
    words = bol_tables.wiener_words(banks)
    quant = np.array([((w ^ 0x8000) - 0x8000) / 2.0**14 for w in words]).reshape(8, 32, 8)
    return quant, words


def miso_wiener_bank(spacing, delay_fraction, snr_db=30.0):
    """MISO coefficients [phase][tap]: the taps of odd t interpolate the class
    of column j from columns j-2, j, j+2, j+4, the taps of even t the other
    class from columns j-3, j-1, j+1, j+3, each at twice the spacing."""
    coeff = np.zeros((bol_tables.WIENER_PHASES, bol_tables.WIENER_TAPS))
    noise = 10 ** (-snr_db / 10)

    def corr(delta):
        return np.sinc(delay_fraction * delta)

    for taps in ((1, 3, 5, 7), (0, 2, 4, 6)):
        offsets = (np.array(taps) - 3) * spacing
        r_pp = corr(offsets[:, None] - offsets[None, :]) + noise * np.eye(len(taps))
        for phase in range(min(spacing, bol_tables.WIENER_PHASES)):
            coeff[phase, list(taps)] = np.linalg.solve(r_pp, corr(phase - offsets))
    return coeff


def miso_wiener_banks(spacing, fft_size, guard):
    """Eight MISO banks, bank b sized for delays up to (b+1)/8 of the guard."""
    return np.array([miso_wiener_bank(spacing, max(guard * (bank + 1) / 8.0 / fft_size,
                                                   1.0 / fft_size)) for bank in range(8)])


def miso_index(index, last):
    """Band-edge rule of MISO: a column of the same class as the tap index."""
    if index < 0:
        return index % 2
    if index > last:
        return last if (index - last) % 2 == 0 else last - 1
    return index


def cpl_words(cfg, bank, max_fft_log2=13):
    """Address and word of every entry of the continual-pilot list of a bank."""
    entries = sorted(cfg["cp_pos"]) + [bol_tables.CPL_END]
    base = bank << (max_fft_log2 - 5)
    return [(base + index, word) for index, word in enumerate(entries)]


# ---------------------------------------------------------------------------
# Carrier classes and reference values
# ---------------------------------------------------------------------------
def classes(cfg, stype, sym):
    ktot, dx, dy = cfg["ktot"], cfg["dx"], cfg["dy"]
    k = np.arange(ktot)
    cls = np.full(ktot, CLS_DATA)
    cp = np.zeros(ktot, bool)
    cp[list(cfg["cp_pos"])] = True
    # continual pilots in data symbols only, as in the standard
    if stype in (STYPE_DATA, STYPE_TDATA):
        cls[cp] = CLS_CP
    edge = (k == 0) | (k == ktot - 1)
    if stype == STYPE_P2:
        cls[edge | (k % cfg["p2dx"] == 0)] = CLS_P2P
    elif stype == STYPE_FC:
        cls[edge | (k % dx == 0)] = CLS_P2P
    else:
        cls[edge | (k % (dx * dy) == dx * (sym % dy))] = CLS_SP
    return cls


def amplitude_codes(cfg, stype, cls):
    codes = cfg["amp_codes"]
    amp = np.zeros(len(cls), dtype=int)
    amp[cls == CLS_SP] = codes["sp"]
    amp[cls == CLS_CP] = codes["cp"]
    amp[cls == CLS_P2P] = codes["fc"] if stype == STYPE_FC else codes["p2"]
    return amp


def sign_bits(cfg, sym):
    return bol_tables.ref_prbs(cfg["ktot"], cfg["seed"]) ^ bol_tables.pn_sequence()[sym]


# ---------------------------------------------------------------------------
# Channel and received cells
# ---------------------------------------------------------------------------
class Channel:
    """Static multipath with a slow per-path phase drift."""

    def __init__(self, rng, size, paths=((0, 1.0), (9, 0.5), (23, 0.3)), drift=0.02):
        self.size = size
        self.delays = np.array([d for d, _ in paths], float)
        self.gains = np.array([g for _, g in paths], complex) * np.exp(
            2j * np.pi * rng.random(len(paths)))
        self.drift = drift * rng.standard_normal(len(paths))

    def response(self, ktot, symbol_time):
        k = np.arange(ktot)
        centre = (ktot - 1) // 2
        phase = np.exp(1j * self.drift * symbol_time)
        return ((self.gains * phase)[None, :] * np.exp(
            -2j * np.pi * np.outer(k - centre, self.delays) / self.size)).sum(axis=1)


def miso_second(cfg, stype, cls, x):
    """Second transmitter: Alamouti pairs of data cells, pilots with the sign
    (-1)^floor(k / S), nothing on an unpaired last data cell."""
    ktot = cfg["ktot"]
    k = np.arange(ktot)
    spacing = cfg["p2dx"] if stype == STYPE_P2 else cfg["dx"]
    x2 = np.zeros(ktot, complex)
    pilot = np.isin(cls, (CLS_SP, CLS_CP, CLS_P2P))
    x2[pilot] = x[pilot] * np.where((k[pilot] // spacing) % 2 == 1, -1.0, 1.0)
    data = np.nonzero(cls == CLS_DATA)[0]
    for a, b in zip(data[0::2], data[1::2]):
        x2[a] = -np.conj(x[b])
        x2[b] = np.conj(x[a])
    return x2


def make_symbol(rng, cfg, channel, stype, frame, sym, time, exp, cpe, woff, gen, bank=0,
                scale=2.0**11, margin=2, noise=0.0, channel2=None):
    ktot = cfg["ktot"]
    size = 1 << cfg["log2n"]
    cls = classes(cfg, stype, sym)
    amp = amplitude_codes(cfg, stype, cls) / 2.0**14
    sign = sign_bits(cfg, sym)
    x = (rng.choice([-1, 1], ktot) + 1j * rng.choice([-1, 1], ktot)) / np.sqrt(2)
    pilot = np.isin(cls, (CLS_SP, CLS_CP, CLS_P2P))
    x[pilot] = amp[pilot] * (1 - 2 * sign[pilot])
    h = channel.response(ktot, time)
    k = np.arange(ktot)
    turn = np.exp(2j * np.pi * (cpe / 65536.0 + k * woff / size))
    y = h * x * turn + noise * (rng.standard_normal(ktot) + 1j * rng.standard_normal(ktot))
    h2 = np.zeros(ktot, complex)
    h_seen = h
    if cfg.get("miso"):
        h2 = channel2.response(ktot, time)
        y = y + h2 * miso_second(cfg, stype, cls, x) * turn
        spacing = cfg["p2dx"] if stype == STYPE_P2 else cfg["dx"]
        # a pilot is estimated through the channel of its own sign class
        seen = h + np.where((k // spacing) % 2 == 1, -1.0, 1.0) * h2
        h_seen = np.where(pilot, seen, h)
        h2 = np.where(pilot, 0.0, h2)
    mant = y * scale / 2.0**(exp - 3)
    re = np.clip(np.round(mant.real), -32768, 32767).astype(int)
    im = np.clip(np.round(mant.imag), -32768, 32767).astype(int)
    labels = list(range(-margin, ktot + margin))
    cells = []
    for label in labels:
        if 0 <= label < ktot:
            cells.append((label, int(re[label]), int(im[label])))
        else:
            cells.append((label, int(rng.integers(-2000, 2000)), int(rng.integers(-2000, 2000))))
    tag = pack_tag(ch=1, kind=P["KIND_DATA"], log2=cfg["log2n"], frm=frame, sym=sym,
                   stype=stype, bank=bank, woff=woff, gen=gen, nout=len(labels),
                   k0=-margin)
    return {"stype": stype, "frame": frame, "sym": sym, "exp": exp, "cpe": cpe % 65536,
            "woff": woff, "gen": gen, "tag": tag, "cells": cells, "cls": cls,
            "ref": np.where(pilot, np.where(sign == 1, -1, 1) * amplitude_codes(cfg, stype, cls),
                            0),
            "re": re, "im": im, "h_true": h_seen * turn, "h2_true": h2 * turn, "disc": 0,
            "cfg": cfg}


# ---------------------------------------------------------------------------
# Reference estimator
# ---------------------------------------------------------------------------
class Reference:
    """Event-level model of the estimator: unloads, drops and restarts in order."""

    def __init__(self, cfg, wiener):
        self.cfg = cfg
        self.wiener = wiener
        self.reset()

    def reset(self):
        self.waiting = []
        self.out = []
        self.epoch_low = 0
        self.epoch_wrap = False
        self.last_stype = None
        self.last_cfg = None
        self.epoch_p2 = False
        self.avail = None
        self.fc_ok = False
        self.last = None
        self.restart_pend = False
        self.disc_pend = False
        self.obs = {}
        self.p2_est = None
        self.p2_sym = None
        self.fc_sym = None
        self.spread = None
        self.state = {}

    # pilots of one symbol at its own columns, absolute value
    def observations(self, symbol):
        cfg = symbol.get("cfg", self.cfg)
        ktot = cfg["ktot"]
        value = (symbol["re"] + 1j * symbol["im"]) * 2.0**symbol["exp"]
        k = np.arange(ktot)
        amp = amplitude_codes(cfg, symbol["stype"], symbol["cls"]) / 2.0**14
        sign = np.where(symbol["ref"] < 0, -1.0, 1.0)
        if symbol["stype"] == STYPE_P2:
            spacing = cfg["p2dx"]
            mask = (k % spacing == 0) & (symbol["cls"] == CLS_P2P)
        elif symbol["stype"] == STYPE_FC:
            spacing = cfg["dx"]
            mask = (k % spacing == 0) & (symbol["cls"] == CLS_P2P)
        else:
            spacing = cfg["dx"]
            dy = cfg["dy"]
            mask = (k % (spacing * dy) == spacing * (symbol["sym"] % dy)) & (symbol["cls"] == CLS_SP)
        cols = {}
        for carrier in np.nonzero(mask)[0]:
            cols[carrier // spacing] = value[carrier] * sign[carrier] / amp[carrier]
        return cols

    def turn(self, target, source, carrier):
        size = 1 << self.cfg["log2n"]
        angle = ((target["cpe"] - source["cpe"]) % 65536) / 65536.0 \
            + (carrier * (target["woff"] - source["woff"])) % size / size
        return np.exp(2j * np.pi * angle)

    def interpolate_miso(self, columns, spacing, bank, cls):
        """MISO: the two sign classes summed apart, turned back, then split
        into H1 and H2. A pilot keeps the channel of its own class."""
        ktot = self.cfg["ktot"]
        size = 1 << self.cfg["log2n"]
        centre = self.cfg.get("wadv", 0)
        last = len(columns) - 1
        turned = [value * np.exp(2j * np.pi * (index * spacing * centre % size) / size)
                  for index, value in enumerate(columns)]
        same = np.zeros(ktot, complex)
        other = np.zeros(ktot, complex)
        for carrier in range(ktot):
            base = carrier // spacing
            phase = carrier - base * spacing
            back = np.exp(-2j * np.pi * (carrier * centre % size) / size)
            taps = [turned[miso_index(base + t - 3, last)] for t in range(8)]
            weights = self.wiener[bank][phase]
            same[carrier] = sum(weights[t] * taps[t] for t in (1, 3, 5, 7)) * back
            other[carrier] = sum(weights[t] * taps[t] for t in (0, 2, 4, 6)) * back
        k = np.arange(ktot)
        sign = np.where((k // spacing) % 2 == 1, -1.0, 1.0)
        pilot = np.isin(cls, (CLS_SP, CLS_CP, CLS_P2P))
        h = np.where(pilot, same, (same + other) / 2)
        h2 = np.where(pilot, 0.0, sign * (same - other) / 2)
        return h, h2, same, other

    def interpolate(self, columns, spacing, bank):
        # the banks fit a delay profile centred on zero, so the columns are
        # turned to the window advance first and the estimate turned back
        ktot = self.cfg["ktot"]
        size = 1 << self.cfg["log2n"]
        centre = self.cfg.get("wadv", 0)
        count = len(columns)
        turned = [value * np.exp(2j * np.pi * (index * spacing * centre % size) / size)
                  for index, value in enumerate(columns)]
        out = np.zeros(ktot, complex)
        for carrier in range(ktot):
            base = carrier // spacing
            phase = carrier - base * spacing
            taps = [turned[min(max(base + t - 3, 0), count - 1)] for t in range(8)]
            out[carrier] = np.dot(self.wiener[bank][phase], taps) * np.exp(
                -2j * np.pi * (carrier * centre % size) / size)
        return out

    def equalize(self, symbol, snap):
        cfg = symbol.get("cfg", self.cfg)
        ktot = cfg["ktot"]
        stype = symbol["stype"]
        if stype in (STYPE_P2, STYPE_FC):
            spacing = cfg["p2dx"] if stype == STYPE_P2 else cfg["dx"]
            count = (ktot - 1) // spacing + 1
            own = symbol["own_obs"]
            columns = [own.get(c, 0.0) for c in range(count)]
            bank = (cfg["wbank"] + (1 if stype == STYPE_P2 else 0)) % 8
            h2 = np.zeros(ktot, complex)
            if cfg.get("miso"):
                h, h2, same, other = self.interpolate_miso(columns, spacing, bank, symbol["cls"])
            else:
                h = self.interpolate(columns, spacing, bank)
            if stype == STYPE_P2:
                dx = cfg["dx"]
                self.p2_est = {c: h[c * dx] for c in range((ktot - 1) // dx + 1)}
                if cfg.get("miso"):
                    # the class of data column c
                    self.p2_est = {c: same[c * dx] if c % 2 == (c * dx // spacing) % 2
                                   else other[c * dx] for c in range((ktot - 1) // dx + 1)}
                self.p2_sym = symbol
                self.state = {c: (value, symbol) for c, value in self.p2_est.items()}
        else:
            dx, dy = cfg["dx"], cfg["dy"]
            count = (ktot - 1) // dx + 1
            d = symbol["index"]
            columns = []
            for c in range(count):
                rc = (c - cfg["np2"]) % dy
                dm = d % dy
                p1 = d - dm + rc - (dy if rc > dm else 0)
                p2 = p1 + dy
                q = d - p1
                v1 = snap["p2_ok"] if p1 < 0 else p1 >= snap["low"]
                v2 = p2 <= snap["high"]
                f2 = (not v2) and snap["fc_ok"]
                carrier = c * dx
                if cfg["causal"]:
                    value_c, seen = self.recursive(symbol, snap, c, carrier, rc == dm)
                    if not seen:
                        symbol["gap"] = True
                    columns.append(value_c)
                    continue

                def value(pos, use_fc=False):
                    if use_fc:
                        src = self.fc_sym
                        return src["own_obs"].get(c, 0.0) * self.turn(symbol, src, carrier)
                    if pos < 0:
                        src = self.p2_sym
                        return self.p2_est[c] * self.turn(symbol, src, carrier)
                    src = self.obs[pos]
                    return src["own_obs"][c] * self.turn(symbol, src, carrier)

                if not v1 and not (v2 or f2):
                    symbol["gap"] = True
                if v1 and (v2 or f2):
                    h1 = value(p1)
                    h2 = value(p2, f2)
                    columns.append(h1 + (h2 - h1) * q / dy)
                elif v1:
                    columns.append(value(p1))
                elif v2 or f2:
                    columns.append(value(p2, f2))
                else:
                    columns.append(0.0)
            h2 = np.zeros(ktot, complex)
            if cfg.get("miso"):
                h, h2, _, _ = self.interpolate_miso(columns, dx, cfg["wbank"], symbol["cls"])
            else:
                h = self.interpolate(columns, dx, cfg["wbank"])
            cols = np.array(columns) / 2.0**symbol["exp"]
            if cfg.get("miso"):
                # one CIR job per class; each class correlated on its own
                even, odd = cols[0::2], cols[1::2]
                symbol["columns"] = [even, odd]
                self.spread = (float(np.sum(np.abs(even[1:]) ** 2) + np.sum(np.abs(odd[1:]) ** 2)),
                               complex(np.sum(even[1:] * np.conj(even[:-1]))
                                       + np.sum(odd[1:] * np.conj(odd[:-1]))))
                self.spread_separation = 2 * dx
            else:
                self.spread = (float(np.sum(np.abs(cols[1:]) ** 2)),
                               complex(np.sum(cols[1:] * np.conj(cols[:-1]))))
                self.spread_separation = dx
                symbol["columns"] = [cols]
        self.out.append({"symbol": symbol, "h": h / 2.0**symbol["exp"],
                         "h2": h2 / 2.0**symbol["exp"], "snap": snap})

    def recursive(self, symbol, snap, column, carrier, observed):
        """Causal filter: per-column recursive estimate with 2^-alpha."""
        cfg = symbol.get("cfg", self.cfg)
        d, dy = symbol["index"], cfg["dy"]
        rc_pos = d - dy if observed else d - ((d - column + cfg["np2"]) % dy)
        if rc_pos < 0 and symbol.get("wrap"):
            # a symbol of the previous DVB-T frame: its estimate is held for
            # a column not yet observed, and an observation loads the column
            state_ok = not observed and rc_pos >= snap["low"]
        else:
            state_ok = snap["p2_ok"] if rc_pos < 0 else rc_pos >= snap["low"]
        old = None
        if state_ok:
            value, ref = self.state[column]
            old = value * self.turn(symbol, ref, carrier)
        if observed:
            obs = symbol["own_obs"][column]
            new = obs if old is None else old + (obs - old) / 2.0**cfg["alpha"]
            self.state[column] = (new, symbol)
            return new, True
        return (0.0, False) if old is None else (old, True)

    def ahead(self, cfg):
        return min(cfg["dy"] - 1, 3)

    def try_release(self):
        # every rule follows the configuration of the symbol's own bank
        while self.waiting:
            symbol = self.waiting[0]
            cfg = symbol.get("cfg", self.cfg)
            stype = symbol["stype"]
            # a symbol whose epoch has ended keeps the state it was released with
            closed = symbol.get("closed")
            fc_ok = closed["fc_ok"] if closed else self.fc_ok
            avail = closed["avail"] if closed else self.avail
            ready = (stype in (STYPE_P2, STYPE_FC) or symbol["released"] or fc_ok
                     or cfg["causal"])
            d = symbol.get("index", 0)
            if not ready and avail is not None:
                ready = avail >= d + self.ahead(cfg) or avail >= cfg["ldata"] - 1
            if not ready:
                return
            high = d if avail is None else min(avail, d + self.ahead(cfg))
            snap = {"low": symbol["low"], "high": high, "p2_ok": symbol["p2_seen"],
                    "fc_ok": fc_ok}
            self.waiting.pop(0)
            self.equalize(symbol, snap)

    def unload(self, symbol):
        cfg = symbol.get("cfg", self.cfg)
        stype, sym = symbol["stype"], symbol["sym"]
        index = sym - cfg["np2"]
        new_frame = stype == STYPE_P2 and sym == 0
        continues = (self.last is not None and not self.restart_pend and not new_frame
                     and sym == self.last + 1)
        wrap = (self.last is not None and not self.restart_pend
                and stype == STYPE_TDATA and self.last_stype == STYPE_TDATA and index == 0
                and self.last - self.last_cfg["np2"] == self.last_cfg["ldata"] - 1
                and cfg is self.last_cfg and cfg["causal"])
        symbol["disc"] = 1 if (self.disc_pend or symbol["disc"]) else 0
        if not continues:
            for other in self.waiting:
                other["released"] = True
                if "closed" not in other:
                    other["closed"] = {"fc_ok": self.fc_ok, "avail": self.avail}
            if wrap:
                self.epoch_low = max(self.epoch_low - self.last_cfg["ldata"], -16)
            else:
                self.epoch_low = 0 if new_frame else index
            self.epoch_wrap = wrap
            self.epoch_p2 = stype == STYPE_P2
            self.avail = None
            self.fc_ok = False
        # the P2 estimate serves the epoch that a P2 symbol starts or continues
        symbol["p2_seen"] = (continues and self.epoch_p2) or stype == STYPE_P2
        symbol["index"] = index
        symbol["low"] = self.epoch_low
        symbol["wrap"] = self.epoch_wrap
        symbol["released"] = False
        symbol["own_obs"] = self.observations(symbol)
        self.last = sym
        self.last_stype = stype
        self.last_cfg = cfg
        self.restart_pend = False
        self.disc_pend = False
        self.waiting.append(symbol)
        if stype == STYPE_FC:
            self.fc_sym = symbol
            self.fc_ok = True
        elif stype != STYPE_P2:
            self.obs[index] = symbol
            self.avail = index
        self.try_release()

    def drop(self):
        for symbol in self.waiting:
            symbol["released"] = True
        self.restart_pend = True
        self.disc_pend = True
        self.try_release()
