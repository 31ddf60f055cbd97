#!/usr/bin/env python3
# ============================================================================
# run.py : bol_chest unit tests against the NumPy reference
# ============================================================================
"""Builds a scenario, runs tb_chest in the simulator and checks every beat.

Cells, classes, pilot references, exponents, tags and symbol order must match
exactly. The channel estimate must match the reference within H_TOL_LSB.
"""
import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import chest_model as cm  # noqa: E402

ROOT = cm.ROOT
H_TOL_LSB = 12
# LS rounding of a probe pilot and the rotator at zero angle
PROBE_TOL_LSB = 2
LINE_TOL_LSB = 3
# quotient truncation and the CORDIC turn of the image report
IMG_TOL_LSB = 8
# A data symbol against the true channel. The causal filter lags the drifting
# test channel by about -19 dB, and a zero column leaves -6 dB or worse.
EPOCH_LIMIT_DB = -15.0

OP_END, OP_CFG, OP_RUN, OP_TABLE, OP_UNLOAD = 0, 1, 2, 3, 4
OP_DROP, OP_RESTART, OP_WAIT, OP_DRAIN, OP_RESET, OP_READY, OP_STALL = 5, 6, 7, 8, 9, 10, 11
OP_WADV = 12

# --miso sends every scenario from two transmitters
FORCE_MISO = False


def sign16(word):
    return ((word ^ 0x8000) - 0x8000) & 0xFFFFFFFF


class Scenario:
    def __init__(self, name, cfg, seed, cfg1=None):
        if FORCE_MISO:
            cfg = dict(cfg, miso=1)
        self.name = name
        self.cfg = cfg
        # bank 1 may hold another configuration (a switch between frames)
        self.cfg1 = cfg if cfg1 is None else cfg1
        self.bank = 0
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.wiener, self.wiener_words = cm.wiener_tables(cfg, other=cfg1)
        self.ref = cm.Reference(cfg, self.wiener)
        self.segments = [self.ref]
        self.channel = cm.Channel(self.rng, 1 << cfg["log2n"], **cfg.get("channel", {}))
        self.channel2 = None
        if cfg.get("miso") or self.cfg1.get("miso"):
            self.channel2 = cm.Channel(self.rng, 1 << cfg["log2n"],
                                       **cfg.get("channel2", {"paths": ((4, 0.8), (15, 0.4))}))
        self.time = 0
        self.gen = 0
        self.cpe = 0
        self.woff = 0
        self.frame = 0
        self.expected_beats = 0
        # a line added to the centre carrier of every unloaded symbol
        self.line = cfg.get("line")
        # (generation, frame) pairs left to the centre-carrier average
        self.settle_keys = set()
        # window probes: the run without them gives the cells they must leave
        self.with_probes = True
        self.probes = []
        self.probe_rng = np.random.default_rng(seed + 7919)

    def emit(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    def setup(self, run=True, readback=True):
        self.emit(OP_CFG, 0, *["%08x" % w for w in cm.pack_cfg(self.cfg)])
        self.emit(OP_CFG, 1, *["%08x" % w for w in cm.pack_cfg(self.cfg1)])
        self.emit(OP_RUN, 0)
        # window register: advance, centre-carrier enable and average shift
        centre_bits = (1 << 16) | (self.cfg["ccsh"] << 20) if "ccsh" in self.cfg else 0
        self.emit(OP_WADV, self.cfg.get("wadv", 0) | centre_bits)
        for addr, word in enumerate(cm.bol_tables.pn_words()):
            self.emit(OP_TABLE, cm.TBL_PN, addr, 1, "%08x" % word)
        for addr, word in enumerate(self.wiener_words):
            self.emit(OP_TABLE, cm.TBL_WIENER, addr, 1, "%08x" % word)
        for bank, cfg in enumerate((self.cfg, self.cfg1)):
            for addr, word in cm.cpl_words(cfg, bank):
                self.emit(OP_TABLE, cm.TBL_CPL, addr, 1, "%08x" % word)
        if readback:
            pn = cm.bol_tables.pn_words()
            for addr in (0, 5, 127):
                self.emit(OP_TABLE, cm.TBL_PN, addr, 0, "%08x" % pn[addr])
            for addr in (0, 77, 2047):
                word = self.wiener_words[addr]
                self.emit(OP_TABLE, cm.TBL_WIENER, addr, 0, "%08x" % sign16(word))
        if run:
            self.emit(OP_RUN, 1)

    def symbol(self, stype, sym, gap=40, exp=None, push=True, cut=-1, disc=False, probe=None):
        """probe: "unload" sends the symbol first as a window probe with the
        same samples, "drop" drops that probe."""
        if exp is None:
            exp = int(self.rng.integers(3, 5))
        self.cpe = (self.cpe + int(self.rng.integers(-3000, 3000))) % 65536
        if self.rng.random() < 0.3:
            self.woff += int(self.rng.integers(-3, 4))
        symbol = cm.make_symbol(self.rng, self.cfg1 if self.bank else self.cfg, self.channel,
                                stype, self.frame % 256, sym, self.time, exp, self.cpe,
                                self.woff, self.gen, bank=self.bank, channel2=self.channel2)
        self.time += 1
        if self.cfg.get("image") is not None and stype == cm.STYPE_DATA:
            add_image(symbol, self.cfg["image"])
        if disc:
            # the first job after windows start, as the window unit flags it
            symbol["tag"] |= 1 << cm.P["JT_DISC_LSB"]
            symbol["disc"] = 1
        cells = symbol["cells"]
        if self.line is not None:
            centre = (self.cfg["ktot"] - 1) // 2
            line = self.line * 2.0**11 / 2.0**(exp - 3)
            cells = [(k, int(np.clip(re + round(line.real), -32768, 32767)),
                      int(np.clip(im + round(line.imag), -32768, 32767)))
                     if k == centre else (k, re, im) for k, re, im in cells]
        if probe is not None and self.with_probes:
            self.send_probe(symbol, gap, cells, drop=probe == "drop")
        self.emit(OP_UNLOAD, "%x" % symbol["tag"], exp, len(symbol["cells"]), symbol["cpe"], gap,
                  cut)
        for k, re, im in cells:
            self.lines.append("%d %d %d" % (k, re, im))
        if hasattr(self, "image_symbols") and cut < 0:
            self.image_symbols.append(symbol)
        if cut >= 0:
            # restart in mid-unload: the symbol is lost and the generation moves on
            self.gen = (self.gen + 1) % 4
            self.ref.drop()
        elif push:
            self.ref.unload(symbol)
        return symbol

    def send_probe(self, symbol, gap, cells, drop=False, busy=False):
        """The probe of a P2 window: the same samples, JT_STYPE_PROBE and
        JT_DISC clear. Its CIR job must carry the LS estimates of its own P2
        pilots, none when a job was pending at its start (busy)."""
        stype_mask = ((1 << cm.P["STYPE_W"]) - 1) << cm.P["JT_STYPE_LSB"]
        tag = symbol["tag"] & ~stype_mask & ~(1 << cm.P["JT_DISC_LSB"])
        tag |= cm.STYPE_PROBE << cm.P["JT_STYPE_LSB"]
        if drop:
            self.emit(OP_DROP, "%x" % tag)
        else:
            self.emit(OP_UNLOAD, "%x" % tag, symbol["exp"], len(cells), symbol["cpe"], gap, -1)
            for k, re, im in cells:
                self.lines.append("%d %d %d" % (k, re, im))
        cfg = symbol["cfg"]
        own = self.ref.observations(symbol)
        count = (cfg["ktot"] - 1) // cfg["p2dx"] + 1
        cols = np.array([own.get(c, 0.0) for c in range(count)]) / 2.0**symbol["exp"]
        jobs = [cols[0::2], cols[1::2]] if cfg.get("miso") else [cols]
        self.probes.append({"tag": tag, "frame": symbol["frame"], "sym": symbol["sym"],
                            "gen": symbol["gen"], "cfg": cfg, "columns": jobs,
                            "jobs": 0 if (drop or busy) else len(jobs)})

    def probe_window(self, sym, gap=40):
        """A probe alone, from samples of its own that leave the rest of the
        scenario unchanged, sent while a CIR job is pending."""
        if not self.with_probes:
            return
        cfg = self.cfg1 if self.bank else self.cfg
        symbol = cm.make_symbol(self.probe_rng, cfg, self.channel, cm.STYPE_P2, self.frame % 256,
                                sym, self.time, 4, self.cpe, self.woff, self.gen, bank=self.bank,
                                channel2=self.channel2)
        self.send_probe(symbol, gap, symbol["cells"], busy=True)

    def frame_symbols(self, gap=40, skip=(), fc=None, cfg=None, silent=False):
        """silent: the skipped symbols are lost without a drop."""
        cfg = self.cfg if cfg is None else cfg
        fc = cfg["fc"] if fc is None else fc
        for sym in range(cfg["np2"]):
            self.symbol(cm.STYPE_P2, sym, gap)
        for index in range(cfg["ldata"]):
            sym = cfg["np2"] + index
            if sym in skip:
                if not silent:
                    self.drop_symbol(sym)
                continue
            last = index == cfg["ldata"] - 1
            self.symbol(cm.STYPE_FC if (last and fc) else cm.STYPE_DATA, sym, gap)
        self.frame += 1

    def dvbt_frame(self, gap=40):
        # DVB-T: no P2 and no closing symbol, pilots continue across frames
        for sym in range(self.cfg["ldata"]):
            self.symbol(cm.STYPE_TDATA, sym, gap)
        self.frame += 1

    def drop_symbol(self, sym):
        tag = cm.pack_tag(ch=1, kind=cm.P["KIND_DATA"], log2=self.cfg["log2n"],
                          frm=self.frame % 256, sym=sym, stype=cm.STYPE_DATA, gen=self.gen)
        self.emit(OP_DROP, "%x" % tag)
        self.ref.drop()

    def restart(self):
        self.emit(OP_RESTART)
        self.gen = (self.gen + 1) % 4
        self.ref.drop()

    def reset(self, cycles=7):
        self.emit(OP_RESET, cycles, "%08x" % cm.bol_tables.pn_words()[0])
        # a reset empties the continual-pilot lists, which firmware writes again
        for bank, cfg in enumerate((self.cfg, self.cfg1)):
            for addr, word in cm.cpl_words(cfg, bank):
                self.emit(OP_TABLE, cm.TBL_CPL, addr, 1, "%08x" % word)
        self.gen = 0
        self.ref = cm.Reference(self.cfg, self.wiener)
        self.segments.append(self.ref)

    def drain(self):
        total = len(self.segments[-1].out) * self.cfg["ktot"]
        self.emit(OP_DRAIN, total)

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines + [str(OP_END)]) + "\n")


