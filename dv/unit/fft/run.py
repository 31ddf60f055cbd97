#!/usr/bin/env python3
# ============================================================================
# run.py : bol_fft unit tests against numpy.fft
# ============================================================================
"""Builds stimulus, runs tb_fft and checks its log.

Expected transforms come from numpy.fft on the same integer input the
testbench feeds (ring samples, impulse response source samples), never
from the design.
"""
import argparse
import math
import os
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
BUILD = os.path.join(os.environ.get("BUILD_ROOT", os.path.join(ROOT, "build")), "fft")

KIND_P1, KIND_DATA, KIND_CIR = 0, 1, 2
KIND_NAME = {KIND_P1: "P1", KIND_DATA: "data", KIND_CIR: "CIR"}
SQNR_TARGET = 55.0
CPS = 100.0 / 3.0                       # core cycles a sample at 12 MS/s
PASS_DRAIN = 32                         # drain the architecture's table assumes
K_TOTAL = {10: 853, 11: 1705, 12: 3409, 13: 6817, 14: 13633, 15: 27841}
P1_SAMPLES = 2048
WIDX0 = 100000


def size_name(log2n):
    n = 1 << log2n
    return f"{n // 1024}K" if n >= 1024 else str(n)


# ----------------------------------------------------------------------------
# sample sources shared with the testbench
# ----------------------------------------------------------------------------
def mix(key):
    key = np.asarray(key, dtype=np.uint64) & 0xFFFFFFFF
    v = (key * 0x9E3779B1) & 0xFFFFFFFF
    v ^= v >> 15
    v = (v * 0x85EBCA6B) & 0xFFFFFFFF
    v ^= v >> 13
    return v


def sext(v, bits):
    v = np.asarray(v, dtype=np.int64)
    return np.where(v & (1 << (bits - 1)), v - (1 << bits), v)


def ring_hash(ch, sidx):
    v = mix((np.asarray(sidx, dtype=np.uint64) & 0xFFFFFFFF) ^ (ch << 28))
    return sext(v & 0xFFF, 12) + 1j * sext((v >> 12) & 0xFFF, 12)


def cl_hash(ch, n):
    v = mix(np.uint64(0x5A5A5A5A) ^ np.uint64(ch << 24) ^ np.asarray(n, dtype=np.uint64))
    return sext(v & 0xFFFF, 16) + 1j * sext((v >> 16) & 0xFFFF, 16)


def expected(kind, x, log2n, frac=0):
    n = 1 << log2n
    if kind == KIND_CIR:
        return np.fft.ifft(x) * n
    if kind == KIND_P1:
        f = frac - 65536 if frac >= 32768 else frac
        x = x * np.exp(-2j * np.pi * (f / 32768.0) * np.arange(n) / 1024.0)
    return np.fft.fft(x)


def sqnr_db(ref, got):
    err = np.sum(np.abs(ref - got) ** 2)
    sig = np.sum(np.abs(ref) ** 2)
    return 99.0 if err == 0 else 10.0 * math.log10(sig / err)


# ----------------------------------------------------------------------------
# simulation
# ----------------------------------------------------------------------------
class Job:
    def __init__(self, cycle, ch, kind, log2n, wstart=0, budget=10**6, bin0=0, nout=None,
                 k0=0, frac=0, sym=0, label=""):
        self.cycle, self.ch, self.kind, self.log2n = cycle, ch, kind, log2n
        self.wstart, self.budget, self.bin0 = wstart, budget, bin0
        self.nout = (1 << log2n) if nout is None else nout
        self.k0, self.frac, self.sym, self.label = k0, frac, sym, label

    def line(self):
        return (f"{self.cycle} {self.ch} {self.kind} {self.log2n} {self.wstart} {self.budget} "
                f"{self.bin0} {self.nout} {self.k0} {self.frac} {self.sym}")