def add_image(symbol, beta):
    """Adds beta times the conjugate of the mirror cell to every data cell
    whose mirror is a data cell, as an IQ imbalance would."""
    data = symbol["cls"] == cm.CLS_DATA
    pairs = data & data[::-1]
    y = symbol["re"] + 1j * symbol["im"]
    y = np.where(pairs, y + beta * np.conj(y[::-1]), y)
    symbol["re"] = np.clip(np.round(y.real), -32768, 32767).astype(int)
    symbol["im"] = np.clip(np.round(y.imag), -32768, 32767).astype(int)
    ktot = len(y)
    symbol["cells"] = [(k, int(symbol["re"][k]), int(symbol["im"][k])) if 0 <= k < ktot
                       else (k, re, im) for k, re, im in symbol["cells"]]


def image_model(symbol, phase):
    """2 sum(Y_k Y_m) / sum(|Y_k|^2 + |Y_m|^2) over the data pairs below the
    centre carrier, turned by twice the derotator phase, in Q1.15."""
    y = symbol["re"].astype(float) + 1j * symbol["im"].astype(float)
    ktot = len(y)
    half = (ktot - 1) // 2
    k = np.arange(half)
    m = ktot - 1 - k
    ok = (symbol["cls"][k] == cm.CLS_DATA) & (symbol["cls"][m] == cm.CLS_DATA)
    cross = np.sum(y[k][ok] * y[m][ok])
    power = np.sum(np.abs(y[k][ok]) ** 2 + np.abs(y[m][ok]) ** 2)
    err = 2 * cross / power * np.exp(2j * np.pi * 2 * phase / 65536.0)
    return err * 32768.0


# CTL_NOMT of the 8 MHz elementary rate, 24 MHz / (64/7 MHz) in Q4.44, and of
# the 1.7 MHz rate, 24 MHz / (131/71 MHz)
NOMT_8MHZ = 21 << 41
NOMT_1M7 = round(24 * 71 / 131 * 2 ** 44)


def image_gate_log2(log2n, nomt):
    """log2 of the derotator frequency gate in words of 24 MHz / 2^32: one bit
    less for every doubling of CTL_NOMT over its 8 MHz value, rounded up on
    the upper 16 bits of CTL_NOMT, and one bit less at 1K."""
    rate_shift = 0
    while rate_shift < 3 and nomt >> 32 > (NOMT_8MHZ >> 32) << rate_shift:
        rate_shift += 1
    return 23 - log2n - rate_shift - (1 if log2n == 10 else 0)


def check_image(scenario, path, phase, freq, nomt):
    """One report per data symbol, in order, against the model."""
    reports = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "IMG":
                reports.append([int(v) for v in parts[1:6]])
    expected = [s for s in scenario.image_symbols if s["stype"] == cm.STYPE_DATA]
    failures = []
    if len(reports) != len(expected):
        failures.append("%d image reports for %d data symbols" % (len(reports), len(expected)))
    log2n = scenario.cfg["log2n"]
    gate = abs(freq) < (1 << image_gate_log2(log2n, nomt))
    worst = 0.0
    for report, symbol in zip(reports, expected):
        use, log2, re, im, _ = report
        want = image_model(symbol, phase)
        err = abs(complex(re, im) - want)
        worst = max(worst, err)
        if err > IMG_TOL_LSB:
            failures.append("frame %d symbol %d: image %d%+dj against %.1f%+.1fj" % (
                symbol["frame"], symbol["sym"], re, im, want.real, want.imag))
        if use != int(gate) or log2 != log2n:
            failures.append("frame %d symbol %d: gate %d log2 %d against %d %d" % (
                symbol["frame"], symbol["sym"], use, log2, int(gate), log2n))
    mean = np.mean([complex(r[2], r[3]) for r in reports]) / 32768.0 if reports else 0
    print("FIGURE chest %s image reports %d, worst %.1f LSB against the model (limit %d), "
          "mean %.4f%+.4fj" % (scenario.name, len(reports), worst, IMG_TOL_LSB, mean.real,
                               mean.imag))
    return failures


# ---------------------------------------------------------------------------
# Checking
# ---------------------------------------------------------------------------
def parse_output(path):
    segments = [[]]
    cirs = [[]]
    info = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "B":
                segments[-1].append([int(v) for v in parts[1:12]] + [int(parts[12], 16)]
                                    + [int(v) for v in parts[13:16]])
            elif parts[0] == "CIR":
                cirs[-1].append((int(parts[1], 16), []))
            elif parts[0] == "CABORT":
                cirs[-1].pop()
            elif parts[0] == "L":
                cirs[-1][-1][1].append(int(parts[1]) + 1j * int(parts[2]))
            elif parts[0] == "RESET":
                segments.append([])
                cirs.append([])
            else:
                info[parts[0]] = parts[1]
    return segments, cirs, info


def check_cir(scenario, cirs, prefix_segments, skip_frames=()):
    """Every CIR job: tag fields and the column estimates, zero padded."""
    failures = []
    checked = 0
    worst = 0.0
    for seg_index, ref in enumerate(scenario.segments):
        records = cirs[seg_index] if seg_index < len(cirs) else []
        symbols = {(item["symbol"]["frame"], item["symbol"]["sym"]): item["symbol"]
                   for item in ref.out}
        # a MISO symbol gives two jobs in a row, the even class labelled from
        # tap 0 and the odd class from tap M2
        expect_next = None
        for tag, samples in records:
            frame = cm.tag_field(tag, "FRM", 8)
            sym = cm.tag_field(tag, "SYM", 12)
            name = "CIR segment %d frame %d sym %d" % (seg_index, frame, sym)
            # window probes are checked by check_probe_cir
            if cm.tag_field(tag, "STYPE", 3) == cm.STYPE_PROBE:
                continue
            if seg_index == 0 and frame in skip_frames:
                continue
            symbol = symbols.get((frame, sym))
            if symbol is None or "columns" not in symbol:
                failures.append("%s: no such data symbol" % name)
                expect_next = None
                continue
            if symbol.get("gap"):
                failures.append("%s: impulse response of a symbol with a column without "
                                "observation" % name)
            jobs = symbol["columns"]
            size = 1 << cm.tag_field(tag, "LOG2", 4)
            label = cm.tag_field(tag, "K0", 16)
            part = 1 if (len(jobs) == 2 and label != 0) else 0
            # a restart may abandon the odd-class job, so only a job of the same
            # generation counts against a missing one
            gen = cm.tag_field(tag, "GEN", 2)
            if (expect_next is not None and expect_next[2] == gen
                    and expect_next[:2] != (frame, sym)):
                failures.append("CIR segment %d: odd-class job of frame %d sym %d missing"
                                % (seg_index, expect_next[0], expect_next[1]))
            if part == 1 and (expect_next is None or expect_next[:2] != (frame, sym)):
                failures.append("%s: odd-class job without its even-class job" % name)
            expect_next = (frame, sym, gen) if (len(jobs) == 2 and part == 0) else None
            cols = jobs[part]
            want = max(512, 1 << int(np.ceil(np.log2(len(jobs[0])))))
            if size != want:
                failures.append("%s: size %d, expected %d" % (name, size, want))
            if label != part * size:
                failures.append("%s: first label %d, expected %d" % (name, label, part * size))
            if cm.tag_field(tag, "KIND", 2) != cm.P["KIND_CIR"]:
                failures.append("%s: kind" % name)
            if cm.tag_field(tag, "NOUT", 16) != size or cm.tag_field(tag, "CH", 2) != 1:
                failures.append("%s: taps or channel" % name)
            if cm.tag_field(tag, "GEN", 2) != symbol["gen"]:
                failures.append("%s: generation" % name)
            if len(samples) != size:
                if not (seg_index in prefix_segments and samples is records[-1][1]):
                    failures.append("%s: %d samples, expected %d" % (name, len(samples), size))
                continue
            got = np.array(samples)
            err = np.abs(np.concatenate(((got[:len(cols)] - cols).real,
                                         (got[:len(cols)] - cols).imag)))
            worst = max(worst, float(np.max(err)))
            if np.max(err) > H_TOL_LSB:
                failures.append("%s: column off by %.1f LSB" % (name, float(np.max(err))))
            if np.any(got[len(cols):] != 0):
                failures.append("%s: padding not zero" % name)
            checked += 1
    if checked == 0:
        failures.append("no CIR job checked")
    print("FIGURE chest %s CIR jobs checked %d, worst column error %.1f LSB (limit %d)" % (
        scenario.name, checked, worst, H_TOL_LSB))
    return failures


def probe_size(cfg):
    """Least power of two M with (K_total - 1) < M P2DX, halved in MISO, and
    at least 512."""
    size = 1
    while not cfg["ktot"] - 1 < size * cfg["p2dx"]:
        size *= 2
    if cfg.get("miso"):
        size //= 2
    return max(size, 512)


def check_probe_cir(scenario, cirs):
    """The CIR jobs of the window probes: one per probe (two in MISO), none
    for a dropped probe or one that started while a job was pending. The tag
    is the probe's with the CIR fields, the samples are the LS estimates of
    its own P2 pilots in column order, then zeros."""
    failures = []
    worst = 0.0
    seen = {}
    records = [(tag, samples) for segment in cirs for tag, samples in segment
               if cm.tag_field(tag, "STYPE", 3) == cm.STYPE_PROBE]
    for tag, samples in records:
        key = (cm.tag_field(tag, "FRM", 8), cm.tag_field(tag, "SYM", 12),
               cm.tag_field(tag, "GEN", 2))
        name = "probe CIR frame %d sym %d gen %d" % key
        probe = next((p for p in scenario.probes
                      if (p["frame"], p["sym"], p["gen"]) == key), None)
        if probe is None:
            failures.append("%s: no such probe" % name)
            continue
        part = seen.get(key, 0)
        seen[key] = part + 1
        if part >= probe["jobs"]:
            failures.append("%s: job %d, expected %d" % (name, part + 1, probe["jobs"]))
            continue
        size = probe_size(probe["cfg"])
        want = probe["tag"]
        for field, width in (("KIND", 2), ("LOG2", 4), ("BIN0", 16), ("NOUT", 16), ("K0", 16)):
            want &= ~(((1 << width) - 1) << cm.P["JT_%s_LSB" % field])
        want |= cm.pack_tag(kind=cm.P["KIND_CIR"], log2=size.bit_length() - 1, bin0=0,
                            nout=size, k0=part * size)
        fields = ("CH", "KIND", "LOG2", "FRM", "SYM", "STYPE", "BANK", "WSTART", "WOFF", "GI",
                  "DISC", "FRAC", "BUDGET", "GEN", "BIN0", "NOUT", "K0")
        widths = {"CH": 2, "KIND": 2, "LOG2": 4, "FRM": 8, "SYM": 12, "STYPE": 3, "BANK": 1,
                  "WSTART": 32, "WOFF": 16, "GI": 13, "DISC": 1, "FRAC": 16, "BUDGET": 24,
                  "GEN": 2, "BIN0": 16, "NOUT": 16, "K0": 16}
        for field in fields:
            got = cm.tag_field(tag, field, widths[field])
            expect = cm.tag_field(want, field, widths[field])
            if got != expect:
                failures.append("%s: tag %s %d, expected %d" % (name, field, got, expect))
        if len(samples) != size:
            failures.append("%s: %d samples, expected %d" % (name, len(samples), size))
            continue
        cols = probe["columns"][part]
        got = np.array(samples)
        err = np.abs(np.concatenate(((got[:len(cols)] - cols).real,
                                     (got[:len(cols)] - cols).imag)))
        worst = max(worst, float(np.max(err)))
        if np.max(err) > PROBE_TOL_LSB:
            failures.append("%s: column off by %.1f LSB" % (name, float(np.max(err))))
        if np.any(got[len(cols):] != 0):
            failures.append("%s: padding not zero" % name)
    for probe in scenario.probes:
        key = (probe["frame"], probe["sym"], probe["gen"])
        if seen.get(key, 0) != probe["jobs"]:
            failures.append("probe frame %d sym %d gen %d: %d CIR jobs, expected %d"
                            % (key + (seen.get(key, 0), probe["jobs"])))
    print("FIGURE chest %s probe CIR jobs %d for %d probes, worst column error %.1f LSB "
          "(limit %d)" % (scenario.name, len(records), len(scenario.probes), worst,
                          PROBE_TOL_LSB))
    return failures