def run_sim(name, jobs, nch, max_log2, plus=(), verilator=False, random_init=None,
            max_cycles=8_000_000, ring_prefix=None, cl_prefix=None):
    build = os.path.join(BUILD, name)
    os.makedirs(build, exist_ok=True)
    job_path = os.path.join(build, "jobs.txt")
    log_path = os.path.join(build, "fft.log")
    with open(job_path, "w") as handle:
        for job in sorted(jobs, key=lambda j: j.cycle):
            handle.write(job.line() + "\n")
    cmd = [os.path.join(ROOT, "tools/sim"), "--top", "tb_fft", "--build", build,
           f"-GNCH={nch}", f"-GMAX_FFT_LOG2={max_log2}",
           "-f", "rtl/common/common.f", "-f", "rtl/macros/macros.f", "-f", "rtl/fft/fft.f",
           "-Irtl/include", "dv/checkers/fft_chk.sv", "dv/unit/fft/tb_fft.sv",
           f"+jobs={job_path}", f"+log={log_path}", f"+max_cycles={max_cycles}"]
    if verilator:
        cmd.insert(1, "--verilator")
    if random_init is not None:
        cmd[1:1] = ["--random-init", str(random_init)]
    if ring_prefix:
        cmd.append(f"+ring={ring_prefix}")
    if cl_prefix:
        cmd.append(f"+cl={cl_prefix}")
    cmd += list(plus)
    env = dict(os.environ, RANDOM_INIT_MODULE="bol_fft")
    start = time.time()
    proc = subprocess.run(cmd, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    seconds = time.time() - start
    out = proc.stdout
    with open(os.path.join(build, "sim.out"), "w") as handle:
        handle.write(out)
    problems = []
    if proc.returncode != 0:
        problems.append(f"simulator exit status {proc.returncode}")
    for line in out.splitlines():
        if "ERROR" in line or "Error" in line or "error:" in line or "watchdog" in line:
            problems.append(line.strip())
    if not os.path.exists(log_path):
        problems.append("no log written")
        return None, problems, seconds
    try:
        return parse_log(log_path), problems, seconds
    except ValueError as error:
        # an output word that is X or Z in the log fails the run
        problems.append(f"log holds a value that is not a number: {error}")
        return None, problems, seconds


def parse_log(path):
    log = {"A": [], "G": [], "O": {}, "D": [], "L": [], "F": [], "R": [], "E": None,
           "order": []}
    for line in open(path):
        f = line.split()
        if not f:
            continue
        tag = f[0]
        v = [int(x) for x in f[1:]]
        if tag == "O":
            key = (v[0], v[1], v[2])
            beats = log["O"].setdefault(key, [])
            beats.append(v[3:])
            if v[8]:
                log["order"].append((key, v[9]))
        elif tag == "E":
            log["E"] = v
        else:
            log[tag].append(v)
    return log


# ----------------------------------------------------------------------------
# checks
# ----------------------------------------------------------------------------
def job_input(job, log_launch, rings=None, cls=None):
    """Integer input of a job as the testbench fed it."""
    n = 1 << job.log2n
    key = (job.ch, job.kind, job.sym)
    if job.kind == KIND_CIR:
        start = log_launch[key][1]
        idx = np.arange(start, start + n)
        if cls is not None:
            return cls[job.ch][idx % len(cls[job.ch])]
        return cl_hash(job.ch, idx)
    sidx = (job.wstart + np.arange(n)) & 0xFFFFFFFF
    if rings is not None:
        ring = rings[job.ch]
        return ring[sidx % len(ring)]
    return ring_hash(job.ch, sidx)


def check_job(job, beats, log_launch, rings=None, cls=None):
    """Framing and values of one job's unload; returns (errors, sqnr, cycles)."""
    errs = []
    n = 1 << job.log2n
    if len(beats) != job.nout:
        return [f"{job.label}: {len(beats)} beats, expected {job.nout}"], None, None
    ks = [b[0] for b in beats]
    want_k = [((job.k0 + i + 32768) % 65536) - 32768 for i in range(job.nout)]
    if ks != want_k:
        errs.append(f"{job.label}: bin labels out of order")
    if beats[0][4] != 1 or any(b[4] for b in beats[1:]):
        errs.append(f"{job.label}: fo_first misplaced")
    if beats[-1][5] != 1 or any(b[5] for b in beats[:-1]):
        errs.append(f"{job.label}: fo_last misplaced")
    exps = {b[3] for b in beats}
    if len(exps) != 1:
        errs.append(f"{job.label}: fo_exp changes within the job")
    x = job_input(job, log_launch, rings, cls)
    ref = expected(job.kind, x, job.log2n, job.frac)
    bins = (job.bin0 + np.arange(job.nout)) % n
    got = np.array([(b[1] + 1j * b[2]) * 2.0 ** b[3] for b in beats])
    sq = sqnr_db(ref[bins], got)
    if sq < SQNR_TARGET:
        errs.append(f"{job.label}: SQNR {sq:.1f} dB below {SQNR_TARGET}")
    key = (job.ch, job.kind, job.sym)
    cycles = beats[-1][6] - log_launch[key][0] if key in log_launch else None
    return errs, sq, cycles


def launches(log):
    return {(g[0], g[1], g[2]): (g[3], g[4]) for g in log["G"]}


def check_run(jobs, log, rings=None, cls=None, lost_ok=lambda job: False, deadlines=True):
    """Every accepted job completes once, in order per channel and kind."""
    errs = []
    results = {}
    accepts = {(a[0], a[1], a[2]): a[3] for a in log["A"]}
    launch = launches(log)
    by_key = {(j.ch, j.kind, j.sym): j for j in jobs}
    dropped = {(d[0], d[1], d[2]) for d in log["D"]}
    for key, job in by_key.items():
        if key not in accepts:
            if not lost_ok(job):
                errs.append(f"{job.label}: never accepted")
            continue
        beats = log["O"].get(key, [])
        if key in dropped:
            continue
        if lost_ok(job):
            if beats and not any(b[5] for b in beats):
                continue
            if not beats:
                continue
        e, sq, cyc = check_job(job, beats, launch, rings, cls)
        errs += e
        results[key] = (sq, cyc)
        if deadlines and beats:
            late = beats[-1][6] - (accepts[key] + job.budget)
            if late > 0:
                errs.append(f"{job.label}: finished {late} cycles after its deadline")
    # order within each channel and kind
    last = {}
    for key, _ in log["order"]:
        stream = key[:2]
        if stream in last and accepts.get(key, 0) < accepts.get(last[stream], 0):
            errs.append(f"jobs of channel {key[0]} kind {key[1]} completed out of order")
        last[stream] = key
    done = [k for k, _ in log["order"]]
    if len(done) != len(set(done)):
        errs.append("a job completed twice")
    return errs, results


# ----------------------------------------------------------------------------
# stimulus
# ----------------------------------------------------------------------------
def write_ring(path, samples):
    with open(path, "w") as handle:
        for s in samples:
            i, q = int(s.real) & 0xFFF, int(s.imag) & 0xFFF
            handle.write(f"{(q << 12) | i:06x}\n")


def write_cl(path, samples):
    with open(path, "w") as handle:
        for s in samples:
            i, q = int(s.real) & 0xFFFF, int(s.imag) & 0xFFFF
            handle.write(f"{(q << 16) | i:08x}\n")


def ofdm_like(rng, n, rms, limit):
    spec = np.zeros(n, complex)
    used = int(n * 0.83)
    k = (np.arange(used) - used // 2) % n
    spec[k] = (rng.choice([-1, 1], used) + 1j * rng.choice([-1, 1], used)) / math.sqrt(2)
    x = np.fft.ifft(spec) * math.sqrt(n)
    x *= rms / np.sqrt(np.mean(np.abs(x) ** 2))
    x = np.clip(np.round(x.real), -limit, limit - 1) + 1j * np.clip(np.round(x.imag), -limit,
                                                                  limit - 1)
    return x


def pilots_like(rng, n, amp):
    x = np.zeros(n, complex)
    k = np.arange(0, n, 3)
    x[k] = np.round(amp * np.exp(2j * np.pi * rng.random(len(k))))
    return x


def uniform(rng, n, amp):
    return rng.integers(-amp, amp, n) + 1j * rng.integers(-amp, amp, n)


# ----------------------------------------------------------------------------
# tests
# ----------------------------------------------------------------------------
def test_sqnr(log2n, args):
    """Forward (ring) and inverse (impulse response source) transforms of one
    size with full-scale, low-level and OFDM-like input."""
    max_log2 = max(13, log2n) if log2n >= 13 else 13
    if log2n > 13:
        max_log2 = 15
    n = 1 << log2n
    ring_len = 2 << max_log2
    rng = np.random.default_rng(1000 + log2n)
    name = f"sqnr_{size_name(log2n)}" + ("_verilator" if args.verilator else "") + \
        ("_random_init" if args.random_init else "")
    build = os.path.join(BUILD, name)
    os.makedirs(build, exist_ok=True)
    fwd_inputs = [("full-scale", uniform(rng, n, 2048)), ("low-level", uniform(rng, n, 16)),
                  ("OFDM-like", ofdm_like(rng, n, 2048 / 4, 2048))]
    inv_inputs = [("full-scale", uniform(rng, n, 32768)), ("low-level", uniform(rng, n, 64)),
                  ("OFDM-like", pilots_like(rng, n, 12000))]
    wstart = ring_len - 100                  # window wraps around the ring end
    rings, cls = [], []
    for ch in range(4):
        ring = uniform(rng, ring_len, 2048)
        if ch < 3:
            pos = (wstart + np.arange(n)) % ring_len
            ring[pos] = fwd_inputs[ch][1]
        rings.append(ring)
        write_ring(os.path.join(build, f"ring_c{ch}.hex"), ring)
        cl = np.zeros(4 << max_log2, complex)
        if ch < 3:
            cl[:n] = inv_inputs[ch][1]
        cls.append(cl)
        write_cl(os.path.join(build, f"cl_c{ch}.hex"), cl)
    jobs = []
    for ch in range(3):
        jobs.append(Job(10, ch, KIND_DATA, log2n, wstart=wstart, budget=4 * n * 40, sym=1,
                        label=f"forward {fwd_inputs[ch][0]}"))
        jobs.append(Job(10, ch, KIND_CIR, log2n, budget=4 * n * 40, sym=2,
                        label=f"inverse {inv_inputs[ch][0]}"))
    if log2n == 10:
        jobs.append(Job(10, 3, KIND_P1, 10, wstart=wstart, budget=400000, frac=0x2B85, sym=3,
                        label="P1 rotated full-scale"))
    plus = ["+fft_all_ready", f"+widx0={wstart + n}"]
    log, problems, seconds = run_sim(name, jobs, 4, max_log2, plus, args.verilator,
                                     args.random_init, ring_prefix=os.path.join(build, "ring"),
                                     cl_prefix=os.path.join(build, "cl"))
    if log is None:
        return problems
    errs, results = check_run(jobs, log, rings, cls, deadlines=False)
    errs = problems + errs
    for direction, kind in (("forward", KIND_DATA), ("inverse", KIND_CIR)):
        # a job whose framing failed has no SQNR and is not counted
        vals = [(j.label, results[(j.ch, j.kind, j.sym)][0]) for j in jobs
                if j.kind == kind and (j.ch, j.kind, j.sym) in results
                and results[(j.ch, j.kind, j.sym)][0] is not None]
        if len(vals) != 3:
            errs.append(f"{direction}: {len(vals)} of 3 jobs checked")
            continue
        detail = ", ".join(f"{label.split()[1]} {v:.1f}" for label, v in vals)
        print(f"FIGURE fft sqnr {size_name(log2n)} {direction} {min(v for _, v in vals):.1f} dB "
              f"(target {SQNR_TARGET:.0f}; {detail}) [fft_{name.lower()}]")
    for job in jobs:
        key = (job.ch, job.kind, job.sym)
        if job.kind == KIND_P1 and key in results and results[key][0] is not None:
            print(f"FIGURE fft sqnr 1K P1 rotated {results[key][0]:.1f} dB "
                  f"(target {SQNR_TARGET:.0f}) [fft_{name.lower()}]")
    print(f"tb_fft run took {seconds:.1f} s")
    return errs


def table_cycles(log2n, nout, load):
    passes = (log2n + 1) // 2
    return load + passes * ((1 << log2n) // 4 + PASS_DRAIN) + nout


def test_cycles(args):
    """One job at a time, every size, unload counts from the architecture."""
    jobs = []
    t = 10
    sym = 0
    expect = []
    for log2n in range(10, 16):
        n = 1 << log2n
        nout = K_TOTAL[log2n]
        sym += 1
        jobs.append(Job(t, 0, KIND_DATA, log2n, wstart=WIDX0 - n - 200 + t * 3 // 100,
                        budget=2 * 10**6, bin0=(-(nout - 1) // 2) % n, nout=nout, sym=sym,
                        label=f"{size_name(log2n)} data"))
        expect.append((jobs[-1], f"{size_name(log2n)} data, forward", table_cycles(log2n, nout,
                                                                                  n // 4)))
        t += int(table_cycles(log2n, nout, n // 4) * 1.1) + 200
    for log2n in (9, 14):
        n = 1 << log2n
        sym += 1
        jobs.append(Job(t, 0, KIND_CIR, log2n, budget=2 * 10**6, sym=sym,
                        label=f"{size_name(log2n)} CIR"))
        expect.append((jobs[-1], f"{size_name(log2n)} CIR, inverse", table_cycles(log2n, n, n)))
        t += int(table_cycles(log2n, n, n) * 1.1) + 200
    sym += 1
    jobs.append(Job(t, 0, KIND_P1, 10, wstart=WIDX0 - 3000 + t * 3 // 100, budget=2 * 10**6,
                    frac=0x1234, sym=sym, label="1K P1"))
    expect.append((jobs[-1], "1K P1, forward", table_cycles(10, 1024, 1024)))
    log, problems, seconds = run_sim("cycles", jobs, 1, 15, ["+fft_all_ready"])
    if log is None:
        return problems
    errs, results = check_run(jobs, log)
    errs = problems + errs
    for job, text, target in expect:
        key = (job.ch, job.kind, job.sym)
        if key not in results or results[key][1] is None:
            errs.append(f"{text}: not measured")
            continue
        cyc = results[key][1]
        print(f"FIGURE fft cycles {text} {cyc} (architecture {target}) [fft_cycles]")
        if cyc > target * 1.03:
            errs.append(f"{text}: {cyc} cycles, over the architecture's {target} by more than 3 %")
    print(f"tb_fft run took {seconds:.1f} s")
    return errs


def channel_jobs(ch, log2n, symbols, offset, rng, t_end=None, with_cir=True, with_p1=True,
                 sym0=0):
    """Data, CIR and P1 requests of one channel at 12 MS/s, shortest guard."""
    n = 1 << log2n
    guard = n // 128
    sym_len = n + guard
    budget = int(sym_len * CPS)
    k = K_TOTAL[log2n]
    jobs = []
    base = WIDX0 + offset
    for m in range(symbols):
        ws = base + m * sym_len + guard
        close = int(math.ceil((ws + n - WIDX0) * CPS)) + 8
        if t_end is not None and close > t_end:
            break
        jobs.append(Job(close, ch, KIND_DATA, log2n, wstart=ws, budget=budget,
                        bin0=(-(k - 1) // 2) % n, nout=k, k0=-(k - 1) // 2 + 0,
                        sym=sym0 + m, label=f"ch{ch} {size_name(log2n)} data {m}"))
        if with_cir:
            jobs.append(Job(close + 2000, ch, KIND_CIR, log2n - 1, budget=budget, sym=sym0 + m,
                            label=f"ch{ch} {size_name(log2n - 1)} CIR {m}"))
    if with_p1:
        ws = base - P1_SAMPLES
        close = int(math.ceil((ws + 1024 - WIDX0) * CPS)) + 8
        jobs.append(Job(close, ch, KIND_P1, 10, wstart=ws, budget=int(P1_SAMPLES * CPS),
                        frac=int(rng.integers(0, 65536)), sym=sym0,
                        label=f"ch{ch} P1"))
    return jobs


def run_sched(name, jobs, nch, plus=(), lost_ok=lambda job: False, deadlines=True,
              max_cycles=8_000_000):
    log, problems, seconds = run_sim(name, jobs, nch, 15, plus, max_cycles=max_cycles)
    if log is None:
        return problems, None
    errs, results = check_run(jobs, log, lost_ok=lost_ok, deadlines=deadlines)
    errs = problems + errs
    if log["E"] is None:
        errs.append("run did not reach its end")
    else:
        late = log["E"][4]
        if deadlines and late:
            errs.append(f"{late} deadline events")
    checked = len(results)
    worst = min((v[0] for v in results.values() if v[0] is not None), default=0)
    print(f"FIGURE fft {name} {checked} jobs checked, worst SQNR {worst:.1f} dB, "
          f"{len(log['L'])} deadline misses, end cycle {log['E'][0] if log['E'] else '-'} "
          f"[fft_{name.lower()}]")
    print(f"tb_fft run took {seconds:.1f} s")
    return errs, log


def slack_figure(name, jobs, log):
    accepts = {(a[0], a[1], a[2]): a[3] for a in log["A"]}
    by_key = {(j.ch, j.kind, j.sym): j for j in jobs}
    worst = None
    for key, beats in log["O"].items():
        job = by_key.get(key)
        if job is None or key not in accepts:
            continue
        slack = (accepts[key] + job.budget - beats[-1][6]) / job.budget
        if worst is None or slack < worst[0]:
            worst = (slack, job.label)
    if worst:
        print(f"FIGURE fft {name} least deadline slack {100 * worst[0]:.1f} % of budget "
              f"({worst[1]}) [fft_{name.lower()}]")


def test_sched(kind, args):
    rng = np.random.default_rng(7)
    jobs = []
    if kind == "4x32k":
        # three symbols a channel, windows closing together
        for ch in range(4):
            jobs += channel_jobs(ch, 15, 3, ch * 7, rng)
    elif kind == "32k_3x1k":
        jobs += channel_jobs(0, 15, 1, 0, rng)
        t_end = max(j.cycle for j in jobs) + 200000
        for ch in range(1, 4):
            jobs += channel_jobs(ch, 10, 64, ch * 5, rng, t_end=t_end)
    elif kind == "mixed":
        jobs += channel_jobs(0, 15, 1, 0, rng)
        t_end = max(j.cycle for j in jobs) + 200000
        for ch, log2n in ((1, 11), (2, 13), (3, 14)):
            jobs += channel_jobs(ch, log2n, 64, ch * 11, rng, t_end=t_end)
    name = f"sched_{kind}"
    errs, log = run_sched(name, jobs, 4, ["+fft_all_ready"])
    if log is not None:
        slack_figure(name, jobs, log)
    return errs


def test_backpressure(args):
    """Room, ring grant and impulse response source all withheld at random."""
    rng = np.random.default_rng(11)
    jobs = []
    jobs += channel_jobs(0, 13, 3, 0, rng)
    jobs += channel_jobs(1, 10, 12, 500, rng)
    errs, log = run_sched("backpressure", jobs, 2, ["+gnt_pct=60", "+cl_pct=70",
                                                     "+room_pct=50"], deadlines=False)
    return errs


def test_flush(args):
    """ch_flush of channel 0 twice: during the passes of its first 8K job and
    during the unload of its second. Channel 1 is untouched."""
    rng = np.random.default_rng(12)
    jobs = channel_jobs(0, 13, 4, 0, rng, with_p1=False)
    jobs += channel_jobs(1, 10, 12, 500, rng)
    data0 = sorted(j.cycle for j in jobs if j.ch == 0 and j.kind == KIND_DATA)
    flushes = [data0[0] + 12000, data0[1] + 34000]
    flushed = lambda job: job.ch == 0 and any(
        job.cycle <= f and f - job.cycle < 2 * job.budget for f in flushes)
    errs, log = run_sched("flush", jobs, 2, [f"+flush_at={flushes[0]}",
                                             f"+flush_at2={flushes[1]}", "+flush_ch=0"],
                          lost_ok=flushed, deadlines=False)
    if log is None:
        return errs
    accepts = {(a[0], a[1], a[2]): a[3] for a in log["A"]}
    finished = {k for k, _ in log["order"]}
    cut = 0
    for key, beats in log["O"].items():
        for f in flushes:
            if key[0] == 0 and accepts.get(key, 1 << 60) < f:
                after = [b for b in beats if b[6] > f + 1]
                if after and beats[0][6] <= f:
                    errs.append(f"flushed job {key} unloaded {len(after)} beats after the flush")
                if key not in finished and beats and beats[-1][6] <= f + 1:
                    cut += 1
    print(f"FIGURE fft flush: {cut} unload cut short by a flush [fft_flush]")
    if cut == 0:
        errs.append("no flush landed in an unload")
    if not any(k[0] == 0 and accepts[k] > flushes[1] for k, _ in log["order"]):
        errs.append("channel 0 completed no job after its flushes")
    return errs


def test_reset(args):
    """Reset in mid-job, with a request waiting in the first cycle after it."""
    rng = np.random.default_rng(13)
    jobs = channel_jobs(0, 13, 3, 0, rng)
    jobs += channel_jobs(1, 10, 12, 500, rng)
    first = min(j.cycle for j in jobs if j.ch == 0 and j.kind == KIND_DATA)
    reset_at = first + 9000
    before = lambda job: job.cycle <= reset_at
    # a request queued behind the reset, offered in the first cycle after it
    jobs.append(Job(reset_at + 1, 1, KIND_P1, 10, wstart=WIDX0 + reset_at * 3 // 100 - 1100,
                    budget=70000, nout=1024, frac=0x0C00, sym=900, label="request after reset"))
    errs, log = run_sched("reset", jobs, 2, [f"+reset_at={reset_at}"], lost_ok=before,
                          deadlines=False)
    if log is None:
        return errs
    release = reset_at + 4
    acc = [a for a in log["A"] if release <= a[3] <= release + 1]
    if not acc:
        errs.append("no request accepted in the first cycle after reset")
    if not any(k == (1, KIND_P1, 900) for k, _ in log["order"]):
        errs.append("the request after reset did not complete")
    return errs


def test_drop(args):
    """A window already overwritten in the ring is dropped and announced."""
    rng = np.random.default_rng(14)
    jobs = channel_jobs(0, 13, 2, 0, rng, with_p1=False, with_cir=False)
    stale = Job(200, 1, KIND_DATA, 13, wstart=WIDX0 - 2 * 32768 + 20, budget=400000, nout=100,
                sym=5, label="stale window")
    jobs.append(stale)
    errs, log = run_sched("drop", jobs, 2, [], lost_ok=lambda job: job is stale)
    if log is None:
        return errs
    if [d[:3] for d in log["D"]] != [[1, KIND_DATA, 5]]:
        errs.append(f"drops {log['D']}, expected the stale window only")
    if log["E"] and log["E"][2] != 1:
        errs.append(f"fft_stat drop count {log['E'][2]}, expected 1")
    if (1, KIND_DATA, 5) in log["O"]:
        errs.append("the dropped job unloaded")
    return errs


# deliberate test bugs, applied to copies of the RTL under build/
PLANTS = {
    "bank": ("rtl/fft/bol_fft_datapath.v", "      bank_of = sum;", "      bank_of = sum & 2'b10;",
             "in one bank", []),
    "room": ("rtl/fft/bol_fft_sched.v", "q_valid[E] && ent_room[E] &&", "q_valid[E] &&",
             "job started without room", ["+room_pct=30"]),
}


def test_plant(which, args):
    """A planted fault must be caught by the bound checker."""
    path, old, new, message, plus = PLANTS[which]
    build = os.path.join(BUILD, f"plant_{which}")
    os.makedirs(build, exist_ok=True)
    text = open(os.path.join(ROOT, path)).read()
    if old not in text:
        return [f"planted fault {which}: pattern not found in {path}"]
    copy = os.path.join(build, os.path.basename(path))
    with open(copy, "w") as handle:
        handle.write(text.replace(old, new))
    filelist = os.path.join(build, "fft.f")
    with open(os.path.join(ROOT, "rtl/fft/fft.f")) as src, open(filelist, "w") as dst:
        for line in src:
            dst.write(copy + "\n" if line.strip() == path else line)
    jobs = [Job(10, 0, KIND_DATA, 10, wstart=WIDX0 - 1100, budget=100000, sym=1,
                label="1K data")]
    cmd = [os.path.join(ROOT, "tools/sim"), "--top", "tb_fft", "--build", build, "-GNCH=2",
           "-GMAX_FFT_LOG2=13", "-f", "rtl/common/common.f", "-f", "rtl/macros/macros.f",
           "-f", filelist, "-Irtl/include", "dv/checkers/fft_chk.sv", "dv/unit/fft/tb_fft.sv",
           f"+jobs={os.path.join(build, 'jobs.txt')}", f"+log={os.path.join(build, 'fft.log')}"]
    with open(os.path.join(build, "jobs.txt"), "w") as handle:
        handle.write(jobs[0].line() + "\n")
    proc = subprocess.run(cmd + plus, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True)
    fired = proc.stdout.count(message)
    print(f"FIGURE fft planted fault {which}: checker fired {fired} times, "
          f"simulator exit {proc.returncode} [fft_plant_{which}]")
    if fired == 0 or proc.returncode == 0:
        return [f"planted fault {which} not caught"]
    return []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--size", type=int, default=10, help="log2 of the size, sqnr only")
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--random-init", type=int, default=None)
    args = parser.parse_args()
    if args.test == "sqnr":
        errs = test_sqnr(args.size, args)
    elif args.test == "cycles":
        errs = test_cycles(args)
    elif args.test.startswith("sched_"):
        errs = test_sched(args.test[6:], args)
    elif args.test == "backpressure":
        errs = test_backpressure(args)
    elif args.test == "flush":
        errs = test_flush(args)
    elif args.test == "reset":
        errs = test_reset(args)
    elif args.test == "drop":
        errs = test_drop(args)
    elif args.test.startswith("plant_"):
        errs = test_plant(args.test[6:], args)
    else:
        sys.exit(f"unknown test {args.test}")
    for err in errs[:30]:
        print("FAIL:", err)
    if errs:
        print(f"TEST FAILED ({len(errs)} problems)")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