def compare_runs(probe_run, plain_run):
    """The run with the probes against the run without them: the same beats,
    bit for bit, and the same data CIR jobs."""
    failures = []
    beats, cirs = probe_run
    plain_beats, plain_cirs = plain_run
    carried = sum(1 for segment in beats for beat in segment
                  if cm.tag_field(beat[11], "STYPE", 3) == cm.STYPE_PROBE)
    if carried:
        failures.append("%d beats carry a probe" % carried)
    if beats != plain_beats:
        total = sum(len(segment) for segment in beats)
        plain_total = sum(len(segment) for segment in plain_beats)
        differ = sum(1 for a, b in zip((x for s in beats for x in s),
                                       (x for s in plain_beats for x in s)) if a != b)
        failures.append("beats differ from the run without probes: %d against %d beats, %d "
                        "differ" % (total, plain_total, differ))
    data_cirs = [[job for job in segment if cm.tag_field(job[0], "STYPE", 3) != cm.STYPE_PROBE]
                 for segment in cirs]
    if data_cirs != plain_cirs:
        failures.append("data CIR jobs differ from the run without probes")
    print("FIGURE chest compare %d beats and %d data CIR jobs with the run without probes: %s"
          % (sum(len(segment) for segment in beats),
             sum(len(segment) for segment in data_cirs),
             "identical" if not failures else "differ"))
    return failures


def check(scenario, beats_by_segment, prefix_segments, settle=0, line_tol=0):
    """settle: symbols of the first segment left unchecked while the
    centre-carrier average converges; line_tol: limit of the centre cell."""
    cfg = scenario.cfg
    ktot = cfg["ktot"]
    centre = (ktot - 1) // 2
    line_worst = 0
    failures = []
    err_sq = 0.0
    sig_sq = 0.0
    true_err = 0.0
    true_sig = 0.0
    rtl_true_err = 0.0
    max_err = 0
    max_err_h2 = 0.0
    symbols = 0
    for seg_index, ref in enumerate(scenario.segments):
        beats = beats_by_segment[seg_index] if seg_index < len(beats_by_segment) else []
        expected = ref.out
        partial = seg_index in prefix_segments
        if not partial and len(beats) != len(expected) * ktot:
            failures.append("segment %d: %d beats, expected %d" % (seg_index, len(beats),
                                                                   len(expected) * ktot))
        for number, item in enumerate(expected):
            chunk = beats[number * ktot:(number + 1) * ktot]
            if partial and len(chunk) < ktot:
                break
            if seg_index == 0 and number < settle:
                continue
            symbol = item["symbol"]
            if (symbol["gen"], symbol["frame"]) in scenario.settle_keys:
                continue
            name = "segment %d symbol %d (frame %d sym %d)" % (seg_index, number,
                                                               symbol["frame"], symbol["sym"])
            beat = np.array([b[:11] for b in chunk])
            beat2 = np.array([b[12:14] for b in chunk])
            tags = [b[11] for b in chunk]
            if len(chunk) != ktot:
                failures.append("%s: %d beats" % (name, len(chunk)))
                continue
            if not np.array_equal(beat[:, 0], np.arange(ktot)):
                failures.append("%s: carrier order" % name)
            if beat[0, 9] != 1 or beat[-1, 10] != 1 or beat[1:, 9].any() or beat[:-1, 10].any():
                failures.append("%s: first/last flags" % name)
            tag = tags[0]
            for field, width, want in (("SYM", 12, symbol["sym"]), ("FRM", 8, symbol["frame"]),
                                       ("STYPE", 3, symbol["stype"]), ("GEN", 2, symbol["gen"]),
                                       ("DISC", 1, symbol["disc"])):
                got = cm.tag_field(tag, field, width)
                if got != want:
                    failures.append("%s: tag %s %d, expected %d" % (name, field, got, want))
            # the mark of a column without observation, on every beat
            gap_want = int(bool(symbol.get("gap")))
            if any(b[14] != gap_want for b in chunk):
                failures.append("%s: ce_gap %d on %d beats, expected on every beat"
                                % (name, 1 - gap_want, sum(b[14] != gap_want for b in chunk)))
            if not np.array_equal(beat[:, 1], symbol["cls"]):
                failures.append("%s: classes differ at %d carriers" % (
                    name, int(np.sum(beat[:, 1] != symbol["cls"]))))
            if not np.array_equal(beat[:, 2], symbol["ref"]):
                failures.append("%s: pilot references differ" % name)
            cell_re = beat[:, 3].copy()
            cell_im = beat[:, 4].copy()
            if line_tol:
                # the centre cell keeps the residual of the removed line
                line_off = max(abs(int(cell_re[centre]) - int(symbol["re"][centre])),
                               abs(int(cell_im[centre]) - int(symbol["im"][centre])))
                line_worst = max(line_worst, line_off)
                if line_off > line_tol:
                    failures.append("%s: centre cell off by %d LSB" % (name, line_off))
                cell_re[centre] = symbol["re"][centre]
                cell_im[centre] = symbol["im"][centre]
            if not (np.array_equal(cell_re, symbol["re"]) and np.array_equal(cell_im,
                                                                            symbol["im"])):
                failures.append("%s: cells differ" % name)
            if not (np.all(beat[:, 7] == symbol["exp"]) and np.all(beat[:, 8] == symbol["exp"])):
                failures.append("%s: exponents" % name)
            h_rtl = beat[:, 5] + 1j * beat[:, 6]
            h_ref = item["h"]
            miso = symbol["cfg"].get("miso")
            # in MISO the second estimate is checked as a second block of carriers
            if miso:
                h_rtl = np.concatenate((h_rtl, beat2[:, 0] + 1j * beat2[:, 1]))
                h_ref = np.concatenate((h_ref, item["h2"]))
            elif np.any(beat2 != 0):
                failures.append("%s: second estimate not zero in SISO" % name)
            diff = np.abs(np.concatenate(((h_rtl - h_ref).real, (h_rtl - h_ref).imag)))
            worst = float(np.max(diff))
            max_err = max(max_err, worst)
            if worst > H_TOL_LSB:
                failures.append("%s: estimate off by %.1f LSB at carrier %d" % (
                    name, worst, int(np.argmax(diff) % ktot)))
            if miso:
                # cells as the pilot or data channel sees them
                worst_h2 = float(np.max(np.abs(np.concatenate((
                    (h_rtl - h_ref)[ktot:].real, (h_rtl - h_ref)[ktot:].imag)))))
                max_err_h2 = max(max_err_h2, worst_h2)
            err_sq += float(np.sum(np.abs(h_rtl - h_ref) ** 2))
            sig_sq += float(np.sum(np.abs(h_ref) ** 2))
            h_true = symbol["h_true"] * 2.0**14 / 2.0**symbol["exp"]
            if miso:
                h_true = np.concatenate((h_true,
                                         symbol["h2_true"] * 2.0**14 / 2.0**symbol["exp"]))
            true_err += float(np.sum(np.abs(h_ref - h_true) ** 2))
            rtl_true_err += float(np.sum(np.abs(h_rtl - h_true) ** 2))
            true_sig += float(np.sum(np.abs(h_true) ** 2))
            symbols += 1
    return failures, {"rtl_vs_ref_db": 10 * np.log10(max(err_sq, 1e-30) / max(sig_sq, 1e-30)),
                      "ref_vs_true_db": 10 * np.log10(max(true_err, 1e-30) / max(true_sig, 1e-30)),
                      "rtl_vs_true_db": 10 * np.log10(max(rtl_true_err, 1e-30)
                                                      / max(true_sig, 1e-30)),
                      "max_err": max_err, "max_err_h2": max_err_h2, "symbols": symbols,
                      "line_worst": line_worst}


def check_frame_start(scenario, beats_by_segment):
    """Estimates of the first Dy - 1 symbols of every frame after the first
    against the true channel. None may be worse than the worst symbol of the
    rest of those frames, so a column left without an estimate shows."""
    cfg = scenario.cfg
    ktot = cfg["ktot"]
    failures = []
    beats = beats_by_segment[0] if beats_by_segment else []
    start, rest = [], []
    for number, item in enumerate(scenario.segments[0].out):
        symbol = item["symbol"]
        if symbol["frame"] == 0:
            continue
        name = "frame %d sym %d" % (symbol["frame"], symbol["sym"])
        chunk = beats[number * ktot:(number + 1) * ktot]
        if len(chunk) != ktot:
            failures.append("%s: no beats" % name)
            continue
        beat = np.array([b[:11] for b in chunk])
        h_rtl = beat[:, 5] + 1j * beat[:, 6]
        h_true = symbol["h_true"] * 2.0**14 / 2.0**symbol["exp"]
        ratio = 10 * np.log10(max(float(np.sum(np.abs(h_rtl - h_true) ** 2)), 1e-30)
                              / float(np.sum(np.abs(h_true) ** 2)))
        (start if symbol["sym"] < cfg["dy"] - 1 else rest).append((ratio, name))
    if not start or not rest:
        failures.append("no frame-start symbols to check")
        return failures, float("nan"), float("nan")
    limit = max(rest)[0]
    for ratio, name in start:
        if ratio > limit:
            failures.append("%s: estimate against true channel %.1f dB, limit %.1f dB"
                            % (name, ratio, limit))
    return failures, max(start)[0], limit


def check_epochs(scenario, beats_by_segment, limit_db):
    """Every data symbol against the true channel, except those whose time
    filter has a column without observation."""
    ktot = scenario.cfg["ktot"]
    failures = []
    beats = beats_by_segment[0] if beats_by_segment else []
    worst, gaps, checked = -200.0, [], 0
    for number, item in enumerate(scenario.segments[0].out):
        symbol = item["symbol"]
        if symbol["stype"] not in (cm.STYPE_DATA, cm.STYPE_TDATA):
            continue
        name = "frame %d sym %d" % (symbol["frame"], symbol["sym"])
        if symbol.get("gap"):
            gaps.append(name)
            continue
        chunk = beats[number * ktot:(number + 1) * ktot]
        if len(chunk) != ktot:
            failures.append("%s: no beats" % name)
            continue
        beat = np.array([b[:11] for b in chunk])
        h_rtl = beat[:, 5] + 1j * beat[:, 6]
        h_true = symbol["h_true"] * 2.0**14 / 2.0**symbol["exp"]
        ratio = 10 * np.log10(max(float(np.sum(np.abs(h_rtl - h_true) ** 2)), 1e-30)
                              / float(np.sum(np.abs(h_true) ** 2)))
        worst = max(worst, ratio)
        checked += 1
        if ratio > limit_db:
            failures.append("%s: estimate against true channel %.1f dB, limit %.0f dB"
                            % (name, ratio, limit_db))
    print("FIGURE chest %s data symbols against true channel worst %.1f dB over %d symbols "
          "(limit %.0f dB), left out with a column without observation: %s"
          % (scenario.name, worst, checked, limit_db, ", ".join(gaps) or "none"))
    return failures, gaps


def check_spread(scenario, info):
    """Frequency correlation of the last data symbol against the reference."""
    ref = scenario.segments[-1]
    if ref.spread is None or "STAT" not in info:
        return ["no delay-spread figure to check"]
    stat = int(info["STAT"], 16)

    def signed(value, width):
        return value - (1 << width) if value >> (width - 1) else value

    power = stat >> 44
    corr = signed((stat >> 22) & 0x3FFFFF, 22) + 1j * signed(stat & 0x3FFFFF, 22)
    if power == 0:
        return ["delay-spread power is zero"]
    rho_rtl = abs(corr) / power
    rho_ref = abs(ref.spread[1]) / ref.spread[0]
    cfg = scenario.cfg
    size = 1 << cfg["log2n"]

    separation = ref.spread_separation

    def spread(rho):
        return np.sqrt(max(2 * (1 - rho), 0.0)) * size / (2 * np.pi * separation)

    channel = scenario.channel
    weight = np.abs(channel.gains) ** 2
    mean = np.sum(weight * channel.delays) / np.sum(weight)
    true_rms = np.sqrt(np.sum(weight * (channel.delays - mean) ** 2) / np.sum(weight))
    print("FIGURE chest %s delay spread %.2f samples (reference %.2f, channel rms %.2f), "
          "correlation %.5f (reference %.5f)" % (scenario.name, spread(rho_rtl), spread(rho_ref),
                                                 true_rms, rho_rtl, rho_ref))
    if abs(rho_rtl - rho_ref) > 2e-3:
        return ["correlation %.5f, reference %.5f" % (rho_rtl, rho_ref)]
    return []


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
def build(name, seed, probes=True):
    if name == "probe":
        # T2 acquisition frames (bank 0, CFG_LDATA zero): the first window of
        # each is sent first as a probe with the samples of P2 0, then P2 0
        # itself, P2 1 and four data-type windows. The first frame's P2 0
        # carries JT_DISC, the second frame's probe is dropped. A locked frame
        # from bank 1 follows, which is not probed.
        acq = cm.make_cfg(dx=3, dy=4, p2dx=3, np2=2, ldata=0, fc=0, wbank=1, cp=False)
        full = cm.make_cfg(dx=3, dy=4, p2dx=3, np2=2, ldata=8, fc=1, wbank=3,
                           miso=int(FORCE_MISO))
        sc = Scenario(name, acq, seed, cfg1=full)
        sc.with_probes = probes
        sc.setup()
        for mode in ("unload", "drop", "unload"):
            sc.symbol(cm.STYPE_P2, 0, disc=sc.frame == 0, probe=mode)
            sc.symbol(cm.STYPE_P2, 1)
            for sym in range(2, 6):
                sc.symbol(cm.STYPE_DATA, sym)
            sc.frame += 1
        sc.bank = 1
        sc.frame_symbols(gap=40, cfg=full)
        sc.drain()
        return sc, []
    if name == "probe_busy":
        # a probe that starts while a CIR job is pending, which every CIR job
        # is for 100,000 cycles, in the middle of a frame: it gives no CIR job
        # and changes nothing
        cfg = cm.make_cfg(dx=6, dy=4, p2dx=3, fc=0, ldata=10)
        sc = Scenario(name, cfg, seed)
        sc.with_probes = probes
        sc.setup()
        sc.symbol(cm.STYPE_P2, 0)
        for sym in range(1, 5):
            sc.symbol(cm.STYPE_DATA, sym)
        sc.emit(OP_WAIT, 300)
        sc.probe_window(0)
        for sym in range(5, 11):
            sc.symbol(cm.STYPE_DATA, sym)
        sc.frame += 1
        sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name.startswith("image"):
        # data cells with an image of 0.03 - 0.02j
        cfg = cm.make_cfg(dx=6, dy=4, p2dx=6, fc=1, ldata=10)
        cfg["image"] = 0.03 - 0.02j
        sc = Scenario(name, cfg, seed)
        sc.setup()
        sc.image_symbols = []
        for _ in range(3):
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name.startswith("pattern_"):
        _, dx, dy, fc = name.split("_")
        dx, dy, fc = int(dx[2:]), int(dy[2:]), int(fc == "fc")
        cfg = cm.make_cfg(dx=dx, dy=dy, p2dx=3 if dx % 3 == 0 else dx, fc=fc, ldata=10)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        for _ in range(3):
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name.startswith("miso_dx"):
        # two transmitters with their own channels; P2 pilots 3 apart
        parts = name.split("_")
        dx, dy = int(parts[1][2:]), int(parts[2][2:])
        causal = int("causal" in parts)
        cfg = cm.make_cfg(dx=dx, dy=dy, p2dx=3, fc=int("fc" in parts), ldata=10,
                          causal=causal, miso=1, wbank=1)
        if "centre" in parts:
            cfg["wadv"] = 32
            cfg["channel"] = {"paths": ((32, 1.0), (38, 0.3)), "drift": 0.0}
            cfg["channel2"] = {"paths": ((35, 0.7), (41, 0.3)), "drift": 0.0}
        sc = Scenario(name, cfg, seed)
        sc.setup()
        for _ in range(3):
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "miso_switch":
        # SISO in bank 0 and MISO in bank 1, switched at frame starts
        siso = cm.make_cfg(dx=3, dy=4, p2dx=3, fc=1, ldata=10, wbank=3)
        miso = cm.make_cfg(dx=3, dy=4, p2dx=3, fc=1, ldata=10, wbank=1, miso=1)
        sc = Scenario(name, siso, seed, cfg1=miso)
        sc.setup()
        for bank in (0, 1, 1, 0, 1):
            sc.bank = bank
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "switch_dy1":
        # an acquisition-like configuration (Dy 1, no closing symbol) in bank 0
        # for two frames, then Dy 4 with a closing symbol from bank 1
        acq = cm.make_cfg(dx=3, dy=1, p2dx=3, fc=0, ldata=16, wbank=3)
        full = cm.make_cfg(dx=3, dy=4, p2dx=3, fc=1, ldata=16, wbank=0)
        for cfg in (acq, full):
            cfg["wadv"] = 32
            cfg["channel"] = {"paths": ((32, 1.0),), "drift": 0.0}
        sc = Scenario(name, acq, seed, cfg1=full)
        sc.setup()
        for bank in (0, 0, 1, 1):
            sc.bank = bank
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "miso_switch_dy1":
        # the MISO acquisition configuration (Dy 1, P2 pilots three carriers
        # apart) for two frames, then the MISO data configuration from bank 1
        acq = cm.make_cfg(dx=3, dy=1, p2dx=3, fc=0, ldata=16, wbank=0, miso=1)
        full = cm.make_cfg(dx=3, dy=4, p2dx=3, fc=1, ldata=16, wbank=0, miso=1)
        for cfg in (acq, full):
            cfg["wadv"] = 32
            cfg["channel"] = {"paths": ((32, 1.0),), "drift": 0.0}
            cfg["channel2"] = {"paths": ((32, 0.7),), "drift": 0.0}
        sc = Scenario(name, acq, seed, cfg1=full)
        sc.setup()
        for bank in (0, 0, 1, 1):
            sc.bank = bank
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "epoch_p2":
        # Frame 1 loses data symbols 3 to 5 unannounced and frame 2 loses
        # them through drops, so the closing symbol starts a new epoch while
        # data symbol 2 still waits for its later observation.
        cfg = cm.make_cfg(dx=3, dy=2, p2dx=3, np2=2, ldata=5, fc=1)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        sc.frame_symbols(gap=40)
        sc.frame_symbols(gap=40, skip=(3, 4, 5), silent=True)
        sc.frame_symbols(gap=40, skip=(3, 4, 5))
        sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name in ("dvbt_partial", "causal_dvbt_partial"):
        # A frame cut after its symbol 0, then a partial frame at positions
        # 5 to 7, which observes no phase-0 column
        cfg = cm.make_cfg(dx=3, dy=4, np2=0, ldata=8, fc=0, causal=int(name.startswith("causal")))
        sc = Scenario(name, cfg, seed)
        sc.setup(run=False)
        for addr in range(cfg["ktot"] // 8 + 1):
            sc.emit(OP_TABLE, cm.P["TBL_CFLAG"], addr, 1, "%08x" % 0)
        sc.emit(OP_RUN, 1)
        sc.dvbt_frame(gap=40)
        sc.symbol(cm.STYPE_TDATA, 0, 40)
        sc.frame += 1
        for sym in range(5, 8):
            sc.symbol(cm.STYPE_TDATA, sym, 40)
        sc.frame += 1
        for _ in range(2):
            sc.dvbt_frame(gap=40)
        sc.drain()
        return sc, []
    if name == "dvbt_realign":
        # A realignment cuts a frame after its symbol 6 while symbols 4 to 6
        # still wait, and a partial frame starts at position 12, which shares
        # the bank and phase of symbol 4. No job is dropped.
        cfg = cm.make_cfg(dx=3, dy=4, np2=0, ldata=16, fc=0, causal=0)
        sc = Scenario(name, cfg, seed)
        sc.setup(run=False)
        for addr in range(cfg["ktot"] // 8 + 1):
            sc.emit(OP_TABLE, cm.P["TBL_CFLAG"], addr, 1, "%08x" % 0)
        sc.emit(OP_RUN, 1)
        sc.dvbt_frame(gap=40)
        for sym in range(7):
            sc.symbol(cm.STYPE_TDATA, sym, 40)
        sc.frame += 1
        for sym in range(12, 16):
            sc.symbol(cm.STYPE_TDATA, sym, 40, disc=(sym == 12))
        sc.frame += 1
        for _ in range(2):
            sc.dvbt_frame(gap=40)
        sc.drain()
        return sc, []
    if name in ("causal_dvbt_dy4", "causal_dvbt_restart"):
        cfg = cm.make_cfg(dx=3, dy=4, np2=0, ldata=20, fc=0, causal=1, alpha=2)
        sc = Scenario(name, cfg, seed)
        sc.setup(run=False)
        # the carrier flags mark no TPS carrier
        for addr in range(cfg["ktot"] // 8 + 1):
            sc.emit(OP_TABLE, cm.P["TBL_CFLAG"], addr, 1, "%08x" % 0)
        sc.emit(OP_RUN, 1)
        if name == "causal_dvbt_dy4":
            for _ in range(3):
                sc.dvbt_frame(gap=40)
        else:
            # a restart two symbols before the frame end: the next frame
            # holds only the columns observed after it
            sc.dvbt_frame(gap=40)
            for sym in range(cfg["ldata"]):
                if sym == cfg["ldata"] - 2:
                    sc.restart()
                sc.symbol(cm.STYPE_TDATA, sym, 40)
            sc.frame += 1
            sc.dvbt_frame(gap=40)
        sc.drain()
        return sc, []
    if name.startswith("causal_"):
        _, dx, dy = name.split("_")
        cfg = cm.make_cfg(dx=int(dx[2:]), dy=int(dy[2:]), ldata=20, fc=1, causal=1, alpha=2)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        for _ in range(2):
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "wiener":
        cfg = cm.make_cfg(dx=6, dy=4, ldata=8, fc=0, wbank=5)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        # while running, before the first symbol, as in the acquisition
        # window: the register block has already refused what is forbidden, so
        # every write is performed, a bank in use and the sign table included,
        # and each Wiener write raises the strobe to the equalizer once
        used = 5 * 256 + 3 * 8 + 2
        free = 1 * 256 + 9 * 8 + 7
        pn = cm.bol_tables.pn_words()
        sc.emit(OP_TABLE, cm.TBL_WIENER, used, 1, "%08x" % 0x1234)
        sc.emit(OP_TABLE, cm.TBL_WIENER, used, 0, "%08x" % 0x1234)
        sc.emit(OP_TABLE, cm.TBL_WIENER, used, 1, "%08x" % sc.wiener_words[used])
        sc.emit(OP_TABLE, cm.TBL_WIENER, used, 0, "%08x" % sign16(sc.wiener_words[used]))
        sc.emit(OP_TABLE, cm.TBL_WIENER, free, 1, "%08x" % 0x8765)
        sc.emit(OP_TABLE, cm.TBL_WIENER, free, 0, "%08x" % sign16(0x8765))
        sc.emit(OP_TABLE, cm.TBL_PN, 9, 1, "%08x" % (pn[9] ^ 0xFFFF))
        sc.emit(OP_TABLE, cm.TBL_PN, 9, 0, "%08x" % (pn[9] ^ 0xFFFF))
        sc.emit(OP_TABLE, cm.TBL_PN, 9, 1, "%08x" % pn[9])
        sc.emit(OP_TABLE, cm.TBL_PN, 9, 0, "%08x" % pn[9])
        sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "line_acq":
        # Acquisition frames of P2 symbols alone from a bank with no data
        # symbols, then the frame configuration from bank 1. The frame in
        # which windows start carries another line, as a centre carrier
        # windowed before the CP check would, and the next frame must drop
        # what was measured in it. The line must be removed from the third
        # acquisition frame on.
        acq = cm.make_cfg(dx=3, dy=4, p2dx=6, np2=4, ldata=0, fc=0, wbank=1)
        full = cm.make_cfg(dx=3, dy=4, p2dx=6, np2=4, ldata=12, fc=1, wbank=1)
        for cfg in (acq, full):
            cfg["wadv"] = 32
            cfg["channel"] = {"paths": ((32, 1.0), (38, 0.3)), "drift": 0.0}
            cfg["line"] = 0.3 * np.exp(1.0j)
            cfg["ccsh"] = 3
        sc = Scenario(name, acq, seed, cfg1=full)
        sc.setup()
        sc.line = -0.5 * np.exp(0.3j)
        for sym in range(acq["np2"]):
            sc.symbol(cm.STYPE_P2, sym, disc=sym == 0)
        sc.frame += 1
        sc.line = acq["line"]
        sc.settle_keys.update({(sc.gen, 0), (sc.gen, 1)})
        sc.settle_frames = (0, 1)
        for bank in (0, 0, 1, 1):
            sc.bank = bank
            sc.frame_symbols(gap=40, cfg=(acq, full)[bank])
        sc.drain()
        return sc, []
    if name == "line_restart":
        # a restart right after the P2 symbols, which wait in the data delay,
        # and the line back at another phase: the average must start again
        # from the first P2 of the new generation, not from the released ones
        cfg = cm.make_cfg(dx=3, dy=4, p2dx=6, ldata=12, fc=1, wbank=1)
        cfg["wadv"] = 32
        cfg["channel"] = {"paths": ((32, 1.0), (38, 0.3)), "drift": 0.0}
        cfg["line"] = 0.3 * np.exp(1.0j)
        cfg["ccsh"] = 3
        sc = Scenario(name, cfg, seed)
        sc.setup()
        for _ in range(2):
            sc.frame_symbols(gap=40)
        for sym in range(cfg["np2"]):
            sc.symbol(cm.STYPE_P2, sym, gap=0)
        sc.restart()
        sc.line = -0.3 * np.exp(0.4j)
        sc.frame += 1
        sc.settle_keys.add((sc.gen, sc.frame))
        sc.settle_frames = (sc.frame,)
        for _ in range(3):
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name.startswith("line_"):
        # a line of -10.5 dB at the centre carrier of every symbol, removed by
        # the pilot-aided correction, on the channel of centre_dx3
        miso = int("miso" in name)
        cfg = cm.make_cfg(dx=3, dy=4, p2dx=3 if miso else 6, ldata=12, fc=1, wbank=1,
                          miso=miso)
        cfg["wadv"] = 32
        cfg["channel"] = {"paths": ((32, 1.0), (38, 0.3)), "drift": 0.0}
        if miso:
            cfg["channel2"] = {"paths": ((35, 0.7), (41, 0.3)), "drift": 0.0}
        cfg["line"] = 0.3 * np.exp(1.0j)
        cfg["ccsh"] = 3
        sc = Scenario(name, cfg, seed)
        sc.setup()
        for _ in range(3):
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name in ("centre", "centre_dx3"):
        # 1K pattern with the first path at the window advance, as the window
        # placement leaves it, and P2 pilots at the same or another spacing
        dx, dy = (6, 2) if name == "centre" else (3, 4)
        cfg = cm.make_cfg(dx=dx, dy=dy, p2dx=6, ldata=12, fc=int(dx == 3), wbank=1)
        cfg["wadv"] = 32
        cfg["channel"] = {"paths": ((32, 1.0), (38, 0.3)), "drift": 0.0}
        sc = Scenario(name, cfg, seed)
        sc.setup()
        for _ in range(2):
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "full_rate":
        cfg = cm.make_cfg(dx=3, dy=4, ldata=16, fc=1)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        # One symbol every 20 K_total cycles, five equalization passes. The
        # sample rate gives about 40 K_total cycles at the shortest guard.
        for _ in range(2):
            sc.frame_symbols(gap=20 * cfg["ktot"] - len(range(-2, cfg["ktot"] + 2)))
        sc.drain()
        return sc, []
    if name == "cir_late":
        # every CIR job is accepted only after 100,000 cycles, the length of
        # a 32K transform of another channel, while Dy 4 symbols keep coming
        cfg = cm.make_cfg(dx=6, dy=4, p2dx=3, fc=0, ldata=10)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        for _ in range(2):
            sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "stall_dy2":
        cfg = cm.make_cfg(dx=6, dy=2, ldata=12, fc=0)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        sc.emit(OP_STALL, 60000)
        for _ in range(2):
            sc.frame_symbols(gap=20)
        sc.drain()
        return sc, []
    if name == "drop":
        cfg = cm.make_cfg(dx=3, dy=4, ldata=14, fc=1)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        sc.frame_symbols(gap=40, skip=(7,))
        sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "restart":
        cfg = cm.make_cfg(dx=6, dy=4, ldata=12, fc=1)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        for sym in range(cfg["np2"]):
            sc.symbol(cm.STYPE_P2, sym)
        for sym in range(1, 6):
            sc.symbol(cm.STYPE_DATA, sym)
        sc.restart()
        for sym in range(6, 10):
            sc.symbol(cm.STYPE_DATA, sym)
        sc.symbol(cm.STYPE_DATA, 10, cut=300)
        sc.symbol(cm.STYPE_DATA, 11)
        sc.frame += 1
        sc.frame_symbols(gap=40)
        sc.drain()
        return sc, []
    if name == "backpressure":
        cfg = cm.make_cfg(dx=12, dy=4, ldata=10, fc=1)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        sc.emit(OP_READY, 40)
        for _ in range(2):
            sc.frame_symbols(gap=10)
        sc.drain()
        return sc, []
    if name == "reset":
        cfg = cm.make_cfg(dx=3, dy=2, ldata=10, fc=0)
        sc = Scenario(name, cfg, seed)
        sc.setup()
        for sym in range(cfg["np2"]):
            sc.symbol(cm.STYPE_P2, sym)
        for sym in range(1, 5):
            sc.symbol(cm.STYPE_DATA, sym)
        sc.emit(OP_WAIT, 2500)
        sc.reset()
        sc.frame += 1
        sc.frame_symbols(gap=40)
        sc.drain()
        return sc, [0]
    raise SystemExit("unknown test %s" % name)


def simulate(scenario, name, seed, verilator=False, random_init=0, extra=(), plus=()):
    """Writes the stimulus, runs tb_chest and returns the output file, or None
    when the simulator fails."""
    build_dir = os.path.join(ROOT, "build", "chest", name + ("_vl" if verilator else ""))
    os.makedirs(build_dir, exist_ok=True)
    stim = os.path.join(build_dir, "stim.txt")
    out = os.path.join(build_dir, "out.txt")
    scenario.write(stim)
    command = [os.path.join(ROOT, "tools", "sim"), "--top", "tb_chest", "--build", build_dir,
               "-f", "rtl/common/common.f", "-f", "rtl/macros/macros.f", "rtl/cell/bol_cell_class.v",
               "-f", "rtl/chest/chest.f",
               "dv/checkers/chest_chk.sv", "dv/unit/chest/tb_chest.sv", *extra,
               "+stim=" + stim, "+out=" + out, "+watchdog=3000000", *plus]
    if verilator:
        command.insert(1, "--verilator")
    elif random_init:
        command[1:1] = ["--random-init", str(random_init)]
    env = dict(os.environ, SEED=str(seed), RANDOM_INIT_MODULE="bol_chest")
    result = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True)
    sys.stdout.write(result.stdout[-3000:])
    sys.stderr.write(result.stderr[-3000:])
    if result.returncode != 0:
        print("TEST FAILED: simulator exit %d" % result.returncode)
        return None, result
    return out, result


def main():
    parser = argparse.ArgumentParser(description="bol_chest unit test")
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--random-init", type=int, default=0,
                        help="random start state of the unit (simulator default only)")
    parser.add_argument("--miso", action="store_true",
                        help="the same scenario sent from two transmitters")
    args = parser.parse_args()
    global FORCE_MISO
    FORCE_MISO = args.miso

    scenario, prefix = build(args.test, args.seed)
    run_name = args.test + ("_miso" if args.miso else "")
    plus = ("+cir_hold=100000",) if args.test in ("cir_late", "probe_busy") else ()
    # derotator phase and frequency word seen by the image measurement
    # and CTL_NOMT; -3000 is inside the 1K gate at 8 MHz and outside it at 1.7 MHz
    img_phase, img_freq, img_nomt = {
        "image": (0x2345, -3000, NOMT_8MHZ),
        "image_gate": (0xC123, 9000, NOMT_8MHZ),
        "image_gate_1m7": (0x2345, -3000, NOMT_1M7)}.get(args.test, (0, 0, 0))
    if args.test.startswith("image"):
        plus = ("+img_phase=%d" % img_phase, "+img_freq=%d" % img_freq,
                "+img_nomt=%x" % img_nomt)
    out, _ = simulate(scenario, run_name, args.seed, args.verilator, args.random_init, plus=plus)
    if out is None:
        return 1
    segments, cirs, info = parse_output(out)
    line = args.test.startswith("line_")
    # the first frame is left to the average, which needs the first P2
    settle_frames = 1
    failures, figures = check(scenario, segments, prefix,
                              settle=settle_frames * (1 + scenario.cfg["ldata"]) if line else 0,
                              line_tol=LINE_TOL_LSB if line else 0)
    if line:
        print("FIGURE chest %s centre cell worst %d LSB after %d frames (limit %d)" % (
            args.test, figures["line_worst"], settle_frames, LINE_TOL_LSB))
    failures += check_cir(scenario, cirs, prefix,
                          skip_frames=tuple(range(settle_frames))
                          + getattr(scenario, "settle_frames", ()) if line else ())
    print("FIGURE chest %s estimate against reference %.1f dB, worst %.1f LSB (limit %d)" % (
        args.test, figures["rtl_vs_ref_db"], figures["max_err"], H_TOL_LSB))
    if scenario.cfg.get("miso") or scenario.cfg1.get("miso"):
        print("FIGURE chest %s second estimate worst %.1f LSB (limit %d)" % (
            args.test, figures["max_err_h2"], H_TOL_LSB))
    print("FIGURE chest %s reference estimate against true channel %.1f dB" % (
        args.test, figures["ref_vs_true_db"]))
    print("FIGURE chest %s estimate against true channel %.1f dB" % (
        args.test, figures["rtl_vs_true_db"]))
    print("chest %s: %d symbols checked, %s cycles, room high %s cycles, stat %s" % (
        args.test, figures["symbols"], info.get("CYCLES"), info.get("ROOM"), info.get("STAT")))
    failures += check_spread(scenario, info)
    if args.test.startswith("probe"):
        failures += check_probe_cir(scenario, cirs)
        plain = build(args.test, args.seed, probes=False)[0]
        plain_out, _ = simulate(plain, run_name + "_plain", args.seed, args.verilator,
                                args.random_init, plus=plus)
        if plain_out is None:
            failures.append("the run without probes failed")
        else:
            plain_segments, plain_cirs, _ = parse_output(plain_out)
            failures += compare_runs((segments, cirs), (plain_segments, plain_cirs))
    if args.test == "causal_dvbt_dy4":
        start_failures, start_worst, start_limit = check_frame_start(scenario, segments)
        failures += start_failures
        print("FIGURE chest %s first Dy - 1 symbols of a frame against true channel, worst "
              "%.1f dB (limit %.1f dB, the worst later symbol)" % (args.test, start_worst,
                                                                   start_limit))
    if args.test.startswith("image"):
        failures += check_image(scenario, out, img_phase, img_freq, img_nomt)
    if args.test in ("epoch_p2", "dvbt_partial", "causal_dvbt_partial", "dvbt_realign"):
        epoch_failures, gaps = check_epochs(scenario, segments, EPOCH_LIMIT_DB)
        failures += epoch_failures
        want = {"epoch_p2": 0, "dvbt_partial": 4, "causal_dvbt_partial": 6,
                "dvbt_realign": 0}[args.test]
        if len(gaps) != want:
            failures.append("%d symbols with a column without observation, expected %d"
                            % (len(gaps), want))
    stalled = int(info.get("STALLED", "-1"))
    print("FIGURE chest %s jobs held by dat_room %d, %s cycles" % (args.test, stalled,
                                                                   info.get("STALLCYCLES")))
    if args.test == "full_rate" and stalled != 0:
        failures.append("full-rate run held %d jobs" % stalled)
    if args.test == "stall_dy2" and stalled <= 0:
        failures.append("the stalled output never held a job")
    if args.test == "cir_late" and stalled <= 0:
        failures.append("no data job waited for a held CIR job")
    # a clean single-echo channel at the window advance must come out of the
    # bank without the error of an off-centre delay profile
    limit = -35.0 if scenario.cfg.get("miso") else -40.0
    if (args.test.startswith("centre") or line) and figures["rtl_vs_true_db"] > limit:
        failures.append("estimate against true channel %.1f dB, limit %.0f dB"
                        % (figures["rtl_vs_true_db"], limit))
    # the split must recover both transmitters' channels, not only their sum
    if (args.test.startswith("miso_") and not scenario.cfg["causal"]
            and figures["rtl_vs_true_db"] > -35.0):
        failures.append("MISO estimates against true channels %.1f dB, limit -35 dB"
                        % figures["rtl_vs_true_db"])
    for failure in failures[:20]:
        print("ERROR", failure)
    if failures or figures["symbols"] == 0:
        print("TEST FAILED: %d errors" % len(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
