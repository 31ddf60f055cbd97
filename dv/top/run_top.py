#!/usr/bin/env python3
# ============================================================================
# run_top.py : one top-level test, simulation, model and comparison
# ============================================================================
"""Runs one top-level test of bol_demod.

The testbench is compiled and run in the simulator with the settings of the
test, the float receiver runs on the ADC samples it dumped, and the comparison
checks every target and invariant of the test. TEST PASSED is printed only
when all of them hold.

The testbench is built once per build of the block (NCH, MAX_FFT_LOG2, ADC_W)
and simulator setting, in build/simcache/, keyed on those and on the content
of every source and include file, and the binary is reused by every test of
that build.
"""
import argparse
import glob
import hashlib
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import time

# One BLAS thread: the comparison's small least-squares fits run slower, not
# faster, with threads on a machine whose cores the simulations already use.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
import numpy as np  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
import bol_rx  # noqa: E402
import bol_tables  # noqa: E402
import taps  # noqa: E402

TB_LIST = "dv/tb/bol_tb.f"
DUT_LIST = "rtl/bol_demod_sim.f"
CACHE_DIR = os.path.join(ROOT, "build", "simcache")

# Simulator setting of the top-level tests: "compiled" builds a binary once
# per build and reuses it, "default" compiles at every run, "verilator" is
# the open simulator (coverage builds). TOP_SIM in the environment overrides
# it for a whole suite. The runner keeps every core busy, so the compiled
# binary, which needs the least processor time, is the setting on any machine.
SIM_MODE = os.environ.get("TOP_SIM", "compiled")

# build parameters of the block and the testbench macros that carry them
BUILD_PARAMS = {"NCH": "TB_NCH", "MAX_FFT_LOG2": "TB_MAX_FFT_LOG2", "ADC_W": "TB_ADC_W"}

# Data symbols a frame at each FFT size (log2). Short frames reach lock and
# whole frames sooner; tests that need long frames give their own.
LDATA = {10: 16, 11: 8, 12: 4, 13: 4, 14: 4, 15: 4}
CORE_RATE = 400.0e6
STYPE_NAME = {1: "p2", 2: "data", 3: "fc"}
STYPE_P2, STYPE_DATA, STYPE_FC = bol_rx.STYPE_P2, bol_rx.STYPE_DATA, bol_rx.STYPE_FC

# Front-end errors of the testbench tuner and ADC, also given to the model.
FRONTEND = {"dc": 0.01, "iq_gain_db": 0.1, "iq_phase_deg": 0.5}

# ---------------------------------------------------------------------------
# Test list
# ---------------------------------------------------------------------------
# args: plusargs of the testbench; mer_min: lowest MER per symbol type on the
# output ports; mer_model: largest shortfall against the float receiver;
# frames: whole data frames to check after lock; l1_exact: every L1 decoded
# from a single frame after lock is the one sent.
TESTS = {
    "t2_awgn": {
        "args": ["+snr=25"],
        "frames": 2,
        "centre_span": 7,
        "cp_lists": [2],
        "l1_exact": True,
    },
    "t2_acq": {
        "args": ["+snr=25", "+stop_after_l1=1", "+fw_l1_ready=0"],
        "frames": 0,
        "acq_only": True,
    },
    "t2_l1_early": {
        "args": ["+snr=25", "+fw_l1_ready=0"],
        "frames": 2,
    },
    "t2_mer_noiseless": {
        "args": ["+snr=200", "+tap=1", "+fc=1"],
        "frames": 2,
        "mer_min": {"data": 40.0, "p2": 40.0, "fc": 40.0},
        "centre_span": 7,
        "taps": True,
    },
    "t2_mer_echo": {
        "args": ["+snr=25", "+echo_delay=32", "+echo_db=0", "+echo_phase=62", "+l1_votes=3"],
        "frames": 2,
        "mer_model": {"p2": 0.2, "data": 0.2},
        "centre_span": 7,
        "l1_exact": True,
    },
    # At 8K lock comes at the start of frame 5, so the change is moved to
    # frame 8 there. The first L1 then still reads pattern 2, and the change
    # and its list reload fall after lock as they do at 1K.
    "t2_pp_change": {
        "args": ["+snr=30", "+change_frame=5", "+b_dy=4", "+b_qam=3"],
        "change_frame_at": {13: 8},
        "frames": 4,
        "need_change": True,
        "cp_lists": [2, 3],
    },
    "t2_fc_change": {
        "args": ["+snr=30", "+change_frame=5", "+b_fc=1"],
        "frames": 4,
        "need_change": True,
    },
    "t2_backpressure": {
        "args": ["+snr=30", "+ready_pct=60", "+stall_every=20000", "+stall_len=3000"],
        "frames": 2,
    },
    "t2_reset_core": {
        "args": ["+snr=30", "+reset_mode=1"],
        "frames": 2,
    },
    "t2_reset_adc": {
        "args": ["+snr=30", "+reset_mode=2"],
        "frames": 2,
    },
    "t2_random_init": {
        "args": ["+snr=30"],
        "frames": 2,
        "random_init": True,
    },
    # Acquisition, SFN timing, synchronization, loss of lock and FEF. Further
    # keys: echo, a 0 dB echo placed against the guard as ("guard", d) for a
    # delay of guard + d or ("pre", f, m) for a pre-echo at f times the guard
    # but no more than m samples, which keeps it within the P1 detector's
    # reach at 32K (an echo later than about 1,900 samples is not); cfo_p1,
    # the carrier offset in P1 spacings; window, the window check; keep_lock,
    # no loss of lock; genie and mer_genie, the float receiver given the true
    # offsets and the largest shortfall against it; p1_frames, the most frames
    # from the first P1 to the first data cell; loss, the signal cut at and for
    # a number of frames; hold, both output ports held low at and for a number
    # of frames; fef, the FEF checks; extra_frames, simulated frames beyond the
    # usual count; wbank "echo", the widest Wiener bank whose span still fits
    # the pilot grid, as firmware would choose for a long echo.
    "sfn_pre_echo": {
        "args": ["+snr=25", "+echo_db=0", "+echo_phase=62", "+l1_votes=3"],
        "echo": ("pre", -0.5, 300),
        "wbank": "echo",
        "frames": 2,
        "mer_model": {"p2": 0.2, "data": 0.2},
        "window": True,
        "keep_lock": True,
    },
    "echo_inside_guard": {
        "args": ["+snr=25", "+echo_db=0", "+echo_phase=62", "+l1_votes=3"],
        "echo": ("guard", -8),
        "wbank": "echo",
        "frames": 2,
        "mer_model": {"p2": 0.2, "data": 0.2},
        "window": True,
        "keep_lock": True,
        "l1_exact": True,
    },
    "echo_past_guard": {
        "args": ["+snr=25", "+echo_db=0", "+echo_phase=62", "+l1_votes=3"],
        "echo": ("guard", 16),
        "wbank": "echo",
        "frames": 2,
        "mer_model": {"p2": 0.2, "data": 0.2},
        "window": True,
        "keep_lock": True,
    },
    "p1_edge_hi_plus": {
        "args": ["+snr=25"],
        "cfo_p1": 64.45,
        "frames": 2,
    },
    "p1_edge_hi_minus": {
        "args": ["+snr=25"],
        "cfo_p1": 63.55,
        "frames": 2,
    },
    "p1_edge_lo_plus": {
        "args": ["+snr=25"],
        "cfo_p1": -63.55,
        "frames": 2,
    },
    "p1_edge_lo_minus": {
        "args": ["+snr=25"],
        "cfo_p1": -64.45,
        "frames": 2,
    },
    "p1_sfn_top": {
        "args": ["+snr=25", "+echo_delay=300", "+echo_db=0", "+echo_phase=62", "+l1_votes=3"],
        "guard_div": 4,
        "wbank": "echo",
        "frames": 2,
        "window": True,
        "keep_lock": True,
    },
    "cw_dc": {
        "args": ["+snr=25", "+cw_hz=0", "+cw_db=0"],
        "frames": 2,
        "keep_lock": True,
        "blind_frontend": True,
    },
    "cw_p1_band": {
        "args": ["+snr=25", "+cw_hz=1234567", "+cw_db=0"],
        "frames": 2,
        "keep_lock": True,
    },
    # same tone 6 dB below the signal, beside the test at signal power
    "cw_p1_band_m6": {
        "args": ["+snr=25", "+cw_hz=1234567", "+cw_db=-6"],
        "frames": 2,
        "keep_lock": True,
    },
    "sync_50ppm_plus": {
        "args": ["+snr=25", "+sro_ppm=50", "+cfo=20"],
        "frames": 2,
        "genie": True,
        "mer_genie": {"data": 0.5},
        "p1_frames": 3,
        "keep_lock": True,
    },
    "sync_50ppm_minus": {
        "args": ["+snr=25", "+sro_ppm=-50", "+cfo=-20"],
        "frames": 2,
        "genie": True,
        "mer_genie": {"data": 0.5},
        "p1_frames": 3,
        "keep_lock": True,
    },
    "doppler": {
        "args": ["+snr=25", "+echo_delay=16", "+echo_db=-3", "+doppler_hz=20"],
        "frames": 3,
        "keep_lock": True,
    },
    "phase_noise": {
        "args": ["+snr=25", "+pn_hz=30"],
        "frames": 3,
        "keep_lock": True,
    },
    "loss_return": {
        "args": ["+snr=25", "+loss_shift=5000", "+poll_gap=256"],
        "frames": 2,
        "cfo_p1": 50.0,
        "loss_cfo_p1": -40.3,
        "loss": (5.5, 5.2),
        "timeouts_off": True,
    },
    "loss_return_hold": {
        "args": ["+snr=25", "+loss_shift=5000", "+poll_gap=256"],
        "frames": 2,
        "cfo_p1": 50.0,
        "loss_cfo_p1": -40.3,
        "loss": (5.5, 5.2),
        "hold": (5.45, 1.0),
    },
    # as loss_return, and the sampling clock of the returned signal lies
    # 100 ppm from the one locked to. sro_change: (frames, ramp frames, ppm)
    # from which the sampling offset moves; sro_tol: the timing step at the
    # end against the offset sent then.
    "loss_return_sro": {
        "args": ["+snr=25", "+loss_shift=5000", "+poll_gap=256", "+sro_ppm=50"],
        "frames": 2,
        "cfo_p1": 50.0,
        "loss_cfo_p1": -40.3,
        "loss": (5.5, 5.2),
        "sro_change": (10.7, 0.0, -50.0),
        "sro_tol": 2.5,
    },
    "loss_return_reset": {
        "args": ["+snr=25", "+loss_shift=5000", "+poll_gap=256",
                 "+reset_mode=3"],
        "frames": 2,
        "cfo_p1": 50.0,
        "loss_cfo_p1": -40.3,
        "loss": (5.5, 5.2),
        "extra_frames": 4,
    },
    "p1_undecodable": {
        "args": ["+snr=25", "+garble_t2_p1=5"],
        "frames": 3,
        "keep_lock": True,
        "contiguous": True,
    },
    "hold_drop": {
        "args": ["+snr=25", "+dy=4"],
        "frames": 3,
        "hold": (4.6, 2.5),
        "extra_frames": 3,
        "keep_lock": True,
    },
    "csi_awgn": {
        "args": ["+snr=25"],
        "frames": 2,
        "csi": 0.5,
        "centre_span": 7,
    },
    "csi_echo": {
        "args": ["+snr=25", "+echo_delay=32", "+echo_db=0", "+echo_phase=62", "+l1_votes=3"],
        "frames": 2,
        "csi": 0.5,
    },
    # CSI in the causal time-filter mode, at about 45 dB SNR, and after a
    # restart. csi_full: no cell at full-scale CSI without the CSI-invalid
    # mark, on either port.
    "csi_causal": {
        "args": ["+snr=25", "+causal=1"],
        "frames": 2,
        "csi": 0.5,
    },
    # as csi_causal with Dy 4, where the causal recursion spans more symbols
    "csi_causal_dy4": {
        "args": ["+snr=25", "+causal=1", "+dy=4"],
        "frames": 2,
        "csi": 0.5,
    },
    # CSI is specified as the channel's per-cell SNR (interface
    # specification, section 3.1, equalizer specification, section 3.7), so
    # the reference stays the receiver's channel SNR also at 45 dB, where
    # the block's own implementation noise in the continual-pilot residuals
    # holds CSI near the SNR of the delivered cells instead. That SNR is
    # printed beside and not checked.
    "csi_high_snr": {
        "args": ["+snr=45"],
        "frames": 2,
        "csi": 0.5,
        "csi_full": True,
    },
    "csi_restart": {
        "args": ["+snr=25", "+loss_shift=5000", "+poll_gap=256"],
        "frames": 2,
        "cfo_p1": 50.0,
        "loss_cfo_p1": -40.3,
        "loss": (5.5, 5.2),
        "hold": (5.45, 1.0),
        "csi_full": True,
    },
    # The CSI of the first symbols after the bring-up and after the return,
    # cell by cell on both ports, against the receiver's per-cell channel
    # SNR within the 0.5 dB CSI target of the verification plan.
    "csi_restart_first": {
        "args": ["+snr=25", "+loss_shift=5000", "+poll_gap=256"],
        "frames": 2,
        "cfo_p1": 50.0,
        "loss_cfo_p1": -40.3,
        "loss": (5.5, 5.2),
        "csi_full": True,
        "csi_restart": 0.5,
    },
    # The fraction of the carrier offset at half a carrier, where the CP
    # check meets its largest residual. timeouts_off: lock reached with both
    # timeouts off, as the stand-in writes them.
    "cp_half_carrier": {
        "args": ["+snr=25"],
        "cfo_p1": 10.5,
        "frames": 2,
        "no_loss_after_lock": True,
        "timeouts_off": True,
    },
    # The carrier offset steps by half a carrier at 1.08 frames, after the P1
    # that the first acquisition measures and before the P2 symbols that its
    # CP check takes, so the residual at the CP check is half a carrier.
    # cfo_step: (frames, carriers); the receiver is given the step, so its
    # data MER is held to the synchronization target of 0.5 dB from a genie
    # receiver.
    "cp_step_half": {
        "args": ["+snr=25"],
        "cfo_p1": 10.0,
        "cfo_step": (1.08, 0.5),
        "frames": 2,
        "mer_model": {"data": 0.5},
        "no_loss_after_lock": True,
        "timeouts_off": True,
    },
    "blind_size": {
        "args": ["+snr=25", "+fw_blind=1"],
        "frames": 2,
        "keep_lock": True,
    },
    "t2_np2_16": {
        "args": ["+snr=25", "+np2=16"],
        "frames": 2,
        "extra_frames": 3,
    },
    # the table read right after the last symbol of a period left the port
    "mer_carrier": {
        "args": ["+snr=25", "+mer_table=1", "+cw_hz=1562500", "+cw_db=-30", "+mer_complete=1"],
        "frames": 2,
        "mer_table": 601,
    },
    # a period of 8 symbols, read right after a symbol inside a period has left
    "mer_carrier_open": {
        "args": ["+snr=25", "+mer_table=1", "+cw_hz=1562500", "+cw_db=-30", "+mercfg=8",
                 "+mer_freeze=1"],
        "frames": 2,
        "mer_table": 601,
    },
    # Captures and interrupts. cir: the impulse-response check, with the
    # tolerances of the verification specification (section 6); con: the
    # constellation check; irq: the sources each channel must show.
    "cir_capture": {
        "args": ["+snr=25", "+echo_delay=20", "+echo_db=-6", "+echo_phase=62", "+cir_cap=2"],
        "frames": 2,
        "cir": {"taps": 1, "power_db": 0.5},
    },
    "con_capture": {
        "args": ["+snr=25", "+con_cap=1"],
        "frames": 2,
        "con": True,
        "keep_lock": True,
    },
    "irq": {
        "args": ["+snr=25", "+irq_check=1", "+irq_edge=1", "+cir_cap=1", "+con_cap=1",
                 "+fef_int=3", "+fef_len=8000", "+garble_t2_p1=7"],
        "frames": 2,
        "extra_frames": 8,
        "con": True,
        "acquiring_at_end": True,
        "irq": {0: ["P1_FOUND", "P1_MISS", "GI_FOUND", "LOCK", "LOSS", "FEF", "DEADLINE",
                    "P1_BAD", "CFG_LOAD", "CP_FOUND", "L1_READY", "CIR_DONE", "CON_DONE"],
                1: ["TIMEOUT"]},
    },
    "irq_hold": {
        "args": ["+snr=25", "+dy=4", "+irq_check=1", "+irq_edge=1", "+irq_loss=0",
                 "+irq_deadline=0"],
        "frames": 3,
        "hold": (4.6, 2.5),
        "extra_frames": 3,
        "keep_lock": True,
        "irq": {0: ["P1_FOUND", "LOCK", "OVERRUN", "DISCONT", "CFG_LOAD", "L1_READY"],
                1: ["TIMEOUT"]},
    },
    "fef": {
        "args": ["+snr=25", "+fef_int=2", "+fef_len=20000"],
        "frames": 5,
        "fef": True,
        "keep_lock": True,
        "extra_frames": 4,
    },
    "fef_miss": {
        "args": ["+snr=25", "+fef_int=2", "+fef_len=20000", "+blank_fef_p1=3",
                 "+blank_t2_p1=10"],
        "frames": 8,
        "fef": True,
        "keep_lock": True,
        "extra_frames": 4,
    },
    # The first two FEF P1s are blanked, so no FEF P1 is decoded in
    # acquisition and the next one is missed as well. Lock must wait for the
    # third, and no FEF part may leave as data. misses_at_lock: the least
    # EV_P1_MISS count, here none because both blanks fall before lock.
    "fef_phase_unknown": {
        "args": ["+snr=25", "+fef_int=3", "+fef_len=20000", "+blank_fef_p1=0",
                 "+blank_fef_p1_next=1"],
        "frames": 8,
        "fef": True,
        "misses_at_lock": 0,
        "keep_lock": True,
        "extra_frames": 6,
    },
    # The first FEF P1 after the configuration load is missed and no FEF P1
    # came before it, so the next T2 P1 falls outside its gate and a later FEF
    # P1 may be decoded outside one. Lock must come with the flywheel in step.
    # With CFG_FEFINT 4 the frame configuration loads at the start of frame 3,
    # the flywheel's guessed count takes the slot after it for a T2 frame,
    # and FEF part 0 follows frame 3.
    # port_clean: no symbol on either port that follows no sent symbol;
    # no_loss_after_lock: no EV_LOSS after the first EV_LOCK, while a restart
    # during acquisition is allowed.
    "fef_phase_unknown_miss": {
        "args": ["+snr=25", "+fef_int=4", "+fef_len=20000", "+blank_fef_p1=0"],
        "frames": 4,
        "fef": True,
        "misses_at_lock": 0,
        "no_loss_after_lock": True,
        "port_clean": True,
        "extra_frames": 4,
    },
    # A FEF part after every frame, the first two FEF P1s missed during
    # acquisition: no FEF sample may leave on either port.
    "fef_miss_acq": {
        "args": ["+snr=25", "+fef_int=1", "+fef_len=20000", "+blank_fef_p1=0",
                 "+blank_fef_p1_next=1"],
        "frames": 4,
        "fef": True,
        "misses_at_lock": 0,
        "no_loss_after_lock": True,
        "port_clean": True,
        "extra_frames": 2,
    },
    # A FEF part of 40,000 samples, past the 16,384-sample hold-off, with its
    # P1 missed at lock: the channel rides through on the flywheel.
    "fef_long_miss": {
        "args": ["+snr=25", "+fef_int=2", "+fef_len=40000", "+blank_fef_p1=3"],
        "frames": 5,
        "fef": True,
        "keep_lock": True,
        "port_clean": True,
        "extra_frames": 3,
    },
    # The same FEF parts with the P1 of FEF part 0 missed during acquisition,
    # in the wait for L1, where the windows run on into the FEF part: the
    # channel must not restart at all.
    "fef_long_miss_acq": {
        "args": ["+snr=25", "+fef_int=2", "+fef_len=40000", "+blank_fef_p1=0"],
        "frames": 4,
        "fef": True,
        "misses_at_lock": 0,
        "keep_lock": True,
        "port_clean": True,
        "extra_frames": 3,
    },
    # Missed FEF P1s against the FEF phase rule (architecture, sections 4.2
    # and 7): lock only with the phase confirmed, no symbol of a FEF part on
    # either port, a ride through on the flywheel and no restart at all.
    # p1_frames is the bound of CFG_FEFINT + 3 frames from the first P1 to
    # the first data cell; no_restart: no EV_LOSS, EV_TIMEOUT or EV_SIG_LOSS
    # and no acquisition after a loss in the whole run.
    "fef_blank_acq": {
        "args": ["+snr=25", "+fef_int=2", "+fef_len=20000", "+blank_fef_p1=0"],
        "frames": 4,
        "fef": True,
        "misses_at_lock": 0,
        "keep_lock": True,
        "no_restart": True,
        "port_clean": True,
        "p1_frames": 5,
        "extra_frames": 3,
    },
    # 40,000 samples, past the 16,384-sample hold-off, with the P1 of FEF
    # part 0 missed before lock and that of FEF part 3 after it
    "fef_blank_long": {
        "args": ["+snr=25", "+fef_int=2", "+fef_len=40000", "+blank_fef_p1=0",
                 "+blank_fef_p1_next=3"],
        "frames": 5,
        "fef": True,
        "misses_at_lock": 1,
        "keep_lock": True,
        "no_restart": True,
        "port_clean": True,
        "p1_frames": 5,
        "extra_frames": 3,
    },
    # the P1 of FEF part 3 blanked after lock, where the flywheel must ride
    # through it with no restart and no FEF symbol on either port
    "fef_blank_lock": {
        "args": ["+snr=25", "+fef_int=2", "+fef_len=20000", "+blank_fef_p1=3"],
        "frames": 5,
        "fef": True,
        "keep_lock": True,
        "no_restart": True,
        "port_clean": True,
        "p1_frames": 5,
        "extra_frames": 3,
    },
    # A FEF part after every frame and the P1 of frame 0 blanked, so the
    # first P1 that the search decodes is that of FEF part 0. The stand-in
    # commits its acquisition configuration on EV_P1_FOUND without waiting
    # for the table window, and the channel must still lock with no restart
    # while both timeouts are off.
    "fef_event_commit": {
        "args": ["+snr=25", "+fef_int=1", "+fef_len=20000", "+blank_t2_p1=0",
                 "+fw_skip_window=1"],
        "frames": 4,
        "fef": True,
        "misses_at_lock": 0,
        "keep_lock": True,
        "no_restart": True,
        "port_clean": True,
        "extra_frames": 2,
    },
    # FEF parts at the 1.7 MHz elementary rate, where the acquisition
    # collapse hold-off must still outlast the decode of a FEF P1.
    "fef_acq_1m7": {
        "args": ["+snr=25", "+fef_int=1", "+fef_len=14000"],
        "frames": 3,
        "fef": True,
        "keep_lock": True,
        "elem_rate": 131.0e6 / 71.0,
        "extra_frames": 2,
    },
}

# ---------------------------------------------------------------------------
# P1 decisions and the sampling pull-in
# ---------------------------------------------------------------------------
# probes: verdicts of the testbench probes (PROBE lines), each of which must
# report its end; max_p1_miss: the most EV_P1_MISS counted at lock; fef_s2:
# the S2 of every FEF P1 sent; genie_frames: the first delivered frames whose
# data MER is held, frame by frame, to the genie receiver within mer_genie.
PROBE_TESTS = {
    # The locked channel is restarted so that P1_SEARCH begins 450 samples on
    # air ahead of a P1. The first decision after it must be a failed decode
    # or carry the offset sent (Architecture, section 7; bol_ctl, section 3).
    "p1_early_search": {
        "args": ["+snr=30", "+early_p1=450", "+p1_watch=1"],
        "cfo_p1": -39.11,
        "frames": 2,
        "extra_frames": 6,
        "acquiring_at_end": True,
        "probes": ["early_p1"],
    },
    # The P1 of four frames, every other one from frame 7, is sent as
    # silence, so the channel's noise alone is received in its slot. Each
    # must count one miss and give no good decode, and lock must hold with
    # CTL_LOSS 2 (bol_ctl, section 4).
    "p1_quiet_slot": {
        "args": ["+snr=40", "+ctl_loss=2", "+quiet_p1_from=7", "+quiet_p1_every=2",
                 "+quiet_p1_count=4", "+p1_watch=1"],
        "frames": 2,
        "extra_frames": 8,
        "keep_lock": True,
        "probes": ["quiet_p1"],
    },
    # Short 1K frames (two P2 symbols, five data symbols with the closing
    # symbol, guard 1/16) and a FEF part of 8,940 samples after every two
    # frames, whose P1 carries S2 15. The T2 P1s that follow it must be
    # taken (Architecture, section 4.2; bol_p1, section 2.6).
    "fef_s2_size": {
        "args": ["+snr=25", "+fef_int=2", "+fef_len=8940", "+fef_s2=15", "+ctl_loss=3",
                 "+np2=2", "+fc=1", "+p1_watch=1"],
        "guard_div": 16,
        "ldata": {10: 5},
        "fef_s2": 15,
        "frames": 5,
        "fef": True,
        "keep_lock": True,
        "max_p1_miss": 0,
        "extra_frames": 4,
    },
    # 50 ppm and 20.3 carriers on short frames at 30 dB, where the noise
    # does not hide the inter-carrier interference of an uncorrected
    # sampling offset. Every data cell counts from the first one.
    "sync_50ppm_first": {
        "args": ["+snr=30", "+sro_ppm=50", "+cfo=20.3", "+np2=2", "+fc=1"],
        "ldata": {10: 5},
        "frames": 2,
        "genie": True,
        "mer_genie": {"data": 0.5, "fc": 0.5},
        "genie_frames": 2,
        "keep_lock": True,
    },
    # The locked channel is held at its ports until its delays are full and
    # restarted six times by the host, each restart as soon as the previous
    # RESTART is left. The generation must step at every restart and never
    # onto one still in the channel, and only the cells already offered may
    # leave after the release (Architecture, section 6.3).
    "restart_burst_hold": {
        "args": ["+snr=25", "+restart_burst=6"],
        "frames": 2,
        "extra_frames": 2,
        "acquiring_at_end": True,
        "probes": ["restart_burst"],
    },
}
# the same with a small offset, 1.64 spacings
PROBE_TESTS["p1_early_search_near"] = dict(PROBE_TESTS["p1_early_search"], cfo_p1=1.64)
TESTS.update(PROBE_TESTS)
PROBE_LINE = re.compile(r"^PROBE (FAIL|DONE) (.*)$", re.M)

# ---------------------------------------------------------------------------
# First locked frames, symbol by symbol
# ---------------------------------------------------------------------------
# Short 1K frames: guard 1/16, two P2 symbols, five data symbols with the
# closing one. symbol_check: the MER of every symbol that must leave against
# the float receiver's MER of the same symbol, within tol dB. It takes every
# data and closing symbol of the first delivered frames, each of which must
# have left, and with l1_p2 every P2 symbol on the L1 port as well.
FIRST_ARGS = ["+np2=2", "+fc=1"]
FIRST_TESTS = {
    # A static 0 dB pair inside the guard from the start, Dx 3, Dy 2 and the
    # data bank of a +-80-sample profile (bank 4). The float receiver places
    # every window from the path midpoint at CTL_WADV (bol_trk Tracking,
    # section 3.8), acquisition frames included. The MER is weighted by the
    # channel power at each carrier (path_weights). Moved 24 samples, which
    # puts a path 7 samples outside the guard, the float receiver loses 15 to
    # 20 dB of it (its plain MER falls to 3 to 7 dB), and with both paths at
    # the edges of the guard 1 to 2.5 dB. The 6 dB margin lies between the two
    # and covers the block's own loss at 40 dB. A path one sample outside
    # the guard can stay within it.
    "echo0db_first_lock": {
        "args": FIRST_ARGS + ["+snr=40", "+dx=3", "+dy=2", "+wbank=4", "+echo_delay=30",
                              "+echo_db=0", "+echo_phase=26.356", "+l1_votes=3"],
        "guard_div": 16,
        "ldata": {10: 5},
        "frames": 2,
        "symbol_check": {"frames": 2, "tol": 6.0, "l1_p2": True, "reference": "float receiver"},
        "keep_lock": True,
    },
    # 50 ppm fast and 20.354 spacings at 80 dB, where nothing hides the
    # inter-carrier interference of a residual sampling offset, with the
    # loop shifts FLL 2, 6 and SCO 2, 6. The synchronization requirement
    # holds every data cell to 0.5 dB of the genie receiver, so each data and
    # closing symbol of the first two delivered frames is held to it. The
    # genie receiver reaches about 55 dB here and the block's cells stay 12 dB
    # or more below it, also where the timing step at lock lies within 0.5 ppm
    # of the offset. The requirement names no SNR and does not allow for the
    # block's own implementation noise.
    "sync_50ppm_first_frames": {
        "args": FIRST_ARGS + ["+snr=80", "+sro_ppm=50", "+cfo=20.354", "+fll_kp=2",
                              "+fll_ki=6", "+sco_kp=2", "+sco_ki=6"],
        "guard_div": 16,
        "ldata": {10: 5},
        "frames": 2,
        "genie": True,
        "symbol_check": {"frames": 2, "tol": 0.5, "reference": "genie receiver"},
        "keep_lock": True,
    },
    # A FEF part of 7,812 samples after every two frames, its P1 with S2 10
    # and noise at signal level after it, the sent guard as the only
    # hypothesis, threshold 0x800 and a quality average of 2^4. gi_bound: the
    # guard and the first data cell within the bounds of compare_gi_bound.
    "gi_fef_carry": {
        "args": FIRST_ARGS + ["+snr=40", "+fef_int=2", "+fef_len=7812", "+fef_s2=10",
                              "+gi_own=1", "+gi_hyps=1", "+gi_thr=2048", "+gi_filter=4"],
        "guard_div": 16,
        "ldata": {10: 5},
        "fef_s2": 10,
        "gi_own": True,
        "frames": 2,
        "fef": True,
        "gi_bound": True,
        "timeouts_off": True,
    },
}
# the second path at 46 samples, phase -3.12 rad
FIRST_TESTS["echo0db_first_lock_b"] = dict(
    FIRST_TESTS["echo0db_first_lock"],
    args=FIRST_ARGS + ["+snr=40", "+dx=3", "+dy=2", "+wbank=4", "+echo_delay=46", "+echo_db=0",
                       "+echo_phase=-178.763", "+l1_votes=3"])

# The -6 dB cases: P2 pilots every 3 carriers, the sent and the acquisition
# configuration alike, and the echo amplitude 0.5 (-6.0206 dB). Before the
# first impulse response every path of a span below N_G must already lie in
# the guard, so the P2 symbols on the L1 port from the first one on and the
# symbols of the first locked frame leave at the channel's quality.


def first_echo_args(delay, gain_db, phase_deg):
    return FIRST_ARGS + ["+snr=40", "+dx=3", "+dy=2", "+p2dx=3", "+wbank=4",
                         f"+echo_delay={delay}", f"+echo_db={gain_db}",
                         f"+echo_phase={phase_deg}", "+l1_votes=3"]


# second path 40 samples late, phase 2.54 rad
FIRST_TESTS["echo6db_first_lock"] = dict(
    FIRST_TESTS["echo0db_first_lock"], args=first_echo_args(40, -6.0206, 145.531))
# 35, 38, 41 and 44 samples, phases 0.61, -2.27, 1.48 and -0.93 rad
for first_delay, first_phase in ((35, 34.95), (38, -130.061), (41, 84.798), (44, -53.285)):
    FIRST_TESTS[f"echo6db_first_lock_{first_delay}"] = dict(
        FIRST_TESTS["echo6db_first_lock"], args=first_echo_args(first_delay, -6.0206, first_phase))
# The first path 6 dB below the second, sent as a pre-echo 40 samples ahead
# of the main path, phase -1.2 rad.
FIRST_TESTS["echo_late_strong_first_lock"] = dict(
    FIRST_TESTS["echo6db_first_lock"], args=first_echo_args(-40, -6.0206, -68.755))
# 8K, guard 512, the echo scaled to 320 samples; bank 4 and CTL_WADV scale
# with the size
FIRST_TESTS["echo6db_first_lock_320"] = dict(
    FIRST_TESTS["echo6db_first_lock"], args=first_echo_args(320, -6.0206, 145.531),
    ldata={10: 5, 13: 5})
TESTS.update(FIRST_TESTS)


def probe_checks(spec, sim_text, model, dut, tx_symbols, figure, fail):
    """Probe verdicts, the miss count at lock and the genie receiver frame by frame."""
    done = set()
    for kind, text in PROBE_LINE.findall(sim_text):
        if kind == "FAIL":
            fail(f"probe: {text}")
        else:
            done.add(text.strip())
    for name in spec.get("probes", []):
        if name not in done:
            fail(f"probe {name} did not report its end")
    if "max_p1_miss" in spec:
        events = find(r"events P1_FOUND (\d+) P1_MISS (\d+) LOSS (\d+)", sim_text)
        if events is None:
            fail("event counters missing from the simulation log")
        else:
            figure(f"EV_P1_FOUND {events[0]}, EV_P1_MISS {events[1]}, EV_LOSS {events[2]}")
            if int(events[1]) > spec["max_p1_miss"]:
                fail(f"{events[1]} EV_P1_MISS counted, at most {spec['max_p1_miss']} "
                     f"(no P1 was withheld)")
    if spec.get("genie_frames"):
        frames = sorted({key[0] for key, (stype, _) in dut.items() if stype == 2})
        tol = spec["mer_genie"]["data"]
        if len(frames) < spec["genie_frames"]:
            fail(f"{len(frames)} data frames delivered, {spec['genie_frames']} to check")
        for frame in frames[:spec["genie_frames"]]:
            pairs_dut, pairs_model = [], []
            for key, (stype, cells) in dut.items():
                sent = tx_symbols.get(key)
                ref = model.get("per_symbol", {}).get(f"{key[0]}:{key[1]}")
                if key[0] != frame or stype != 2 or sent is None or ref is None or \
                        len(sent[1]) != len(cells):
                    continue
                pairs_dut.append((float(np.sum(np.abs(sent[1]) ** 2)),
                                  float(np.sum(np.abs(np.array(cells) - sent[1]) ** 2))))
                pairs_model.append((ref[1], ref[2]))
            if not pairs_dut:
                fail(f"frame {frame}: no data symbol common to the DUT and the genie receiver")
                continue
            got, want = mer_of(pairs_dut), mer_of(pairs_model)
            figure(f"frame {frame} data MER DUT {got:.2f} dB, genie {want:.2f} dB over "
                   f"{len(pairs_dut)} symbols")
            if got < want - tol:
                fail(f"frame {frame}: data MER {want - got:.2f} dB below the genie receiver, "
                     f"target within {tol:.1f} dB")


# ---------------------------------------------------------------------------
# MISO
# ---------------------------------------------------------------------------
# PP1 (Dx 3, Dy 4) with P2 pilots three carriers apart, so each transmitter's
# columns lie six carriers apart in every symbol type. tx2 places the second
# transmitter's own path as (delay in guards, gain in dB, phase in degrees);
# the first transmitter keeps the direct path. The echo-free channel takes
# the narrowest Wiener bank, as firmware would choose for it.
MISO_ARGS = ["+miso=1", "+dx=3", "+dy=4", "+p2dx=3", "+fc=1"]
MISO_TESTS = {
    "miso_noiseless": {
        "args": MISO_ARGS + ["+snr=200", "+wbank=0"],
        "tx2": (0.0, -3.0, 120.0),
        "frames": 2,
        "mer_min": {"p2": 40.0, "data": 40.0, "fc": 40.0},
        "keep_lock": True,
    },
    "miso_awgn": {
        "args": MISO_ARGS + ["+snr=25"],
        "tx2": (3.0 / 16.0, -2.0, 62.0),
        "frames": 2,
        "mer_model": {"p2": 0.2, "data": 0.2, "fc": 0.2},
        "keep_lock": True,
    },
    "miso_l1": {
        "args": MISO_ARGS + ["+snr=25", "+stop_after_l1=1", "+fw_l1_ready=0"],
        "tx2": (3.0 / 16.0, -2.0, 62.0),
        "frames": 0,
        "acq_only": True,
        "mer_model": {"p2": 0.2},
    },
    # SISO with the default pilots for frames 0 to 3, MISO in frames 4 and 5
    # and SISO again from frame 6; the two transmitters form an SFN in SISO
    "miso_switch": {
        "args": ["+snr=30", "+change_frame=4", "+back_frame=6", "+b_miso=1", "+b_dx=3",
                 "+b_dy=4", "+b_p2dx=3", "+b_fc=1", "+b_wbank=5", "+miso_acq_wbank=5"],
        "tx2": (3.0 / 16.0, -2.0, 62.0),
        "frames": 4,
        "extra_frames": 1,
        "need_change": True,
        "need_back": True,
        "keep_lock": True,
        "contiguous": True,
    },
}
# The second transmitter 92 samples late: its path lies at tap 276 of each
# 512-tap class job at 1K and Dx 3, inside the main region, so the window
# must stay on the first transmitter's path.
# miso_switch with the output ports held 40 % of the time and stalled for
# 6,000 cycles in every 16,000, so that the equalizer stops often between the
# two cells of a pair. cell_check: every data cell of the MISO frames against
# the receiver's own cell.
MISO_TESTS["miso_backpressure"] = dict(
    MISO_TESTS["miso_switch"],
    args=MISO_TESTS["miso_switch"]["args"] + ["+ready_pct=60", "+stall_every=16000",
                                              "+stall_len=6000"],
    cell_check=True)
# miso_switch with a run of eight continual pilots from carrier 400, so that
# the pair around it has its cells nine or more carriers apart in every
# symbol whose data cell before the run is an A cell
MISO_TESTS["miso_cp_run"] = dict(
    MISO_TESTS["miso_switch"],
    args=MISO_TESTS["miso_switch"]["args"] + ["+cp_run=400", "+cp_run_len=8"],
    cp_run=(400, 8),
    cell_check=True)
MISO_TESTS["miso_late_tx2"] = {
    "args": MISO_ARGS + ["+snr=25", "+wbank=1"],
    "tx2": (92.0 / 128.0, -2.0, 62.0),
    "frames": 2,
    "mer_model": {"p2": 0.2, "data": 0.2, "fc": 0.2},
    "keep_lock": True,
    "window": True,
}
# miso_switch at 25 dB with the first transmitter's two paths of
# cir_capture (0 dB and -6 dB at 20 samples) and the second transmitter's own
# path at delay 0, so the path at 0 adds in the even class and subtracts in
# the odd one, and the two classes differ in echo power. cir_miso: one-shot
# impulse-response captures of a SISO symbol, a MISO symbol and a SISO
# symbol after the MISO frames, each against the receiver's response of the
# same symbol, class by class, with the tolerances of cir_capture.
MISO_TESTS["cir_capture_miso"] = dict(
    MISO_TESTS["miso_switch"],
    args=["+snr=25", "+change_frame=4", "+back_frame=6", "+b_miso=1", "+b_dx=3", "+b_dy=4",
          "+b_p2dx=3", "+b_fc=1", "+b_wbank=5", "+miso_acq_wbank=5", "+echo_delay=20",
          "+echo_db=-6", "+echo_phase=62", "+cir_miso=1"],
    tx2=(0.0, -3.0, 120.0),
    cir_miso={"taps": 1, "power_db": 0.5})
TESTS.update(MISO_TESTS)


def miso_checks(spec, dut, tx_frames, figure, fail):
    """MISO frames delivered, and the L1 of a MISO P2 decoded as sent."""
    miso_frames = sorted(f for f, info in tx_frames.items() if info.get("miso"))
    delivered = sorted({key[0] for key, (stype, _) in dut.items() if key[0] in miso_frames})
    span = f"{miso_frames[0]} to {miso_frames[-1]}" if miso_frames else "none"
    figure(f"MISO frames sent {span}, with cells delivered {delivered}")
    if spec.get("need_back"):
        back = spec["back_frame"]
        after = [k for k in dut if k[0] >= back and dut[k][0] == 2]
        if not after:
            fail("no data symbol of a SISO frame after the return from MISO was delivered")
        if not any(spec["change_frame"] <= k[0] < back and dut[k][0] == 2 for k in dut):
            fail("no data symbol of a MISO frame was delivered")


# DVB-T channels: dvbt, 68-symbol frames with TPS and no P1; the guard comes
# from the name (_g4 for 1/4) or guard_div. The model is the float
# receiver's DVB-T path on the same samples.
DVBT_LDATA = {11: 68, 13: 68}
DVBT_TESTS = {
    "dvbt_awgn": {
        "args": ["+snr=25"],
        "frames": 1,
        "mer_model": {"dvbt": 0.2},
        "centre_span": 7,
    },
    "dvbt_mer_noiseless": {
        "args": ["+snr=200"],
        "frames": 1,
        "mer_min": {"dvbt": 40.0},
        "centre_span": 7,
    },
    "dvbt_echo": {
        "args": ["+snr=25", "+echo_db=0", "+echo_phase=62", "+wbank=5"],
        "guard_div": 8,
        "echo": ("half", 0),
        "frames": 1,
        "mer_model": {"dvbt": 0.2},
    },
    # alignment first written five positions late, then corrected while
    # locked; realign: the partial frame's figures
    "dvbt_talign_move": {
        "args": ["+snr=25", "+talign_wrong=5"],
        "frames": 1,
        "extra_frames": 3,
        "realign": True,
    },
    "dvbt_loss": {
        "args": ["+snr=25", "+loss_shift=5000", "+poll_gap=256"],
        "frames": 0,
        "loss": (4.0, 0.5),
        "loss_cfo": 2.0,
    },
}
for _spec in DVBT_TESTS.values():
    _spec["dvbt"] = True
    _spec["ldata"] = DVBT_LDATA
    _spec["args"] = _spec["args"] + ["+dvbt=1"]
# A static -6 dB echo 40 samples after the first path from the start, guard
# 64 at 2K, 40 dB. Until the first window request the window lies on the
# guard-interval peak, which an unequal pair places near the stronger path.
# symbol_check: every data symbol of the first locked frame on the cell port
# and every TPS symbol up to the end of that frame on the L1 port, those of
# the acquisition included (dump_acq), each against the float receiver's
# figure of the same sent symbol as in the T2 first-frame tests. The window
# offset of each symbol is read from the window trace (trace_woff).
DVBT_TESTS["dvbt_echo6db_first"] = dict(
    DVBT_TESTS["dvbt_awgn"],
    args=["+snr=40", "+echo_delay=40", "+echo_db=-6", "+echo_phase=62", "+wbank=2",
          "+trace_woff=1", "+dump_acq=1", "+dvbt=1"],
    mer_model={},
    symbol_check={"frames": 1, "tol": 6.0, "tps": True, "reference": "float receiver"})
TESTS.update(DVBT_TESTS)

# ---------------------------------------------------------------------------
# Port holds, P1 level steps and DVB-T alignment
# ---------------------------------------------------------------------------
# A port held from a chosen cell: vt_hold_port 1 (cell) or 2 (L1), the sent
# frame and symbol of the cell, the hold in symbol times and the ready
# percentage after it. Checks: hold_check, sent symbols that never left
# either port against the dropped jobs of the FFT status and the EV_OVERRUN
# count, with the discontinuity flag on the first symbol after each gap;
# decisions, every data cell without the CSI-invalid mark decides to the cell
# sent; symbol_mer, the least MER of every P2, data and closing symbol of the
# frames after the first delivered one; first_cell, the first cell-port symbol
# leaves after EV_LOCK as symbol 0 of a frame, and no cell-port symbol field
# lies past the frame; csi_snr, the mean CSI of the data cells within the
# tolerance of the channel SNR (a flat channel, where they are the same).
# The checked frames run from the one after the first with data on the cell
# port to the one before the last delivered, or from the first with
# check_first.
VT_MAX_FFT_8K = "NCH=1,MAX_FFT_LOG2=13"
VT_SHORT = {10: 5}
VT_TESTS = {
    # cell port held 17 symbol times from the middle of data symbol 12 of
    # frame 6, longer than the 16,384-sample ring of the 8K build
    "hold_ring_skip": {
        "args": ["+snr=40", "+vt_hold_port=1", "+vt_hold_frame=6", "+vt_hold_sym=20",
                 "+vt_hold_syms=17", "+vt_after_pct=50"],
        "guard_div": 16,
        "frames": 6,
        "hold_check": True,
    },
    # as hold_ring_skip with a hold of 15 symbol times (16,320 samples), a
    # little less than the ring
    "hold_ring_skip_short": {
        "args": ["+snr=40", "+vt_hold_port=1", "+vt_hold_frame=6", "+vt_hold_sym=20",
                 "+vt_hold_syms=15", "+vt_after_pct=50"],
        "guard_div": 16,
        "frames": 6,
        "hold_check": True,
    },
    # L1 port held 10 symbol times from the middle of P2 symbol 0
    "hold_p2_epoch": {
        "args": ["+snr=40", "+np2=2", "+fc=1", "+dy=2", "+vt_hold_port=2", "+vt_hold_frame=8",
                 "+vt_hold_sym=0", "+vt_hold_syms=10"],
        "guard_div": 16,
        "ldata": VT_SHORT,
        "frames": 8,
        "decisions": True,
    },
    # 6 dB level steps at the P1 of frames 8, 10 and 12 with the tuner gain
    # fixed, one path
    "p1_level_step": {
        "args": ["+snr=80", "+np2=2", "+vt_tuner_db=28", "+vt_level_db=-6",
                 "+vt_level_frame=8", "+vt_level_frames=2", "+vt_level_steps=3"],
        "guard_div": 16,
        "ldata": VT_SHORT,
        "frames": 10,
        "symbol_mer": 40.0,
    },
    # alignment written four positions late, then corrected 118,000 cycles
    # after the first cell of symbol 66 of the old numbering, which falls
    # between the requests of the first two symbols of the next old frame, so
    # that the frame cut after its first symbol leaves a partial frame at
    # positions 65 to 67, which holds no scattered pilot of phase 0; the
    # frames are checked from the first delivered one, the complete frame
    # after the partial one
    "dvbt_partial_epoch": {
        "args": ["+snr=45", "+talign_wrong=4", "+vt_realign_lo=66", "+vt_realign_hi=67",
                 "+vt_realign_delay=118000",
                 "+dvbt=1"],
        "dvbt": True,
        "ldata": DVBT_LDATA,
        "frames": 2,
        "extra_frames": 3,
        "realign": True,
        "decisions": True,
        "check_first": True,
    },
    # full configuration, CFG_LDATA 68, committed before RUN and again in the
    # acquisition table window
    "dvbt_early_cfg": {
        "args": ["+snr=25", "+vt_dvbt_early=1", "+dvbt=1"],
        "dvbt": True,
        "ldata": DVBT_LDATA,
        "frames": 2,
        "first_cell": True,
        "csi_snr": 0.5,
    },
}
TESTS.update(VT_TESTS)

# ---------------------------------------------------------------------------
# DVB-T alignment writes while locked
# ---------------------------------------------------------------------------
# agree: a C_TALIGN write that names a symbol numbered 30 to 39 at the
# position its tag gives, after which nothing may be dropped or flagged and
# the dropped-symbol count and EV_DISCONT stay put for a frame.
# realign_partial: whether the realigning write must leave a partial frame,
# so that a stimulus that lands elsewhere fails.
DVBT_ALIGN_TESTS = {
    "dvbt_talign_agree": {
        "args": ["+snr=25", "+talign_agree=1", "+dvbt=1"],
        "frames": 2,
        "extra_frames": 2,
        "agree": True,
    },
    # as dvbt_partial_epoch with the write three symbol times (277,200
    # cycles) later, between the requests of positions 67 and 0, so that the
    # next symbol starts a complete frame with no partial frame
    "dvbt_talign_pos0": {
        "args": ["+snr=25", "+talign_wrong=4", "+vt_realign_lo=66", "+vt_realign_hi=67",
                 "+vt_realign_delay=395200", "+dvbt=1"],
        "frames": 2,
        "extra_frames": 3,
        "realign": True,
        "realign_partial": False,
    },
}
for _spec in DVBT_ALIGN_TESTS.values():
    _spec["dvbt"] = True
    _spec["ldata"] = DVBT_LDATA
TESTS.update(DVBT_ALIGN_TESTS)


def read_blocks(path, prefix, count_index):
    """Header values and row fields of every block of a dump, in file order.

    A block is a header line that starts with prefix and holds integers, one
    of which (count_index) gives the number of rows that follow it.
    """
    blocks = []
    if not os.path.exists(path):
        return blocks
    with open(path) as handle:
        lines = handle.read().split("\n")
    i = 0
    while i < len(lines):
        if lines[i].startswith(prefix):
            v = [int(x) for x in lines[i].split()[1:]]
            rows = [lines[i + 1 + c].split() for c in range(v[count_index])]
            blocks.append((v, rows))
            i += 1 + v[count_index]
        else:
            i += 1
    return blocks


def load_dump_order(path):
    """Symbols of a port dump in the order they left.

    Each is ((frame, symbol), type, discont, cells, CSI, flags).
    """
    symbols = []
    for v, rows in read_blocks(path, "S ", 5):
        cells = np.array([complex(float(r[0]), float(r[1])) for r in rows])
        csi = np.array([float(r[2]) for r in rows])
        flags = np.array([int(r[3]) if len(r) > 3 else 0 for r in rows], dtype=int)
        symbols.append(((v[1], v[2]), v[3], v[4], cells, csi, flags))
    return symbols


def vt_load_dump(path):
    """Symbols of a port dump, (frame, symbol) -> (type, discont, cells, CSI, flags)."""
    return {key: (stype, discont, cells, csi, flags)
            for key, stype, discont, cells, csi, flags in load_dump_order(path)}


def vt_checks(spec, build, sim_text, figure, fail, model=None):
    """Checks of the port-hold, level-step and DVB-T alignment tests."""
    _, tx_symbols = bol_rx.load_tx(os.path.join(build, "tx_ch0.txt"))
    cells = vt_load_dump(os.path.join(build, "cells_ch0.txt"))
    l1 = vt_load_dump(os.path.join(build, "l1_ch0.txt"))
    dvbt = spec.get("dvbt")
    delivered = dict(cells)
    if not dvbt:
        delivered.update(l1)
    data_types = (bol_rx.STYPE_TDATA,) if dvbt else (2, 3)
    data_frames = sorted({key[0] for key, value in cells.items() if value[0] in data_types})
    if not data_frames:
        fail("no data symbol left the cell port")
        return
    # the first delivered frame may have started before lock, and the last
    # one may still be in the pipeline at the end
    first, last = data_frames[0], max(key[0] for key in delivered)
    if spec.get("check_first"):
        first -= 1
    figure(f"data frames delivered {data_frames[0]} to {data_frames[-1]}, frames {first + 1} to "
           f"{last - 1} checked")

    if spec.get("hold_check"):
        sent = sorted(key for key, (stype, _) in tx_symbols.items()
                      if first < key[0] < last and stype in (1, 2, 3))
        lost = [key for key in sent if key not in delivered]
        status = FFT_STATUS_LINE.search(sim_text)
        sched = SCHED_LINE.search(sim_text)
        if status is None or sched is None:
            fail("FFT status or scheduler event figures missing from the simulation log")
            return
        dropped = int(status.group(2))
        overrun, overrun_nets = int(sched.group(2)), int(sched.group(4))
        figure(f"sent symbols that never left {len(lost)} {lost[:12]}, dropped jobs {dropped}, "
               f"EV_OVERRUN {overrun} (counter) and {overrun_nets} (event net)")
        if len(lost) != dropped:
            fail(f"{len(lost)} sent symbols never left either port, {dropped} dropped jobs "
                 f"counted; every lost symbol must be a counted drop")
        if overrun != dropped or overrun_nets != dropped:
            fail(f"EV_OVERRUN counted {overrun} times ({overrun_nets} on the event net) for "
                 f"{dropped} dropped jobs and {len(lost)} lost symbols")
        unflagged = []
        for index, key in enumerate(sent):
            if key in delivered and index > 0 and sent[index - 1] not in delivered and \
                    not delivered[key][1]:
                unflagged.append(key)
        figure(f"first symbols after a gap without the discontinuity flag {unflagged}")
        if unflagged:
            fail(f"{len(unflagged)} symbols after a gap carry no discontinuity flag, first "
                 f"{unflagged[0]}")

    if spec.get("decisions"):
        points = {}
        for key, (stype, sent_cells) in tx_symbols.items():
            if stype in data_types and len(sent_cells):
                points.setdefault(stype, set()).update(np.round(sent_cells, 6).tolist())
        wrong_symbols = []
        checked = 0
        for key in sorted(cells):
            stype, _, got, csi, flags = cells[key]
            sent = tx_symbols.get(key)
            if stype not in data_types or not first < key[0] < last or sent is None or \
                    len(sent[1]) != len(got):
                continue
            valid = (flags & 1) == 0
            grid = np.array(sorted(points[stype], key=lambda z: (z.real, z.imag)))
            near = grid[np.argmin(np.abs(got[valid, None] - grid[None, :]), axis=1)]
            wrong = int(np.sum(np.abs(near - sent[1][valid]) > 1e-4))
            checked += 1
            if wrong:
                power = float(np.sum(np.abs(sent[1]) ** 2))
                error = float(np.sum(np.abs(got - sent[1]) ** 2))
                wrong_symbols.append((key, wrong, int(np.sum(valid)), mer_of([(power, error)]),
                                      10 * np.log10(max(float(np.mean(csi[valid])), 1e-30))
                                      if np.any(valid) else None))
        figure(f"data symbols checked cell by cell {checked}, with wrong unmarked cells "
               f"{len(wrong_symbols)}")
        for key, wrong, valid, mer, csi_db in wrong_symbols[:8]:
            figure(f"symbol f{key[0]} s{key[1]}: {wrong} of {valid} unmarked cells decide wrong, "
                   f"MER {mer:.2f} dB, mean CSI {csi_db if csi_db is None else round(csi_db, 2)} dB")
        if not checked:
            fail("no data symbol to check cell by cell")
        elif wrong_symbols:
            fail(f"{len(wrong_symbols)} data symbols carry unmarked cells that decide wrong, "
                 f"first f{wrong_symbols[0][0][0]} s{wrong_symbols[0][0][1]}")

    if spec.get("symbol_mer") is not None:
        floor = spec["symbol_mer"]
        worst = []
        for key in sorted(delivered):
            stype, _, got, _, _ = delivered[key]
            sent = tx_symbols.get(key)
            if not first < key[0] < last or sent is None or len(sent[1]) != len(got):
                continue
            power = float(np.sum(np.abs(sent[1]) ** 2))
            error = float(np.sum(np.abs(got - sent[1]) ** 2))
            worst.append((mer_of([(power, error)]), key, stype))
        # lowest symbol of each frame beside the receiver's P1 timing error
        # of that frame, where a frame timing step shows
        if model is not None:
            tx_frames, _ = bol_rx.load_tx(os.path.join(build, "tx_ch0.txt"))
            fefs = bol_rx.load_fef(os.path.join(build, "tx_ch0.txt"))
            timing = {}
            for det in model.get("p1", []):
                sent = expected_p1(spec, tx_frames, fefs, det["tx_start"])
                if sent is not None and sent["kind"] == "frame":
                    timing[sent["number"]] = sent["error"]
            for frame in sorted({w[1][0] for w in worst}):
                lowest = min(w for w in worst if w[1][0] == frame)
                figure(f"frame {frame}: receiver P1 timing error {timing.get(frame)}, lowest "
                       f"symbol s{lowest[1][1]} {lowest[0]:.2f} dB")
        worst.sort()
        low = [w for w in worst if w[0] < floor]
        figure(f"symbols checked {len(worst)}, below {floor:.1f} dB {len(low)}, lowest "
               + ", ".join(f"f{k[0]} s{k[1]} type {t} {m:.2f} dB" for m, k, t in worst[:6]))
        if not worst:
            fail("no symbol to measure")
        elif low:
            fail(f"{len(low)} symbols below the {floor:.1f} dB MER target, lowest "
                 f"{low[0][0]:.2f} dB at f{low[0][1][0]} s{low[0][1][1]}")

    if spec.get("first_cell"):
        found = find(r"FIGURE \S+ ch0 first cell-port symbol f(\d+) s(\d+) type (\d+) discont "
                     r"(\d+) at cycle (\d+), first EV_LOCK at cycle (-?\d+)", sim_text)
        outside = find(r"FIGURE \S+ ch0 cell-port symbols with a symbol field past the frame "
                       r"(\d+)", sim_text)
        if found is None or outside is None:
            fail("first cell-port symbol figures missing from the simulation log")
        else:
            frm, sym, stype, disc, at, lock = (int(v) for v in found)
            figure(f"first cell-port symbol f{frm} s{sym} type {stype} discont {disc} at cycle "
                   f"{at}, EV_LOCK at cycle {lock}; symbol fields past the frame {outside}")
            if lock < 0 or at < lock:
                fail(f"a cell left the cell port at cycle {at}, before EV_LOCK (cycle {lock})")
            if sym != 0:
                fail(f"the first cell-port symbol is f{frm} s{sym}, not symbol 0 of an aligned "
                     f"frame")
            if int(outside):
                fail(f"{outside} cell-port symbols carry a symbol field past the frame")

    if spec.get("csi_snr") is not None:
        snr = plus_value(spec, "snr")
        values = [csi[(flags & 1) == 0] for key, (stype, _, _, csi, flags) in cells.items()
                  if stype in data_types and first < key[0] < last]
        values = np.concatenate(values) if values else np.zeros(0)
        pairs = []
        for key, (stype, _, got, _, _) in cells.items():
            sent = tx_symbols.get(key)
            if stype in data_types and first < key[0] < last and sent is not None and \
                    len(sent[1]) == len(got):
                pairs.append((float(np.sum(np.abs(sent[1]) ** 2)),
                              float(np.sum(np.abs(got - sent[1]) ** 2))))
        if not len(values):
            fail("no data cell with a valid CSI")
        else:
            csi_db = 10 * np.log10(max(float(np.mean(values)), 1e-30))
            figure(f"mean CSI of the data cells {csi_db:.2f} dB over {len(values)} cells, channel "
                   f"SNR {snr:.1f} dB, MER of the same symbols {mer_of(pairs):.2f} dB")
            if abs(csi_db - snr) > spec["csi_snr"]:
                fail(f"mean CSI {csi_db - snr:+.2f} dB from the channel SNR, target within "
                     f"{spec['csi_snr']:.1f} dB")

# The window check takes the P1 timing of the block to be that of the float
# receiver, whose detector follows the same centre rule. It adds the spread of
# the receiver's P1 timing over the frames and one sample of impulse-response
# resolution to the tolerance. Firmware sets the advance to half the guard.
WINDOW_ADVANCE_DIV = 2

# Wiener bank b fits a uniform profile (b + 1) N / 32 samples wide, centred on
# the window advance. The pilot columns after time interpolation lie Dx
# carriers apart, which aliases delays beyond N / (2 Dx) on either side. The
# P2 symbols take the next bank, so at Dx 6 (sizes up to 16K here) bank 3 is
# the widest whose P2 bank still fits, and at Dx 3 (32K) bank 6.
ECHO_WBANK = {10: 3, 11: 3, 12: 3, 13: 3, 14: 3, 15: 6}
P1_OFFSET_TOL = 0.1


def plus_value(spec, name, default=0.0):
    for arg in spec["args"]:
        if arg.startswith(f"+{name}="):
            return float(arg.split("=", 1)[1])
    return default


def resolve(spec, log2n):
    """Settings that depend on the FFT size, turned into plusargs."""
    n = 1 << log2n
    if spec.get("dvbt"):
        suffix = re.search(r"_g(4|8|16|32)$", spec["name"])
        if suffix:
            spec["guard_div"] = int(suffix.group(1))
        spec.setdefault("guard_div", 32)
        if "loss_cfo" in spec:
            spec["loss_cfo_p1"] = spec["loss_cfo"] * 1024.0 / n
    guard = n // spec.get("guard_div", 8)
    spec["args"] = list(spec["args"])
    # The testbench's default spacing at 32K is Dx 3, Dy 4 (pattern 1), so a
    # test that keeps the default expects that pattern's list there.
    if spec.get("cp_lists") == [2] and log2n == 15:
        spec["cp_lists"] = [1]
    change_at = spec.get("change_frame_at", {}).get(log2n)
    if change_at is not None:
        spec["args"] = [arg for arg in spec["args"] if not arg.startswith("+change_frame=")]
        spec["args"].append(f"+change_frame={change_at}")
        spec["change_frame"] = change_at
    if "guard_div" in spec:
        spec["args"].append(f"+guard={guard}")
    if "echo" in spec:
        kind, value = spec["echo"][:2]
        if kind == "guard":
            delay = guard + value
        elif kind == "half":
            delay = guard // 2 + value
        else:
            delay = -min(int(round(-value * guard)), spec["echo"][2])
        spec["args"].append(f"+echo_delay={delay}")
    if "cfo_p1" in spec:
        spec["args"].append(f"+cfo={spec['cfo_p1'] * n / 1024.0}")
    if spec.get("wbank") == "echo":
        spec["args"].append(f"+wbank={ECHO_WBANK.get(log2n, 3)}")
    if "tx2" in spec:
        where, gain_db, phase = spec["tx2"]
        spec["args"] += [f"+tx2_delay={int(round(where * guard))}", f"+tx2_db={gain_db}",
                         f"+tx2_phase={phase}"]
    spec["guard"] = guard
    spec["n"] = n
    spec["cfo"] = plus_value(spec, "cfo")
    spec["sro_ppm"] = plus_value(spec, "sro_ppm")
    spec["echo_delay"] = int(plus_value(spec, "echo_delay"))
    spec["echo_on"] = plus_value(spec, "echo_db", -300.0) > -200.0
    spec["offset_p1"] = spec["cfo"] * 1024.0 / n
    ldata = spec.get("ldata", {}).get(log2n, LDATA[log2n])
    frame_ms = frame_samples(log2n, spec.get("guard_div", 8), ldata) / bol_rx.ELEM_RATE * 1e3
    if spec.get("dvbt"):
        frame_ms = ldata * (n + guard) / bol_rx.ELEM_RATE * 1e3
    spec["frame_ms"] = frame_ms
    if spec.get("loss"):
        at, length = spec["loss"]
        spec["args"] += [f"+loss_at_ms={at * frame_ms:.4f}", f"+loss_ms={length * frame_ms:.4f}"]
        spec["loss_start"] = at * frame_ms * 1.0e-3 * bol_rx.ELEM_RATE
        spec["loss_end"] = (at + length) * frame_ms * 1.0e-3 * bol_rx.ELEM_RATE
        spec["loss_shift"] = int(plus_value(spec, "loss_shift"))
        spec["offset_p1_after"] = spec.get("loss_cfo_p1", 0.0)
        spec["args"].append(f"+loss_cfo={spec['offset_p1_after'] * n / 1024.0}")
        spec["extra_frames"] = spec.get("extra_frames", 0) + int(np.ceil(at + length))
    if spec.get("cfo_step"):
        at, delta = spec["cfo_step"]
        spec["args"] += [f"+cfo_step_at_ms={at * frame_ms:.4f}", f"+cfo_step={delta}"]
        spec["step_sample"] = at * frame_ms * 1.0e-3 * bol_rx.ELEM_RATE
        spec["offset_p1_after_step"] = spec["offset_p1"] + delta * 1024.0 / n
    spec["sro_ppm_end"] = spec["sro_ppm"]
    if spec.get("sro_change"):
        at, length, ppm = spec["sro_change"]
        spec["args"] += [f"+sro_change_at_ms={at * frame_ms:.4f}",
                         f"+sro_change_ms={length * frame_ms:.4f}", f"+sro_to_ppm={ppm}"]
        spec["sro_ppm_end"] = ppm
    if spec.get("hold"):
        at, length = spec["hold"]
        spec["args"] += [f"+hold_at_ms={at * frame_ms:.4f}", f"+hold_ms={length * frame_ms:.4f}"]
    if spec.get("fef"):
        fef_len = plus_value(spec, "fef_len")
        spec["extra_frames"] = spec.get("extra_frames", 0) + int(np.ceil(
            (spec["frames"] + 8) / plus_value(spec, "fef_int", 1) * fef_len /
            frame_samples(log2n, spec.get("guard_div", 8), ldata)))


def parse_fft(text):
    text = str(text).upper()
    if text.endswith("K"):
        return int(text[:-1]).bit_length() + 9
    value = int(text)
    return value.bit_length() - 1 if value > 16 else value


def base_name(name, table):
    if name in table:
        return name
    return re.sub(r"_(1|2|4|8|16|32)k(_[a-z0-9_]+)?$", "", name)


def frame_samples(log2n, guard_div=8, ldata=16):
    n = 1 << log2n
    np2 = {10: 8, 11: 8, 12: 4, 13: 2, 14: 1, 15: 1}[log2n]
    return 2048 + (np2 + ldata) * (n + n // guard_div)


# ---------------------------------------------------------------------------
# Builds and the testbench cache
# ---------------------------------------------------------------------------
def parse_build(text):
    """NCH=1,MAX_FFT_LOG2=13 as in the Makefile's BUILDS; default is empty."""
    params = {}
    if text and text != "default":
        for item in text.split(","):
            name, _, value = item.partition("=")
            if name not in BUILD_PARAMS or not value.isdigit():
                sys.exit(f"unknown build parameter {item}")
            params[name] = int(value)
    return params


def build_defines(params):
    return [f"-D{BUILD_PARAMS[name]}={value}" for name, value in sorted(params.items())]


def source_files(lists):
    """Every file the lists name, with every file of their include folders."""
    files = []
    incdirs = []

    def walk(path):
        with open(os.path.join(ROOT, path)) as handle:
            words = handle.read().split()
        i = 0
        while i < len(words):
            word = words[i]
            if word in ("-f", "-F"):
                walk(words[i + 1])
                i += 1
            elif word.startswith("+incdir+"):
                incdirs.extend(word[len("+incdir+"):].split("+"))
            elif not word.startswith(("-", "+", "//", "#")):
                files.append(word)
            i += 1

    for path in lists:
        files.append(path)
        walk(path)
    for folder in incdirs:
        files.extend(os.path.relpath(p, ROOT)
                     for p in glob.glob(os.path.join(ROOT, folder, "*")) if os.path.isfile(p))
    return sorted(set(files))


def build_key(mode, top, options):
    digest = hashlib.sha256()
    describe = subprocess.run(["tools/sim", "--describe"] + sim_flags(mode), cwd=ROOT,
                              check=True, stdout=subprocess.PIPE).stdout
    digest.update(describe)
    digest.update(" ".join([top] + options).encode())
    for path in source_files([DUT_LIST, TB_LIST]) + ["tools/sim"]:
        digest.update(path.encode() + b"\0")
        with open(os.path.join(ROOT, path), "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()[:16]


def sim_flags(mode):
    return {"compiled": ["--compiled"], "verilator": ["--verilator"], "default": []}[mode]


# ---------------------------------------------------------------------------
# Simulation
# ---------------------------------------------------------------------------
def prepared_tables(tables):
    """Table images, made once for each content of their generators.

    The images do not depend on the test, so every test copies those of the
    cache, and a test at another elementary rate then rewrites its channel
    filter in its own copy.
    """
    digest = hashlib.sha256()
    for path in ("dv/model/bol_tb_prep.py", "dv/model/bol_tables.py"):
        with open(os.path.join(ROOT, path), "rb") as handle:
            digest.update(handle.read())
    cached = os.path.join(CACHE_DIR, f"tables_{digest.hexdigest()[:16]}")
    if not os.path.isdir(cached):
        staging = f"{cached}.{os.getpid()}"
        subprocess.run([sys.executable, "dv/model/bol_tb_prep.py", "--out", staging], cwd=ROOT,
                       check=True)
        try:
            os.rename(staging, cached)
        except OSError:
            shutil.rmtree(staging, ignore_errors=True)
    shutil.rmtree(tables, ignore_errors=True)
    shutil.copytree(cached, tables)


def simulate(build, log2n, seed, spec, mode, params):
    tables = os.path.join(build, "tables")
    prepared_tables(tables)
    rate = spec.get("elem_rate", bol_rx.ELEM_RATE)
    if rate != bol_rx.ELEM_RATE:
        write_channel_filter(tables, rate)
    ldata = spec.get("ldata", {}).get(log2n, LDATA[log2n])
    frames_total = 4 if spec.get("acq_only") else 5 + spec["frames"] + 3
    frames_total += spec.get("extra_frames", 0)
    longest = max([(log2n, ldata)] + [(c["fft"], c["ldata"]) for c in spec.get("channels", [])])
    cycles = int(frames_total * frame_samples(longest[0], spec.get("guard_div", 8), longest[1])
                 * CORE_RATE / rate)
    if spec.get("dvbt"):
        # guard search, TPS over up to two frames, alignment, the frames to check
        frame = ldata * ((1 << log2n) + (1 << log2n) // spec["guard_div"])
        cycles = int((4 + spec["frames"] + spec.get("extra_frames", 0)) * frame * CORE_RATE / rate)
    if spec.get("max_cycles"):
        cycles = min(cycles, spec["max_cycles"])
    plus = [f"+tables={tables}", f"+out={build}", f"+test={spec['name']}", f"+seed={seed}",
            f"+fft={log2n}", f"+ldata={ldata}", f"+frames={spec['frames']}",
            f"+max_cycles={cycles}", f"+dc={FRONTEND['dc']}",
            f"+iq_gain_db={FRONTEND['iq_gain_db']}", f"+iq_phase_deg={FRONTEND['iq_phase_deg']}"]
    if not any(arg.startswith("+fw_l1_ready=") for arg in spec["args"]):
        plus.append("+fw_l1_ready=1")
    if rate != bol_rx.ELEM_RATE:
        plus.append(f"+elem_rate={rate}")
    channels = spec.get("channels", [])
    if channels:
        plus.append(f"+channels={len(channels) + 1}")
    for index, chan in enumerate(channels, 1):
        plus += [f"+ch{index}_fft={chan['fft']}", f"+ch{index}_ldata={chan['ldata']}",
                 f"+ch{index}_seed={chan['seed']}", f"+ch{index}_cfo={chan.get('cfo', 0.0)}"]
    plus += spec["args"]

    # random initial state needs the default simulator's start-state option
    if spec.get("random_init") and mode == "compiled":
        mode = "default"
    defines = build_defines(params)
    cmd = ["tools/sim"] + sim_flags(mode) + ["--top", "bol_tb"]
    if mode == "default":
        cmd += ["--build", build]
    else:
        key = build_key(mode, "bol_tb", defines)
        cmd += ["--reuse", "--build", os.path.join(CACHE_DIR, f"{mode}_{key}")]
    if mode != "default":
        cmd.append("--keep-going")
    if spec.get("random_init"):
        cmd[1:1] = ["--random-init", str(seed)]
    cmd += defines + ["-f", DUT_LIST, "-f", TB_LIST] + plus
    env = dict(os.environ, SEED=str(seed))
    start = time.time()
    cpu_start = child_cpu()
    with open(os.path.join(build, "sim.log"), "w") as log:
        log.write("# " + " ".join(cmd) + "\n")
        log.flush()
        proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, env=env)
    elapsed = (time.time() - start, child_cpu() - cpu_start)
    with open(os.path.join(build, "sim.log")) as log:
        text = log.read()
    return proc.returncode, text, elapsed


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def write_channel_filter(tables, rate):
    """Channel filter of the resampler for another elementary rate."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    import bol_tb_prep  # noqa: E402
    edge = rate * 27841 / 32768 / 2 + 50.0e3
    taps = bol_tb_prep.channel_filter(pass_edge=edge, stop_edge=rate - edge)
    bol_tables.write_hex(os.path.join(tables, "chfilt.hex"), bol_tb_prep.chfilt_words(taps))


# ---------------------------------------------------------------------------
# Output cells
# ---------------------------------------------------------------------------
def read_cell_dump(path, cell):
    """Symbols of a cell dump, (frame, symbol) -> (type, cells), each cell
    made by cell() from its fields."""
    symbols = {}
    if not os.path.exists(path):
        return symbols
    with open(path) as handle:
        lines = handle.read().split("\n")
    i = 0
    while i < len(lines):
        if lines[i].startswith("S "):
            v = [int(x) for x in lines[i].split()[1:]]
            count = v[5]
            rows = [lines[i + 1 + c].split() for c in range(count)]
            symbols[(v[1], v[2])] = (v[3], [cell(r) for r in rows])
            i += 1 + count
        else:
            i += 1
    return symbols


def load_cells(path):
    return read_cell_dump(path, lambda r: complex(float(r[0]), float(r[1])))


def mer_of(pairs):
    sig = sum(s for s, _ in pairs)
    err = sum(e for _, e in pairs)
    return 99.0 if err <= 0 else 10.0 * np.log10(sig / err)


# ---------------------------------------------------------------------------
# Comparison
# ---------------------------------------------------------------------------
SCHED_LINE = re.compile(r"FIGURE \S+ ch(\d+) scheduler events: (\d+) overrun, (\d+) deadline "
                        r"\(counters\), (\d+) and (\d+) on the event nets")
FFT_STATUS_LINE = re.compile(r"FIGURE \S+ FFT status: (\d+) late jobs, (\d+) dropped jobs")


CP_LIST_LINE = re.compile(r"fw ch0: continual pilots of pattern (\d+) \((\d+)\) in bank (\d) "
                          r"at cycle (\d+)")
L1_LINE = re.compile(r"fw ch0: L1 decoded at cycle (\d+)")
LOCK_LINE = re.compile(r"fw ch0: lock at cycle (\d+)")


def check_cp_lists(spec, sim_text):
    """Acquisition on the P2 pilots alone, and the list of each pilot pattern.

    No continual-pilot list may be written before L1 is decoded, so the lock
    shows that acquisition ran with the P2 flags alone. Each pilot pattern in
    cp_lists must then be loaded in order, each into a bank other than the
    previous one, as the change at a frame start needs.
    """
    failures, figures = [], []
    loads = [tuple(int(v) for v in m.groups()) for m in CP_LIST_LINE.finditer(sim_text)]
    l1 = L1_LINE.search(sim_text)
    lock = LOCK_LINE.search(sim_text)
    if not l1 or not lock:
        return ["ch0: no L1 decode or no lock in the log"], figures
    early = [load for load in loads if load[3] < int(l1.group(1))]
    if early:
        failures.append(f"ch0: continual-pilot list written at cycle {early[0][3]}, before L1")
    patterns = []
    for pattern, _, bank, _ in loads:
        if not patterns or patterns[-1][0] != pattern:
            patterns.append((pattern, bank))
    if [p for p, _ in patterns] != spec["cp_lists"]:
        failures.append(f"ch0: lists of patterns {[p for p, _ in patterns]} loaded, "
                        f"expected {spec['cp_lists']}")
    if any(a[1] == b[1] for a, b in zip(patterns, patterns[1:])):
        failures.append("ch0: a new list was written into the bank of the previous one")
    figures.append(f"FIGURE ch0 acquisition without a continual-pilot list, lock at cycle "
                   f"{lock.group(1)}; lists loaded (pattern, count, bank, cycle): {loads}")
    return failures, figures


PROBE_CELLS_LINE = re.compile(r"^FIGURE \S+ ch(\d+) window probe cells (\d+) in (\d+) symbols on "
                              r"the cell port, (\d+) in (\d+) symbols on the L1 port$", re.M)


def check_log(spec, sim_text, channels):
    """Testbench verdict, and the scheduler events where the test asks."""
    failures = []
    figures = [line for line in sim_text.splitlines() if line.startswith("FIGURE")]
    if spec.get("cp_lists"):
        more_failures, more_figures = check_cp_lists(spec, sim_text)
        failures += more_failures
        figures += more_figures
    if "TB CHECKS PASSED" not in sim_text:
        failures.append("testbench checks failed or did not finish (see sim.log)")
    # A window probe is transformed for its impulse response only, and none of
    # its cells may leave a port. The scoreboard fails them as well.
    probes = PROBE_CELLS_LINE.findall(sim_text)
    if "TB CHECKS" in sim_text and not plus_value(spec, "tx_only") and len(probes) < channels:
        failures.append(f"window probe counts for {len(probes)} of {channels} channels in the log")
    for ch, cell_count, _, l1_count, _ in probes:
        if int(cell_count) or int(l1_count):
            failures.append(f"ch{ch}: window probe cells left the ports, {cell_count} on the cell "
                            f"port and {l1_count} on the L1 port")
    errors = [ln for ln in sim_text.splitlines() if ln.startswith(("ERROR", "FATAL"))]
    if errors:
        failures.append(f"{len(errors)} error lines in the simulation log, first: "
                        f"{errors[0][:160]}")
    if spec.get("sched_check"):
        seen = {}
        for match in SCHED_LINE.finditer(sim_text):
            seen[int(match.group(1))] = [int(match.group(k)) for k in range(2, 6)]
        for ch in range(channels):
            if ch not in seen:
                failures.append(f"ch{ch}: no scheduler event figures in the log")
            elif any(seen[ch]):
                failures.append(f"ch{ch}: scheduler events, overrun {seen[ch][0]} and deadline "
                                f"{seen[ch][1]} counted, {seen[ch][2]} and {seen[ch][3]} on "
                                f"the event nets; none allowed")
        status = FFT_STATUS_LINE.search(sim_text)
        if not status:
            failures.append("no FFT status figure in the log")
        elif int(status.group(1)) or int(status.group(2)):
            failures.append(f"FFT status counts {status.group(1)} late and {status.group(2)} "
                            f"dropped jobs; none allowed")
    return failures, figures


def compare(name, build, spec, ch, model, sim_text):
    failures = []
    figures = []
    label_ch = f"ch{ch} " if spec.get("channels") else ""
    if (spec if ch == 0 else spec["channels"][ch - 1]).get("dvbt"):
        compare_dvbt(name, build, spec, ch, model, sim_text, label_ch, failures, figures)
        return failures, figures

    def figure(text):
        figures.append(f"FIGURE {name} {label_ch}{text}")

    def fail(text):
        failures.append(label_ch + text)

    # the model against the transmitted truth
    tx_frames, tx_symbols = bol_rx.load_tx(os.path.join(build, f"tx_ch{ch}.txt"))
    truth = tx_frames[min(tx_frames)] if tx_frames else None
    if "error" in model or truth is None:
        fail(f"model: {model.get('error', 'no transmitted frames')}")
        return failures, figures
    s2 = bol_tables.s2_for_log2(truth["log2n"])
    fefs = bol_rx.load_fef(os.path.join(build, f"tx_ch{ch}.txt"))
    timing = []
    for det in model["p1"]:
        sent = expected_p1(spec, tx_frames, fefs, det["tx_start"])
        label = "-" if sent is None else f"{sent['kind']} {sent['number']}"
        err = None if sent is None else sent["error"]
        figure(f"model P1 {label} timing error {err} samples, "
               f"S1 {det['s1']} S2 {det['s2']} int {det['int']} frac {det['frac']:+.4f}")
        if det.get("gate") == "missed":
            figure(f"model P1 at {det['tx_start']:.0f} lies outside the lock gate, the frame "
                   f"runs from the flywheel")
        garbled = sent is not None and sent["kind"] == "frame" and \
            sent["number"] == int(plus_value(spec, "garble_t2_p1", -1))
        if garbled:
            figure(f"model P1 of frame {sent['number']} is the garbled one, not checked")
        elif sent is None or det["s1"] != sent["s1"] or \
                (det["s2"] >> 1) != (sent.get("s2", s2) >> 1) or \
                abs(det["int"] + det["frac"] - sent["offset"]) > P1_OFFSET_TOL:
            fail(f"model P1 decode at {det['tx_start']:.0f} disagrees with the transmitter")
        elif sent["kind"] == "frame":
            timing.append(err)
    spec["model_timing"] = timing
    if model.get("log2n") != truth["log2n"] or model.get("guard") != truth["guard"]:
        fail(f"model FFT 2^{model.get('log2n')} guard {model.get('guard')} against sent "
             f"2^{truth['log2n']} guard {truth['guard']}")
    figure(f"model FFT {1 << model.get('log2n', 0)} guard {model.get('guard')} "
           f"offset {model.get('offset_carriers', 0):+.4f} carriers")
    l1 = model.get("l1", {})
    for key in ("log2n", "guard", "dx", "dy", "p2dx", "np2", "ldata", "fc", "constel", "miso"):
        if l1.get(key) != truth[key]:
            fail(f"model L1 field {key} {l1.get(key)} against sent {truth[key]}")

    # DUT against the transmitted cells and the model on the same symbols
    dut = {}
    dut.update(load_cells(os.path.join(build, f"cells_ch{ch}.txt")))
    dut.update(load_cells(os.path.join(build, f"l1_ch{ch}.txt")))
    per_type_dut = {}
    per_type_model = {}
    per_type_dut_all = {}
    for key, (stype, cells) in dut.items():
        sent = tx_symbols.get(key)
        if sent is None or len(sent[1]) != len(cells):
            continue
        c = np.array(cells)
        s = float(np.sum(np.abs(sent[1]) ** 2))
        e = float(np.sum(np.abs(c - sent[1]) ** 2))
        per_type_dut_all.setdefault(stype, []).append((s, e))
        ref = model.get("per_symbol", {}).get(f"{key[0]}:{key[1]}")
        if ref is not None:
            per_type_dut.setdefault(stype, []).append((s, e))
            per_type_model.setdefault(stype, []).append((ref[1], ref[2]))
    for stype in sorted(set(per_type_dut_all) | set(per_type_model)):
        label = STYPE_NAME.get(stype, str(stype))
        dut_all = mer_of(per_type_dut_all.get(stype, []))
        figure(f"DUT MER {label} {dut_all:.2f} dB over {len(per_type_dut_all.get(stype, []))} "
               f"symbols")
        if stype in per_type_dut:
            dut_mer = mer_of(per_type_dut[stype])
            model_mer = mer_of(per_type_model[stype])
            figure(f"MER {label} DUT {dut_mer:.2f} dB, model {model_mer:.2f} dB, difference "
                   f"{dut_mer - model_mer:+.2f} dB over {len(per_type_dut[stype])} common symbols")
    # first delivered frame alone, before any later loss
    frames = sorted({key[0] for key in dut})
    if frames:
        first = frames[0]
        for stype in sorted({dut[k][0] for k in dut if k[0] == first}):
            pairs_dut = []
            pairs_model = []
            for key, (st, cells) in dut.items():
                sent = tx_symbols.get(key)
                if key[0] != first or st != stype or sent is None or len(sent[1]) != len(cells):
                    continue
                c = np.array(cells)
                pairs_dut.append((float(np.sum(np.abs(sent[1]) ** 2)),
                                  float(np.sum(np.abs(c - sent[1]) ** 2))))
                ref = model.get("per_symbol", {}).get(f"{key[0]}:{key[1]}")
                if ref is not None:
                    pairs_model.append((ref[1], ref[2]))
            label = STYPE_NAME.get(stype, str(stype))
            text = f"first frame {first} MER {label} DUT {mer_of(pairs_dut):.2f} dB"
            if pairs_model:
                text += f", model {mer_of(pairs_model):.2f} dB"
            figure(text + f" over {len(pairs_dut)} symbols")

    # centre carriers apart from the rest, where DC removal leaves its error
    if spec.get("centre_span") is not None and l1:
        frame = bol_rx.Frame(l1["log2n"], l1["guard"], l1["dx"], l1["dy"], l1["p2dx"], l1["np2"],
                             l1["ldata"], l1["fc"], l1.get("ext", False))
        centre = frame.ktot // 2
        span = spec["centre_span"]
        parts = {}
        for key, (stype, cells) in dut.items():
            sent = tx_symbols.get(key)
            if sent is None or len(sent[1]) != len(cells):
                continue
            carriers = np.nonzero(frame.classes(key[1]) == bol_rx.CLS_DATA)[0]
            if len(carriers) != len(cells):
                continue
            near = np.abs(carriers - centre) <= span
            power = np.abs(sent[1]) ** 2
            error = np.abs(np.array(cells) - sent[1]) ** 2
            for where, mask in (("centre", near), ("other", ~near)):
                parts.setdefault((stype, where), []).append(
                    (float(np.sum(power[mask])), float(np.sum(error[mask]))))
        for stype in sorted({k[0] for k in parts}):
            label = STYPE_NAME.get(stype, str(stype))
            figure(f"DUT MER {label} carriers {centre - span} to {centre + span} "
                   f"{mer_of(parts.get((stype, 'centre'), [])):.2f} dB, other carriers "
                   f"{mer_of(parts.get((stype, 'other'), [])):.2f} dB")

    # stage errors at the accuracy taps
    if spec.get("taps") and ch == 0:
        for text in taps.compare(build, model, dut, tx_symbols, spec.get("centre_span", 7),
                                 figure):
            fail(text)

    for label, floor in spec.get("mer_min", {}).items():
        stype = {v: k for k, v in STYPE_NAME.items()}[label]
        got = mer_of(per_type_dut_all.get(stype, []))
        if not per_type_dut_all.get(stype):
            fail(f"no {label} symbols to measure MER on")
        elif got < floor:
            fail(f"{label} MER {got:.2f} dB below the {floor:.1f} dB target")
    for label, tol in spec.get("mer_model", {}).items():
        stype = {v: k for k, v in STYPE_NAME.items()}[label]
        if not per_type_dut.get(stype):
            fail(f"no {label} symbols common to the DUT and the model")
            continue
        diff = mer_of(per_type_dut[stype]) - mer_of(per_type_model[stype])
        if diff < -tol:
            fail(f"{label} MER {-diff:.2f} dB below the model, target within {tol:.1f} dB")
    if spec.get("need_change"):
        after = [k for k in dut if k[0] >= spec["change_frame"] and dut[k][0] == 2]
        if not after:
            fail("no data symbol of a frame after the configuration change was delivered")
    if base_name(spec["name"], TESTS) in MISO_TESTS:
        miso_checks(spec, dut, tx_frames, figure, fail)
    if ch == 0 and base_name(spec["name"], TESTS) not in ORIGINAL | set(SCALE_TESTS):
        compare_sync(spec, sim_text, model, dut, tx_frames, fefs, per_type_dut, per_type_model,
                     figure, fail)
    if ch == 0 and spec.get("cir"):
        compare_cir(spec, build, truth, model, figure, fail)
    if ch == 0 and spec.get("cir_miso"):
        compare_cir_miso(spec, build, model, tx_frames, figure, fail)
    if ch == 0 and spec.get("con"):
        compare_con(build, truth, figure, fail)
    if ch == 0 and spec.get("irq"):
        compare_irq(spec, sim_text, figure, fail)
    if ch == 0 and spec.get("l1_exact"):
        compare_l1(sim_text, figure, fail)
    if ch == 0 and base_name(spec["name"], TESTS) in PROBE_TESTS:
        probe_checks(spec, sim_text, model, dut, tx_symbols, figure, fail)
    if ch == 0 and base_name(spec["name"], TESTS) in VT_TESTS:
        vt_checks(spec, build, sim_text, figure, fail, model)
    if ch == 0 and spec.get("symbol_check"):
        compare_symbols(spec, build, model, tx_symbols, tx_frames, figure, fail)
    if ch == 0 and spec.get("gi_bound"):
        compare_gi_bound(spec, sim_text, fefs, figure, fail)
    return failures, figures


def path_weights(spec, info, symbol):
    """Power of the sent two-path channel at the data carriers of a symbol.

    The error of an equalized cell is the error at the channel output divided
    by this power, so on a 0 dB pair the few cells beside a notch hold most of
    a symbol's error whatever the window. Weighted by it, the MER is that of
    the channel output, where a path outside the guard shows as interference
    across the band.
    """
    frame = bol_rx.Frame(info["log2n"], info["guard"], info["dx"], info["dy"], info["p2dx"],
                         info["np2"], info["ldata"], info["fc"])
    carriers = np.nonzero(frame.classes(symbol) == bol_rx.CLS_DATA)[0]
    centre = (frame.ktot - 1) // 2
    gain = 10.0 ** (plus_value(spec, "echo_db") / 20.0)
    phase = np.radians(plus_value(spec, "echo_phase", 62.0))
    response = 1.0 + gain * np.exp(1j * (phase - 2.0 * np.pi * (carriers - centre) *
                                         spec["echo_delay"] / frame.n))
    return np.abs(response) ** 2


def compare_symbols(spec, build, model, tx_symbols, tx_frames, figure, fail):
    """MER of every symbol that must leave against the receiver's, symbol by symbol.

    On an echo the MER checked is weighted by the power of the sent channel
    at each carrier (path_weights), and the plain MER is printed beside it.
    """
    rule = spec["symbol_check"]
    reference = rule["reference"]
    per_symbol = model.get("per_symbol", {})
    model_cells = model.get("cells", {})
    weighted = spec.get("echo_on", False)
    cell_port = load_dump_order(os.path.join(build, "cells_ch0.txt"))
    l1_port = load_dump_order(os.path.join(build, "l1_ch0.txt"))

    # data and closing symbols of the first delivered frames, every one sent
    left = {key: (stype, cells) for key, stype, _, cells, _, _ in cell_port}
    frames = sorted({key[0] for key, (stype, _) in left.items()
                     if stype in (STYPE_DATA, STYPE_FC)})[:rule["frames"]]
    if len(frames) < rule["frames"]:
        fail(f"{len(frames)} frames with data symbols on the cell port, {rule['frames']} to check")
    todo = []
    for frame in frames:
        sent = sorted(key for key, (stype, _) in tx_symbols.items()
                      if key[0] == frame and stype in (STYPE_DATA, STYPE_FC))
        for key in sent:
            if key not in left:
                fail(f"sent symbol f{key[0]} s{key[1]} of a checked frame did not leave the "
                     f"cell port")
            else:
                todo.append(("cell", key) + left[key])
    # P2 symbols of every frame up to the last one checked
    if rule.get("l1_p2"):
        last = frames[-1] if frames else -1
        p2 = [("L1", key, stype, cells) for key, stype, _, cells, _, _ in l1_port
              if stype == STYPE_P2 and key[0] <= last]
        if not p2:
            fail("no P2 symbol left the L1 port")
        todo += p2

    worst = None
    for port, key, stype, cells in todo:
        label = STYPE_NAME.get(stype, str(stype))
        sent = tx_symbols.get(key)
        ref = per_symbol.get(f"{key[0]}:{key[1]}")
        if sent is None or len(sent[1]) != len(cells):
            fail(f"{label} symbol f{key[0]} s{key[1]} on the {port} port matches no sent symbol")
            continue
        power = np.abs(sent[1]) ** 2
        error = np.abs(np.array(cells) - sent[1]) ** 2
        plain = mer_of([(float(np.sum(power)), float(np.sum(error)))])
        if ref is None:
            figure(f"{label} symbol f{key[0]} s{key[1]} on the {port} port: DUT {plain:.2f} dB, "
                   f"no {reference} figure")
            fail(f"{label} symbol f{key[0]} s{key[1]}: the {reference} did not receive it")
            continue
        plain_ref = mer_of([(ref[1], ref[2])])
        got, want = plain, plain_ref
        text = ""
        if weighted:
            own = model_cells.get(f"{key[0]}:{key[1]}")
            if own is None or len(own) != len(cells) or key[0] not in tx_frames:
                fail(f"{label} symbol f{key[0]} s{key[1]}: no {reference} cells to weight")
                continue
            weight = path_weights(spec, tx_frames[key[0]], key[1])
            if len(weight) != len(cells):
                fail(f"{label} symbol f{key[0]} s{key[1]}: {len(cells)} cells, "
                     f"{len(weight)} data carriers")
                continue
            own = np.array([complex(v[0], v[1]) for v in own])
            got = mer_of([(float(np.sum(weight * power)), float(np.sum(weight * error)))])
            want = mer_of([(float(np.sum(weight * power)),
                            float(np.sum(weight * np.abs(own - sent[1]) ** 2)))])
            text = f" (plain MER DUT {plain:.2f} dB, {reference} {plain_ref:.2f} dB)"
        kind = "weighted MER" if weighted else "MER"
        figure(f"{label} symbol f{key[0]} s{key[1]} on the {port} port: {kind} DUT {got:.2f} dB, "
               f"{reference} {want:.2f} dB, difference {got - want:+.2f} dB{text}")
        if worst is None or got - want < worst[0]:
            worst = (got - want, key, port)
        if got < want - rule["tol"]:
            fail(f"{label} symbol f{key[0]} s{key[1]} on the {port} port: {kind} {got:.2f} dB, "
                 f"{want - got:.2f} dB below the {reference} ({want:.2f} dB), target within "
                 f"{rule['tol']:.1f} dB")
    if worst is not None:
        figure(f"{len(todo)} symbols checked against the {reference}, frames {frames}; largest "
               f"shortfall {-worst[0]:+.2f} dB at f{worst[1][0]} s{worst[1][1]} "
               f"({worst[2]} port), target within {rule['tol']:.1f} dB")


GI_FOUND_LINE = re.compile(r"FIGURE \S+ ch0 first EV_GI_FOUND at ([\d.]+) ms in sent frame "
                           r"(-?\d+), first P1 event in sent frame (-?\d+)")
FIRST_DATA_LINE = re.compile(r"FIGURE \S+ ch0 first data cell in frame (-?\d+)")


def compare_gi_bound(spec, sim_text, fefs, figure, fail):
    """Guard and first data cell within the bounds of a signal with FEF parts.

    A run needs 12 hits (guard-interval unit specification, section 3.1) and
    a FEF part ends it, so with seven symbols a frame it must lie within one
    run of CFG_FEFINT T2 frames between FEF parts. The first such run of
    frames that starts after the acquisition configuration is loaded gives
    the search all of its periods, so the guard must be found before the P1
    of the T2 frame after it. The three-frame target leaves two frames from
    the guard to the first data cell, and the FEF phase rule (architecture,
    section 4.2) up to CFG_FEFINT more, so the first data cell may come at
    most CFG_FEFINT + 2 frames after the last frame of that run.
    """
    interval = int(plus_value(spec, "fef_int"))
    found = GI_FOUND_LINE.search(sim_text)
    first_p1 = find(r"no EV_GI_FOUND, first P1 event in sent frame (-?\d+)", sim_text)
    if found is None:
        fail(f"no EV_GI_FOUND in the run (first P1 event in sent frame "
             f"{first_p1 if first_p1 is not None else '-'})")
        return
    at_ms, gi_frame, p1_frame = float(found.group(1)), int(found.group(2)), int(found.group(3))
    after = sorted(part["after"] for part in fefs if part["after"] > p1_frame)
    if not after:
        fail("no FEF part sent after the first P1 event")
        return
    last = after[0] + interval - 1
    figure(f"first P1 event in sent frame {p1_frame}, first whole run of T2 frames after it "
           f"{after[0]} to {last}; EV_GI_FOUND at {at_ms:.3f} ms in sent frame {gi_frame}, "
           f"bound frame {last}")
    if gi_frame > last:
        fail(f"guard found in sent frame {gi_frame}, bound frame {last} (the first whole run "
             f"of {interval} T2 frames between FEF parts after the first P1 in frame {p1_frame})")
    data = FIRST_DATA_LINE.search(sim_text)
    bound = last + interval + 2
    if data is None:
        fail(f"no data cell delivered, bound frame {bound}")
        return
    figure(f"first data cell in sent frame {data.group(1)}, bound frame {bound}")
    if int(data.group(1)) > bound:
        fail(f"first data cell in sent frame {data.group(1)}, bound frame {bound}")


L1_FRAMES_LINE = re.compile(r"FIGURE \S+ ch0 L1 single-frame decodes after lock (\d+), (\d+) with "
                            r"wrong bits, (\d+) wrong bits")


def compare_l1(sim_text, figure, fail):
    """Every L1 decoded from a single frame after lock is the one sent."""
    found = L1_FRAMES_LINE.search(sim_text)
    if found is None:
        fail("the L1 decode figure is missing from the simulation log")
        return
    frames, wrong, bits = (int(v) for v in found.groups())
    figure(f"L1 single-frame decodes after lock {frames}, {wrong} with wrong bits ({bits} bits)")
    if frames == 0:
        fail("no L1 decoded after lock")
    elif wrong:
        fail(f"{wrong} of {frames} single-frame L1 decodes after lock with wrong bits")


# ---------------------------------------------------------------------------
# Acquisition, timing, synchronization, loss and FEF checks
# ---------------------------------------------------------------------------
ORIGINAL = {"t2_awgn", "t2_acq", "t2_l1_early", "t2_mer_noiseless", "t2_mer_echo", "t2_pp_change",
            "t2_fc_change", "t2_backpressure", "t2_reset_core", "t2_reset_adc",
            "t2_random_init"}


def channel_spec(spec, ch):
    """The settings of channel ch, whose carrier offset and size are its own."""
    if ch == 0 or ch > len(spec.get("channels", [])):
        return spec
    setting = spec["channels"][ch - 1]
    n = 1 << setting.get("fft", 10)
    own = dict(spec, n=n, guard=n // spec.get("guard_div", 8), cfo=setting.get("cfo", 0.0))
    own["offset_p1"] = own["cfo"] * 1024.0 / n
    return own


def expected_p1(spec, tx_frames, fefs, tx_start):
    """The sent P1 a detection belongs to, with its S1 and offset.

    A detection may lie up to 128 samples from the P1, and for an echo between
    the two paths widened by 128 samples, as in the P1 unit's own tests. After
    a loss the transmitted record has skipped loss_shift samples.
    """
    position = tx_start
    offset = spec["offset_p1"]
    if spec.get("loss") and tx_start >= spec["loss_end"]:
        position += spec["loss_shift"]
        offset = spec["offset_p1_after"]
    if spec.get("cfo_step") and tx_start >= spec["step_sample"]:
        offset = spec["offset_p1_after_step"]
    spread = abs(spec["echo_delay"]) if spec["echo_on"] else 0
    candidates = [("frame", number, info["start"], bol_rx.S1_MISO if info.get("miso") else 0)
                  for number, info in tx_frames.items()]
    candidates += [("fef", part["fef"], part["start"], bol_rx.S1_FEF) for part in fefs]
    for kind, number, start, s1 in candidates:
        error = position - start
        if -128 <= error <= spread + 128:
            found = {"kind": kind, "number": number, "s1": s1, "offset": offset,
                     "error": float(error)}
            if kind == "fef" and "fef_s2" in spec:
                found["s2"] = spec["fef_s2"]
            return found
    return None


def find(pattern, text, default=None):
    match = re.findall(pattern, text)
    return match[-1] if match else default


def compare_sync(spec, sim_text, model, dut, tx_frames, fefs, per_type_dut, per_type_model,
                 figure, fail):
    n = spec["n"]
    guard = spec["guard"]
    advance = guard // WINDOW_ADVANCE_DIV
    guards = [n // 4, n * 19 // 128, n // 8, n * 19 // 256, n // 16, n // 32, n // 128]
    if spec.get("gi_own"):
        guards = [guard]

    # the timeouts first, since a run to the watchdog has no status figures
    if spec.get("timeouts_off"):
        compare_timeouts_off(sim_text, figure, fail)

    # estimates of the block beside the receiver's and the values sent
    end = find(r"at end guard hypothesis (\d+) found (\d+), FFT (\d+), window offset (-?\d+)",
               sim_text)
    rates = find(r"at end carrier word (-?[\d.]+) carriers, timing step (-?[\d.]+) ppm",
                 sim_text)
    p1 = find(r"DUT P1 integer offset (-?\d+), fractional offset (-?[\d.]+)", sim_text)
    if end is None or rates is None or p1 is None:
        fail("the status figures of the block are missing from the simulation log")
        return
    hyp, found, size, woff = (int(v) for v in end)
    dut_guard = guards[hyp] if found and hyp < len(guards) else None
    figure(f"estimate FFT size DUT {size}, model {1 << model.get('log2n', 0)}, sent {n}")
    figure(f"estimate guard DUT {dut_guard}, model {model.get('guard')}, sent {guard}")
    figure(f"estimate carrier offset DUT {float(rates[0]):+.4f} carriers (carrier word), model "
           f"{model.get('offset_carriers', 0):+.4f}, sent {spec['cfo']:+.4f}")
    figure(f"estimate sampling offset DUT {float(rates[1]):+.2f} ppm (timing step), sent "
           f"{spec['sro_ppm_end']:+.2f} ppm at the end")
    # The timing step removes the offset, so it reads the sent offset negated.
    if "sro_tol" in spec and abs(float(rates[1]) + spec["sro_ppm_end"]) > spec["sro_tol"]:
        fail(f"timing step {float(rates[1]):+.2f} ppm at the end against "
             f"{-spec['sro_ppm_end']:+.2f} ppm for the offset sent then, tolerance "
             f"{spec['sro_tol']:.1f} ppm")
    if spec.get("acquiring_at_end"):
        figure("size and guard at the end not checked: the test ends in a re-acquisition")
    elif size != n or dut_guard != guard:
        fail(f"block found FFT {size} guard {dut_guard}, sent FFT {n} guard {guard}")

    # P1 offsets of the last acquisition
    expected = spec["offset_p1_after"] if spec.get("loss") else spec["offset_p1"]
    total = int(p1[0]) + float(p1[1])
    figure(f"P1 offset DUT int {p1[0]} frac {float(p1[1]):+.4f} = {total:+.4f} spacings, sent "
           f"{expected:+.4f}")
    if spec.get("cfo_step"):
        # The last acquisition may have measured its P1 before or after the
        # step, so the carrier word in use is checked against the offset after it.
        after = spec["offset_p1_after_step"]
        figure(f"P1 offset before the step {expected:+.4f}, after it {after:+.4f} spacings; "
               f"carrier word at the end {float(rates[0]):+.4f} carriers")
        if abs(float(rates[0]) - after * n / 1024.0) > P1_OFFSET_TOL:
            fail(f"carrier word {float(rates[0]):+.4f} carriers at the end, offset after the "
                 f"step {after * n / 1024.0:+.4f}, tolerance {P1_OFFSET_TOL} carriers")
    elif abs(total - expected) > P1_OFFSET_TOL:
        fail(f"P1 offset {total:+.4f} spacings, sent {expected:+.4f}, tolerance "
             f"{P1_OFFSET_TOL} spacings")

    # window against the true first path
    timing = spec.get("model_timing", [])
    model_shift = model.get("window_shift")
    if timing:
        centre = float(np.median(timing))
        ideal = -centre
        spread = max(timing) - min(timing) + 1.0
        # the channel model delays every path by the largest pre-echo, so the
        # sent P1 marks the earliest path
        paths = [0, spec["echo_delay"]] if spec["echo_on"] else [0]
        last = max(paths) - min(paths)
        midpoint = 0.5 * last
        start = woff - ideal - advance
        figure(f"window offset DUT {woff}, model {model_shift}, path midpoint at "
               f"{ideal + midpoint:+.1f} (P1 timing spread {spread - 1.0:.0f} samples); window "
               f"starts {start:+.1f} samples from the first path, advance {advance}, ISI-free "
               f"from {last - guard} to 0")
        if spec.get("window"):
            if abs(woff - ideal - midpoint) > spread:
                fail(f"window offset {woff} against {ideal + midpoint:+.1f} for the path midpoint "
                     f"less the advance, tolerance {spread:.0f} samples")
            if last <= guard and not (last - guard - spread <= start <= spread):
                fail(f"window starts {start:+.1f} samples from the first path, outside the "
                     f"ISI-free range {last - guard} to 0")
    elif spec.get("window"):
        fail("no receiver P1 timing to place the window against")

    # events and lock
    events = find(r"events P1_FOUND (\d+) P1_MISS (\d+) LOSS (\d+) TIMEOUT (\d+) FEF (\d+) "
                  r"DISCONT (\d+) P1_BAD (\d+) SIG_LOSS (\d+)", sim_text)
    if events is None:
        fail("event counters missing from the simulation log")
        return
    names = ("P1_FOUND", "P1_MISS", "LOSS", "TIMEOUT", "FEF", "DISCONT", "P1_BAD", "SIG_LOSS")
    count = dict(zip(names, (int(v) for v in events)))
    reacq = int(find(r"acquisitions after a loss (\d+)", sim_text, "-1"))
    if spec.get("keep_lock") and (count["LOSS"] != 0 or reacq != 0):
        fail(f"lock not kept: {count['LOSS']} EV_LOSS, {reacq} acquisitions after a loss")
    if spec.get("no_restart"):
        figure(f"restarts: EV_LOSS {count['LOSS']}, EV_TIMEOUT {count['TIMEOUT']}, "
               f"EV_SIG_LOSS {count['SIG_LOSS']}, acquisitions after a loss {reacq}")
        if count["LOSS"] or count["TIMEOUT"] or count["SIG_LOSS"] or reacq != 0:
            fail("the channel restarted")

    # first data cell after the first P1
    frames = find(r"first data cell in frame (-?\d+), (-?\d+) frames after the first P1", sim_text)
    if "p1_frames" in spec:
        if frames is None:
            fail("no data cell delivered")
        elif int(frames[1]) > spec["p1_frames"]:
            fail(f"first data cell {frames[1]} frames after the first P1, at most "
                 f"{spec['p1_frames']}")

    # against the genie-synchronized receiver
    for label, tol in spec.get("mer_genie", {}).items():
        stype = {v: k for k, v in STYPE_NAME.items()}[label]
        if not per_type_dut.get(stype):
            fail(f"no {label} symbols common to the DUT and the genie receiver")
            continue
        dut_mer = mer_of(per_type_dut[stype])
        genie_mer = mer_of(per_type_model[stype])
        figure(f"MER {label} DUT {dut_mer:.2f} dB, genie {genie_mer:.2f} dB, frames from the "
               f"first P1 to the first data cell {frames[1] if frames else '-'}")
        if dut_mer < genie_mer - tol:
            fail(f"{label} MER {genie_mer - dut_mer:.2f} dB below the genie receiver, target "
                 f"within {tol:.1f} dB")

    if spec.get("loss"):
        compare_loss(spec, sim_text, count, figure, fail)
    if spec.get("fef"):
        compare_fef(spec, dut, tx_frames, fefs, count, figure, fail)
    if "mer_table" in spec:
        compare_mer_table(spec, build_dir(spec), model, figure, fail)
    if "csi" in spec:
        compare_csi(spec, build_dir(spec), model, figure, fail)
    if spec.get("no_loss_after_lock"):
        events = re.findall(r"event ch0 (LOCK|LOSS) at cycle (\d+)", sim_text)
        lock_at = next((int(c) for name, c in events if name == "LOCK"), None)
        after = [int(c) for name, c in events if name == "LOSS" and lock_at is not None and
                 int(c) > lock_at]
        before = sum(1 for name, c in events if name == "LOSS" and (lock_at is None or
                                                                    int(c) < lock_at))
        figure(f"EV_LOSS before the first lock {before}, after it {len(after)}")
        if lock_at is None:
            fail("no EV_LOCK in the event trace")
        elif after:
            fail(f"EV_LOSS at cycle {after[0]} after the lock at cycle {lock_at}")
    if spec.get("csi_full"):
        compare_csi_full(sim_text, figure, fail)
    if "csi_restart" in spec:
        compare_csi_restart(spec, build_dir(spec), model, figure, fail)
    if spec.get("port_clean"):
        compare_port_clean(sim_text, figure, fail)
    if spec.get("cell_check"):
        compare_cells(build_dir(spec), model, figure, fail)
    if spec.get("contiguous"):
        delivered = sorted({key[0] for key, (stype, _) in dut.items() if stype == 2})
        missing = [f for f in range(delivered[0], delivered[-1] + 1) if f not in delivered] \
            if delivered else ["all"]
        figure(f"data frames delivered {delivered}, EV_P1_MISS {count['P1_MISS']}, "
               f"EV_P1_BAD {count['P1_BAD']}")
        if missing:
            fail(f"data frames {missing} not delivered")


def compare_dvbt(name, build, spec, ch, model, sim_text, label_ch, failures, figures):
    """Mode, guard, lock, TPS and data MER of one DVB-T channel against the float receiver."""
    chan = spec if ch == 0 else spec["channels"][ch - 1]

    def figure(text):
        figures.append(f"FIGURE {name} {label_ch}{text}")

    def fail(text):
        failures.append(label_ch + text)

    tx_frames, tx_symbols = bol_rx.load_tx(os.path.join(build, f"tx_ch{ch}.txt"))
    truth = tx_frames[min(tx_frames)] if tx_frames else None
    if truth is None:
        fail("no transmitted frames")
        return

    # the float receiver against the transmitted truth
    if "error" in model:
        fail(f"model: {model['error']}")
    figure(f"model FFT {1 << model.get('log2n', 0)} guard {model.get('guard')} offset "
           f"{model.get('offset_carriers', 0):+.4f} carriers, pilot phase "
           f"{model.get('pilot_phase')}, TPS {model.get('tps')}")
    if model.get("log2n") != truth["log2n"] or model.get("guard") != truth["guard"]:
        fail(f"model found FFT 2^{model.get('log2n')} guard {model.get('guard')}, sent "
             f"2^{truth['log2n']} guard {truth['guard']}")
    if model.get("tps_log2n") != truth["log2n"] or model.get("tps_guard") != truth["guard"] or \
            model.get("constel") != truth["constel"]:
        fail(f"model TPS gives FFT 2^{model.get('tps_log2n')} guard {model.get('tps_guard')} "
             f"constellation {model.get('constel')}, sent 2^{truth['log2n']} guard "
             f"{truth['guard']} constellation {truth['constel']}")

    # the block: mode and guard found, TPS decoded, lock
    pattern = (rf"FIGURE \S+ ch{ch} DVB-T found FFT (\d+) guard (\d+) at ([\d.]+) ms, TPS FFT "
               rf"(\d+) guard (\d+) constellation (\d+), TPS quality ([\d.]+), (\d+) TPS")
    found = find(pattern, sim_text)
    lock = find(rf"FIGURE \S+ ch{ch} DVB-T lock at ([\d.]+) ms", sim_text)
    if found is None or lock is None:
        fail("DVB-T figures of the block missing from the simulation log")
        return
    size, guard = int(found[0]), int(found[1])
    figure(f"estimate FFT size DUT {size}, model {1 << model.get('log2n', 0)}, sent "
           f"{1 << truth['log2n']}")
    figure(f"estimate guard DUT {guard}, model {model.get('guard')}, sent {truth['guard']}")
    figure(f"TPS DUT FFT {found[3]} guard {found[4]} constellation {found[5]}, quality "
           f"{found[6]}; guard found at {found[2]} ms, lock at {lock} ms")
    if size != 1 << truth["log2n"] or guard != truth["guard"]:
        fail(f"block found FFT {size} guard {guard}, sent FFT {1 << truth['log2n']} guard "
             f"{truth['guard']}")
    if float(lock) <= 0.0:
        fail("no lock")

    # cells of the block against the sent ones and the receiver's
    dut = load_cells(os.path.join(build, f"cells_ch{ch}.txt"))
    pairs_dut = []
    pairs_model = []
    pairs_all = []
    for key, (stype, cells) in dut.items():
        sent = tx_symbols.get(key)
        if stype != bol_rx.STYPE_TDATA or sent is None or len(sent[1]) != len(cells):
            continue
        c = np.array(cells)
        pair = (float(np.sum(np.abs(sent[1]) ** 2)), float(np.sum(np.abs(c - sent[1]) ** 2)))
        pairs_all.append(pair)
        ref = model.get("per_symbol", {}).get(f"{key[0]}:{key[1]}")
        if ref is not None:
            pairs_dut.append(pair)
            pairs_model.append((ref[1], ref[2]))
    figure(f"DUT MER data {mer_of(pairs_all):.2f} dB over {len(pairs_all)} symbols")
    if pairs_dut:
        figure(f"MER data DUT {mer_of(pairs_dut):.2f} dB, model {mer_of(pairs_model):.2f} dB, "
               f"difference {mer_of(pairs_dut) - mer_of(pairs_model):+.2f} dB over "
               f"{len(pairs_dut)} common symbols")
    # centre carriers apart from the rest, where DC removal leaves its error
    if chan.get("centre_span") is not None:
        frame = bol_rx.DvbtFrame(truth["log2n"], truth["guard"])
        centre = frame.ktot // 2
        span = chan["centre_span"]
        parts = {"centre": [], "other": []}
        for key, (stype, cells) in dut.items():
            sent = tx_symbols.get(key)
            carriers = np.nonzero(frame.classes(key[1]) == bol_rx.CLS_DATA)[0]
            if sent is None or len(sent[1]) != len(cells) or len(carriers) != len(cells):
                continue
            near = np.abs(carriers - centre) <= span
            power = np.abs(sent[1]) ** 2
            error = np.abs(np.array(cells) - sent[1]) ** 2
            for where, mask in (("centre", near), ("other", ~near)):
                parts[where].append((float(np.sum(power[mask])), float(np.sum(error[mask]))))
        figure(f"DUT MER data carriers {centre - span} to {centre + span} "
               f"{mer_of(parts['centre']):.2f} dB, other carriers {mer_of(parts['other']):.2f} dB")
    for label, floor in chan.get("mer_min", {}).items():
        if not pairs_all:
            fail("no DVB-T data symbols to measure MER on")
        elif mer_of(pairs_all) < floor:
            fail(f"data MER {mer_of(pairs_all):.2f} dB below the {floor:.1f} dB target")
    for label, tol in chan.get("mer_model", {}).items():
        if not pairs_dut:
            fail("no DVB-T data symbols common to the block and the model")
        elif mer_of(pairs_dut) < mer_of(pairs_model) - tol:
            fail(f"data MER {mer_of(pairs_model) - mer_of(pairs_dut):.2f} dB below the model, "
                 f"target within {tol:.1f} dB")

    # symbol types on both ports: DVB-T here, none in the other channels
    for port in ("cells", "l1"):
        types = {stype for stype, _ in load_cells(os.path.join(build, f"{port}_ch{ch}.txt")).values()}
        figure(f"symbol types on the {port} port {sorted(types)}")
        if types - {bol_rx.STYPE_TDATA}:
            fail(f"symbols of types {sorted(types - {bol_rx.STYPE_TDATA})} on the {port} port "
                 f"of a DVB-T channel")
        for other in range(1 + len(spec.get("channels", []))):
            if other == ch or (spec if other == 0 else spec["channels"][other - 1]).get("dvbt"):
                continue
            path = os.path.join(build, f"{port}_ch{other}.txt")
            wrong = [key for key, (stype, _) in load_cells(path).items()
                     if stype == bol_rx.STYPE_TDATA]
            if wrong:
                fail(f"{len(wrong)} DVB-T symbols tagged for T2 channel {other} on the {port} port")

    # realignment: the testbench checks the cut frame, the partial frame, the
    # flagged symbol, the dropped-symbol count and EV_DISCONT; the figures
    # must be there
    if chan.get("realign"):
        realign = find(rf"FIGURE \S+ ch{ch} DVB-T realignment: cut frame (\d+) symbols after the "
                       rf"write, partial frame (\d+) symbols from position (-?\d+), (\d+) "
                       rf"partial-frame cells on the cell port, flagged symbol s(-?\d+), dropped "
                       rf"count (\d+), EV_DISCONT (\d+)", sim_text)
        if realign is None or "realignment written" not in sim_text:
            fail("realignment figures missing from the simulation log")
        else:
            old, partial, first, leaked, flagged, dropped, discont = (int(v) for v in realign)
            figure(f"realignment: {old} symbols of the cut frame after the write, partial frame "
                   f"of {partial} symbols from position {first}, {leaked} of its cells on the "
                   f"cell port, flagged symbol s{flagged}, {dropped} symbols counted dropped, "
                   f"EV_DISCONT {discont}")
            want = chan.get("realign_partial")
            if want is not None and (partial != 0) != want:
                fail(f"partial frame of {partial} symbols, the stimulus places the write "
                     f"{'before' if want else 'after'} the last symbol of the frame")
            if leaked:
                fail(f"{leaked} cells of the partial frame left on the cell port")
            if flagged != 0:
                fail("no flagged symbol 0 on the cell port after the realignment")
    if chan.get("agree"):
        agree = find(rf"FIGURE \S+ ch{ch} DVB-T agreeing write: dropped count (\d+), "
                     rf"EV_DISCONT (\d+)", sim_text)
        if agree is None or "agreeing write done" not in sim_text:
            fail("figures of the agreeing write missing from the simulation log")
        else:
            figure(f"agreeing write: dropped count {agree[0]}, EV_DISCONT {agree[1]}")
            if int(agree[0]) or int(agree[1]):
                fail(f"a write that agrees dropped {agree[0]} symbols and raised EV_DISCONT "
                     f"{agree[1]} times")

    # loss of signal and return at another timing and carrier offset
    if chan.get("loss"):
        loss = find(rf"FIGURE \S+ ch{ch} DVB-T loss seen at ([\d.]+) ms, guard found again at "
                    rf"([\d.]+) ms, lock again at ([\d.]+) ms, first data frame after the loss "
                    rf"(-?\d+)", sim_text)
        lost = find(r"signal lost at ([\d.]+) ms, back at ([\d.]+) ms", sim_text)
        if loss is None or lost is None:
            fail("loss figures missing from the simulation log")
            return
        figure(f"signal lost at {lost[0]} ms, back at {lost[1]} ms; loss seen at {loss[0]} ms, "
               f"guard found again at {loss[1]} ms, lock again at {loss[2]} ms, first data "
               f"frame after the loss {loss[3]}")
        if not float(lost[0]) < float(loss[0]):
            fail("loss of lock not seen after the signal was lost")
        if not float(lost[1]) < float(loss[1]) < float(loss[2]):
            fail("no guard result and lock after the signal returned")
        if int(loss[3]) < 0:
            fail("no data frame delivered after the return")

    if ch == 0 and base_name(spec["name"], TESTS) in VT_TESTS:
        vt_checks(spec, build, sim_text, figure, fail)
    if ch == 0 and chan.get("symbol_check"):
        compare_symbols_dvbt(spec, build, model, sim_text, tx_frames, tx_symbols, figure, fail)


WOFF_LINE = re.compile(r"^woff ch0 f(\d+) s(\d+) type (\d+) disc (\d) nophase (\d) wstart (\d+) "
                       r"woff (-?\d+) at cycle (\d+)$", re.M)
CELL_TAG_LINE = re.compile(r"^cell ch0: frame tag (\d+) is sent frame (-?\d+)$", re.M)


def dvbt_path_weights(spec, frame, carriers):
    """Power of the sent two-path channel at the given carriers of a DVB-T symbol."""
    centre = (frame.ktot - 1) // 2
    gain = 10.0 ** (plus_value(spec, "echo_db") / 20.0)
    phase = np.radians(plus_value(spec, "echo_phase", 62.0))
    response = 1.0 + gain * np.exp(1j * (phase - 2.0 * np.pi * (carriers - centre) *
                                         spec["echo_delay"] / frame.n))
    return np.abs(response) ** 2


def compare_symbols_dvbt(spec, build, model, sim_text, tx_frames, tx_symbols, figure, fail):
    """TPS and data symbols of a DVB-T channel against the float receiver, symbol by symbol.

    The data symbols of the first locked frames come from the cell port. The
    TPS symbols come from the L1 port, those that left before the first
    locked frame with their own tags (dump_acq). Every symbol is tied to a
    sent one by its window start in the window trace (trace_woff), counted in
    symbol periods from symbol 0 of the first locked frame, so that a tag
    moved by a pilot-phase correction cannot misplace it. A TPS symbol
    estimated before the pilot phase was confirmed (JT_NOPHASE) is printed
    and not checked, because its pilots were taken at the wrong carriers by
    design and the float receiver finds the phase from the whole record.
    """
    rule = spec["symbol_check"]
    reference = rule["reference"]
    weighted = spec.get("echo_on", False)
    log2n, guard = tx_frames[min(tx_frames)]["log2n"], tx_frames[min(tx_frames)]["guard"]
    frame = bol_rx.DvbtFrame(log2n, guard)
    period = frame.n + guard
    numbers = sorted(tx_frames)
    if numbers != list(range(numbers[0], numbers[0] + len(numbers))) or any(
            tx_frames[b]["start"] - tx_frames[a]["start"] != bol_rx.DVBT_SYMBOLS * period
            for a, b in zip(numbers, numbers[1:])):
        fail("sent DVB-T frames are not numbered and spaced one frame apart")
        return

    # window trace and the frame tags of the cell port
    trace = {}
    repeated = 0
    for match in WOFF_LINE.finditer(sim_text):
        frm, sym, stype, disc, nophase, wstart, woff, cycle = (int(v) for v in match.groups())
        if (frm, sym) in trace:
            repeated += 1
        trace[(frm, sym)] = {"disc": disc, "nophase": nophase, "wstart": wstart, "woff": woff,
                             "cycle": cycle}
    if not trace:
        fail("no window trace in the simulation log (trace_woff)")
        return
    if repeated:
        figure(f"window trace: {repeated} tags seen twice, the later window taken")
    tag = CELL_TAG_LINE.search(sim_text)
    if tag is None:
        fail("no frame tag of the cell port matched to a sent frame")
        return
    offset = int(tag.group(2)) - int(tag.group(1))

    cell_port = load_dump_order(os.path.join(build, "cells_ch0.txt"))
    l1_port = []
    path = os.path.join(build, "l1_ch0.txt")
    if os.path.exists(path):
        with open(path) as handle:
            lines = handle.read().split("\n")
        i = 0
        while i < len(lines):
            if lines[i].startswith(("S ", "Q ")):
                v = [int(x) for x in lines[i].split()[1:]]
                rows = [lines[i + 1 + c].split() for c in range(v[5])]
                cells = np.array([complex(float(r[0]), float(r[1])) for r in rows])
                l1_port.append((lines[i][0], (v[1], v[2]), v[3], v[4], cells))
                i += 1 + v[5]
            else:
                i += 1

    # first locked frames on the cell port, and the anchor of the time count
    left = {key: (stype, cells) for key, stype, _, cells, _, _ in cell_port}
    frames = sorted({key[0] for key, (stype, _) in left.items()
                     if stype == bol_rx.STYPE_TDATA})[:rule["frames"]]
    if len(frames) < rule["frames"]:
        fail(f"{len(frames)} frames with data symbols on the cell port, {rule['frames']} to check")
        if not frames:
            return
    anchor = trace.get(((frames[0] - offset) % 256, 0))
    if anchor is None:
        fail(f"no window trace of symbol 0 of the first locked frame {frames[0]}")
        return
    anchor_start = anchor["wstart"] - anchor["woff"]
    anchor_index = frames[0] * bol_rx.DVBT_SYMBOLS

    def place(entry):
        """Sent (frame, symbol) of a traced window and its distance from the symbol grid."""
        distance = (entry["wstart"] - entry["woff"] - anchor_start) % (1 << 32)
        if distance >= 1 << 31:
            distance -= 1 << 32
        steps = int(np.floor(distance / period + 0.5))
        index = anchor_index + steps
        return divmod(index, bol_rx.DVBT_SYMBOLS), distance - steps * period

    todo = []
    for kind, key, stype, disc, cells in l1_port:
        raw = key if kind == "Q" else ((key[0] - offset) % 256, key[1])
        entry = trace.get(raw)
        if entry is None:
            fail(f"L1 symbol tag f{raw[0]} s{raw[1]} has no window in the trace")
            continue
        sent_key, residue = place(entry)
        if kind == "S" and sent_key != key:
            fail(f"L1 symbol of sent f{key[0]} s{key[1]} lies at f{sent_key[0]} s{sent_key[1]} "
                 f"by its window start")
        if sent_key[0] > frames[-1]:
            continue
        todo.append(("L1", "tps", sent_key, raw, entry, residue, cells))
    for key, stype, _, cells, _, _ in cell_port:
        if key[0] not in frames:
            continue
        raw = ((key[0] - offset) % 256, key[1])
        entry = trace.get(raw)
        if entry is None:
            fail(f"cell-port symbol f{key[0]} s{key[1]} has no window in the trace")
            continue
        sent_key, residue = place(entry)
        if sent_key != key:
            fail(f"cell-port symbol of sent f{key[0]} s{key[1]} lies at f{sent_key[0]} "
                 f"s{sent_key[1]} by its window start")
        todo.append(("cell", "data", key, raw, entry, residue, cells))
    for number in frames:
        for sym in range(bol_rx.DVBT_SYMBOLS):
            if (number, sym) not in left:
                fail(f"sent symbol f{number} s{sym} of a checked frame did not leave the cell port")

    tx_tps = bol_rx.load_tx_tps(os.path.join(build, "tx_ch0.txt"))
    moves = []
    for _, what, key, _, entry, _, _ in todo:
        if what == "tps" and (not moves or moves[-1][1] != entry["woff"]):
            moves.append((key, entry["woff"]))
    figure("window offset of the L1-port symbols: " + ", ".join(
        f"{woff:+d} from f{key[0]} s{key[1]}" for key, woff in moves))

    per_symbol = model.get("per_symbol", {})
    per_tps = model.get("per_tps", {})
    worst = {}
    groups = {}
    unchecked = 0
    for port, what, key, raw, entry, residue, cells in todo:
        name = f"{what} symbol f{key[0]} s{key[1]} on the {port} port (tag f{raw[0]} s{raw[1]}, " \
            f"window offset {entry['woff']:+d}"
        name += f", {residue:+d} samples off the grid)" if residue else ")"
        if what == "tps":
            sent = tx_tps.get(key)
            ref = per_tps.get(f"{key[0]}:{key[1]}")
            own = model.get("tps_cells", {}).get(f"{key[0]}:{key[1]}")
            carriers = np.nonzero(frame.classes(key[1]) == bol_rx.CLS_TPS)[0]
        else:
            sent = tx_symbols.get(key)
            sent = None if sent is None else sent[1]
            ref = per_symbol.get(f"{key[0]}:{key[1]}")
            ref = None if ref is None else ref[1:3]
            own = model.get("cells", {}).get(f"{key[0]}:{key[1]}")
            carriers = np.nonzero(frame.classes(key[1]) == bol_rx.CLS_DATA)[0]
        if sent is None or len(sent) != len(cells):
            if entry["nophase"]:
                unchecked += 1
                figure(f"{name}: {len(cells)} cells, not checked: pilot phase not confirmed, "
                       f"and the symbol sent has {'no' if sent is None else len(sent)} cells")
            else:
                fail(f"{name}: matches no sent symbol")
            continue
        power = np.abs(sent) ** 2
        error = np.abs(cells - sent) ** 2
        plain = mer_of([(float(np.sum(power)), float(np.sum(error)))])
        if ref is None or own is None or len(own) != len(cells):
            figure(f"{name}: DUT {plain:.2f} dB, no {reference} figure")
            if not entry["nophase"]:
                fail(f"{name}: the {reference} did not receive it")
            continue
        own = np.array([complex(v[0], v[1]) for v in own])
        plain_ref = mer_of([(ref[0], ref[1])])
        got, want, text = plain, plain_ref, ""
        if weighted:
            weight = dvbt_path_weights(spec, frame, carriers)
            got = mer_of([(float(np.sum(weight * power)), float(np.sum(weight * error)))])
            want = mer_of([(float(np.sum(weight * power)),
                            float(np.sum(weight * np.abs(own - sent) ** 2)))])
            text = f" (plain MER DUT {plain:.2f} dB, {reference} {plain_ref:.2f} dB)"
        kind = "weighted MER" if weighted else "MER"
        checked = not entry["nophase"]
        note = "" if checked else ", not checked: pilot phase not confirmed"
        figure(f"{name}: {kind} DUT {got:.2f} dB, {reference} {want:.2f} dB, difference "
               f"{got - want:+.2f} dB{text}{note}")
        if not checked:
            unchecked += 1
            continue
        group = groups.setdefault((what, entry["woff"]), [])
        group.append((got - want, key))
        if what not in worst or got - want < worst[what][0]:
            worst[what] = (got - want, key, port)
        if got < want - rule["tol"]:
            fail(f"{name}: {kind} {got:.2f} dB, {want - got:.2f} dB below the {reference} "
                 f"({want:.2f} dB), target within {rule['tol']:.1f} dB")
    for (what, woff), items in sorted(groups.items()):
        diffs = [d for d, _ in items]
        figure(f"{what} symbols at window offset {woff:+d}: {len(items)}, from f{items[0][1][0]} "
               f"s{items[0][1][1]} to f{items[-1][1][0]} s{items[-1][1][1]}, difference to the "
               f"{reference} {min(diffs):+.2f} to {max(diffs):+.2f} dB, "
               f"mean {np.mean(diffs):+.2f} dB")
    for what, (diff, key, port) in sorted(worst.items()):
        figure(f"{what}: largest shortfall {-diff:+.2f} dB at f{key[0]} s{key[1]} ({port} port), "
               f"target within {rule['tol']:.1f} dB")
    figure(f"{len(todo)} symbols up to the end of frame {frames[-1]}, {unchecked} TPS symbols "
           f"before the pilot phase was confirmed not checked")
    if "tps" not in worst and rule.get("tps"):
        fail("no TPS symbol with a confirmed pilot phase to check")


def build_dir(spec):
    return os.path.join(ROOT, "build", "top", f"{spec['name']}_s{spec['seed']}")


def compare_csi(spec, build, model, figure, fail):
    """Mean CSI per symbol type against the receiver's mean per-cell SNR."""
    csi = {}
    invalid = {}
    delivered = {}
    _, tx_symbols = bol_rx.load_tx(os.path.join(build, "tx_ch0.txt"))
    for name in ("cells_ch0.txt", "l1_ch0.txt"):
        path = os.path.join(build, name)
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")
        i = 0
        while i < len(lines):
            if lines[i].startswith("S "):
                v = [int(x) for x in lines[i].split()[1:]]
                rows = [lines[i + 1 + c].split() for c in range(v[5])]
                # a cell whose tag marks its CSI invalid carries no estimate
                valid = [float(r[2]) for r in rows if len(r) < 4 or not int(r[3]) & 1]
                invalid[v[3]] = invalid.get(v[3], 0) + len(rows) - len(valid)
                if valid:
                    csi[(v[1], v[2])] = (v[3], np.mean(valid))
                sent = tx_symbols.get((v[1], v[2]))
                if sent is not None and len(sent[1]) == len(rows):
                    cells = np.array([complex(float(r[0]), float(r[1])) for r in rows])
                    delivered[(v[1], v[2])] = (float(np.sum(np.abs(sent[1]) ** 2)),
                                               float(np.sum(np.abs(cells - sent[1]) ** 2)))
                i += 1 + v[5]
            else:
                i += 1
    for stype, label in STYPE_NAME.items():
        dut = [value for key, (st, value) in csi.items() if st == stype and
               f"{key[0]}:{key[1]}" in model.get("per_symbol", {})]
        rows = [model["per_symbol"][f"{key[0]}:{key[1]}"] for key, (st, _) in csi.items()
                if st == stype and f"{key[0]}:{key[1]}" in model.get("per_symbol", {})]
        if not dut:
            continue
        # The per-cell SNR is the channel's, |H|^2 over the noise of the
        # cell, as CSI is specified. The SNR of the equalized cell, which
        # also holds the noise of the receiver's estimate, is printed beside.
        ref = [row[4] if len(row) > 4 else 0.0 for row in rows]
        cell = [row[3] for row in rows]
        dut_db = 10 * np.log10(max(np.mean(dut), 1e-30))
        ref_db = 10 * np.log10(max(np.mean(ref), 1e-30))
        cell_db = 10 * np.log10(max(np.mean(cell), 1e-30))
        figure(f"CSI {label} DUT {dut_db:.2f} dB, model per-cell SNR {ref_db:.2f} dB, difference "
               f"{dut_db - ref_db:+.2f} dB over {len(dut)} symbols; SNR of the receiver's "
               f"equalized cells {cell_db:.2f} dB; {invalid.get(stype, 0)} cells marked CSI "
               f"invalid")
        # The block's own cells against the sent ones, on the same symbols.
        # This SNR holds the noise of the block's estimate and its own
        # implementation noise, so it is printed for diagnosis only and is
        # not the reference of the check.
        pairs = [delivered[key] for key, (st, _) in csi.items()
                 if st == stype and key in delivered and
                 f"{key[0]}:{key[1]}" in model.get("per_symbol", {})]
        if pairs:
            own_db = mer_of(pairs)
            figure(f"CSI {label} DUT {dut_db:.2f} dB, SNR of the block's delivered cells "
                   f"{own_db:.2f} dB, difference {dut_db - own_db:+.2f} dB over {len(pairs)} "
                   f"symbols (not checked)")
        if abs(dut_db - ref_db) > spec["csi"]:
            fail(f"{label} mean CSI {dut_db - ref_db:+.2f} dB from the receiver's per-cell SNR, "
                 f"target within {spec['csi']:.1f} dB")


def compare_mer_table(spec, build, model, figure, fail):
    """Per-carrier MER read over APB against the receiver's, with a CW dip.

    A word holds the decision-directed error energy of one carrier summed over
    a period of C_MERCFG symbols, unit power 2^16, so its MER is 10 log10
    (period 2^16 / word). The receiver's MER is decision-directed as well. Only
    data carriers of the receiver are compared.
    """
    path = os.path.join(build, "mer_ch0.txt")
    if not os.path.exists(path):
        fail("no MER table read")
        return
    period = max(int(plus_value(spec, "mercfg", 16)), 1)
    words, count, symbols, length = load_mer_table(path)
    # The table holds the last complete period of the counted symbols that
    # had left the port when it was read, and the period word names it.
    complete = symbols // period
    if count != complete % 65536 or length != period:
        fail(f"MER period word: period {count} of {length} symbols after {symbols} counted "
             f"symbols, expected period {complete} of {period}")
    ref = {k: mer for k, mer in model.get("carrier_mer", [])}
    common = [k for k in ref if words.get(k, 0) > 0]
    if not common:
        fail("no carrier common to the MER table and the receiver")
        return
    dut = {k: 10 * np.log10(period * 65536.0 / words[k]) for k in common}
    diff = np.median([dut[k] - ref[k] for k in common])
    median = np.median([dut[k] for k in common])
    tone = spec["mer_table"]
    figure(f"per-carrier MER median DUT {median:.2f} dB, median difference to the receiver "
           f"{diff:+.2f} dB over {len(common)} carriers")
    worst = min(common, key=lambda k: dut[k])
    figure(f"per-carrier MER at the CW carrier {tone}: DUT {dut.get(tone, float('nan')):.2f} dB, "
           f"model {ref.get(tone, float('nan')):.2f} dB; lowest DUT carrier {worst} at "
           f"{dut[worst]:.2f} dB")
    if dut[tone] > median - 10.0:
        fail(f"the CW carrier {tone} is not 10 dB under the median")
    compare_mer_port(build, model, words, complete * period, figure, fail, span=period)
    if plus_value(spec, "mer_complete"):
        compare_mer_next(build, words, count, symbols, period, figure, fail)
    if complete:
        compare_mer_model(build, model, words, complete * period, period, figure, fail)
    else:
        figure("per-carrier MER against the receiver not checked: no complete period had left "
               "the port when the table was read")


def load_mer_table(path):
    """Words, period count, counted symbols and period length of a table read."""
    words = {}
    count = 0
    symbols = 0
    length = 0
    with open(path) as handle:
        for line in handle:
            if line.startswith("P "):
                fields = line.split()
                count = int(fields[1])
                symbols = int(fields[3])
                length = int(fields[5]) if len(fields) > 5 else 0
            else:
                k, word = (int(v) for v in line.split())
                words[k] = word
    return words, count, symbols, length


def compare_mer_next(build, words, count, symbols, period, figure, fail):
    """Second table read, after the first counted symbol of the next period.

    The period is still open, so the table must return the complete period of
    the first read word for word. A table without a complete-period set would
    hold the open period's first symbol alone on every carrier it has reached.
    """
    path = os.path.join(build, "mer_ch0_next.txt")
    if not os.path.exists(path):
        fail("no second MER table read after the next counted symbol")
        return
    after, after_count, after_symbols, after_length = load_mer_table(path)
    keys = sorted(set(words) | set(after))
    changed = [k for k in keys if words.get(k, 0) != after.get(k, 0)]
    figure(f"MER table read again after {after_symbols} counted symbols: period {after_count} "
           f"of {after_length} symbols, {len(changed)} of {len(keys)} words changed since the "
           f"read after {symbols}")
    if after_symbols <= symbols or after_symbols // period != symbols // period:
        fail(f"second MER table read after {after_symbols} counted symbols, not inside the "
             f"period after the {symbols} of the first read")
        return
    if (after_count, after_length) != (count, period):
        fail(f"MER period word changed inside a period: period {after_count} of "
             f"{after_length} symbols against {count} of {period}")
    if changed:
        fail(f"{len(changed)} MER table words changed inside a period, first carrier "
             f"{changed[0]}: {words.get(changed[0], 0)} then {after.get(changed[0], 0)}")


# Median shortfall of the per-carrier MER against the receiver allowed by
# the requirements, as for the MER of the output cells
MER_MODEL_DB = 0.2


def compare_mer_model(build, model, words, symbols, period, figure, fail):
    """Per-carrier MER of a complete period against the receiver's.

    The period is the last C_MERCFG symbols that had left the port when the
    table was read. The receiver's decision-directed errors of the same
    symbols give its per-carrier MER. A carrier that is data in each of the
    M symbols is averaged over M cells. With complex Gaussian noise the
    error energy of M cells is a sum of M exponential terms, whose relative
    spread is 1 / sqrt(M), so each MER estimate spreads by about
    10 / ln(10) / sqrt(M) dB (1.09 dB at M = 16). A carrier fails beyond four
    times the spread of the difference of two such estimates, which are taken
    as independent although both see the same noise. The median over K
    carriers spreads by 1.25 sqrt(2 / K) times that, and fails beyond the
    requirements' 0.2 dB plus three times its own spread.
    """
    l1 = model.get("l1", {})
    errors = model.get("carrier_errors", {})
    if not l1 or not errors:
        fail("no per-symbol errors from the receiver for the MER table")
        return
    frame = bol_rx.Frame(l1["log2n"], l1["guard"], l1["dx"], l1["dy"], l1["p2dx"], l1["np2"],
                         l1["ldata"], l1["fc"], l1.get("ext", False))
    port = load_cells(os.path.join(build, "cells_ch0.txt"))
    order = sorted(key for key, (stype, _) in port.items() if stype in (2, 3))
    keys = order[max(symbols - period, 0):symbols]
    missing = [key for key in keys if f"{key[0]}:{key[1]}" not in errors]
    if len(keys) != period or missing:
        fail(f"receiver errors for {len(keys) - len(missing)} of the {period} symbols of the "
             f"period (first missing {missing[:1]})")
        return
    error = np.zeros(frame.ktot)
    count = np.zeros(frame.ktot)
    for frm, sym in keys:
        carriers = np.nonzero(frame.classes(sym) == bol_rx.CLS_DATA)[0]
        values = np.array(errors[f"{frm}:{sym}"])
        if len(values) != len(carriers):
            fail(f"frame {frm} symbol {sym}: {len(values)} receiver errors for {len(carriers)} "
                 f"carriers")
            return
        error[carriers] += values
        count[carriers] += 1
    always = [k for k in range(frame.ktot) if count[k] == period and words.get(k, 0) > 0]
    if not always:
        fail("no carrier that is data in every symbol of the period")
        return
    spread = 10.0 / np.log(10.0) / np.sqrt(period)
    carrier_limit = 4.0 * np.sqrt(2.0) * spread
    median_limit = MER_MODEL_DB + 3.0 * 1.2533 * np.sqrt(2.0 / len(always)) * spread
    diff = {k: 10 * np.log10(period * 65536.0 / words[k]) -
            10 * np.log10(period / max(error[k], 1e-30)) for k in always}
    median = float(np.median(list(diff.values())))
    worst = max(always, key=lambda k: abs(diff[k]))
    outside = [k for k in always if abs(diff[k]) > carrier_limit]
    figure(f"per-carrier MER table minus the receiver over the same {period} symbols: median "
           f"{median:+.3f} dB (limit {median_limit:.3f} dB), largest {diff[worst]:+.2f} dB at "
           f"carrier {worst} (limit {carrier_limit:.2f} dB), {len(outside)} of {len(always)} "
           f"carriers outside")
    if abs(median) > median_limit:
        fail(f"per-carrier MER median {median:+.3f} dB from the receiver, limit "
             f"{median_limit:.3f} dB")
    if outside:
        fail(f"{len(outside)} carriers' MER more than {carrier_limit:.2f} dB from the receiver's, "
             f"first {outside[0]} at {diff[outside[0]]:+.2f} dB")


def compare_mer_port(build, model, words, symbols, figure, fail, span=None):
    """MER table against the errors of the cells that left in its period.

    The period is the last span of the symbols that had left when the table
    was read, all of them for an open period.

    Carriers that are data cells in every counted symbol are compared, since a
    pilot's error also enters the table. The limit on the median is that of
    the equalizer's own tests, 0.1 dB (equalizer specification, section 4).
    """
    l1 = model.get("l1", {})
    if not l1:
        fail("no frame configuration to map the carriers")
        return
    frame = bol_rx.Frame(l1["log2n"], l1["guard"], l1["dx"], l1["dy"], l1["p2dx"], l1["np2"],
                         l1["ldata"], l1["fc"], l1.get("ext", False))
    port = load_cells_exact(os.path.join(build, "cells_ch0.txt"))
    error = np.zeros(frame.ktot)
    count = np.zeros(frame.ktot)
    total = 0
    span = symbols if span is None else span
    order = sorted(key for key, (stype, _) in port.items() if stype in (2, 3))
    for index, (frm, sym) in enumerate(order):
        stype, cells = port[(frm, sym)]
        if index < symbols - span or index >= symbols:
            continue
        total += 1
        carriers = np.nonzero(frame.classes(sym) == bol_rx.CLS_DATA)[0]
        if len(carriers) != len(cells):
            fail(f"frame {frm} symbol {sym}: {len(cells)} cells for {len(carriers)} carriers")
            return
        values = np.array([complex(c[0], c[1]) for c in cells]) / 4096.0
        error[carriers] += np.abs(values - bol_rx.decide(values, l1["constel"])) ** 2
        count[carriers] += 1
    always = [k for k in range(frame.ktot) if count[k] == total and words.get(k, 0) > 0]
    figure(f"MER table read after {symbols} counted symbols, {len(order)} left the port, "
           f"the table compared with {total} of them")
    if total != span or len(order) < symbols or not always:
        fail(f"{total} counted symbols on the port against {span} in the table, "
             f"{len(always)} carriers to compare")
        return
    diff = [10 * np.log10(span * 65536.0 / words[k]) - 10 * np.log10(total / max(error[k], 1e-30))
            for k in always]
    median = float(np.median(diff))
    figure(f"per-carrier MER table minus the port cells' MER: median {median:+.3f} dB, "
           f"largest {max(diff, key=abs):+.3f} dB over {len(always)} carriers")
    if abs(median) > 0.1:
        fail(f"per-carrier MER median {median:+.3f} dB from the cells that left, limit 0.1 dB")


def compare_csi_full(sim_text, figure, fail):
    """No cell at full-scale CSI without the CSI-invalid mark, on either port."""
    line = find(r"full-scale CSI unmarked (\d+) cells in (\d+) symbols on the cell port, (\d+) "
                r"cells in (\d+) symbols on the L1 port, marked invalid (\d+)", sim_text)
    if line is None:
        fail("full-scale CSI figures missing from the simulation log")
        return
    cells, symbols, l1_cells, l1_symbols, marked = (int(v) for v in line)
    figure(f"full-scale CSI without the invalid mark: {cells} cells in {symbols} symbols on the "
           f"cell port, {l1_cells} cells in {l1_symbols} symbols on the L1 port; {marked} cells "
           f"marked invalid")
    for port in ("cell", "L1"):
        first = find(rf"first unmarked full-scale CSI on the {port} port at (.*)", sim_text)
        if first:
            figure(f"first unmarked full-scale CSI on the {port} port: {first}")
    if cells or l1_cells:
        fail(f"{cells + l1_cells} cells left at full-scale CSI without the CSI-invalid mark")


CSI_FULL_SCALE = 65504.0


def compare_csi_restart(spec, build, model, figure, fail):
    """CSI of the first symbols after each restart, cell by cell.

    The restarts are the bring-up and the return after the signal loss. On
    each port the symbols of each epoch are taken from the first one up to
    and including the first that has a cell without the CSI-invalid mark.
    No cell may read full scale without the mark, and the mean CSI of the
    unmarked cells of that first symbol must lie within the tolerance of the
    receiver's per-cell channel SNR of the symbol, which is how the interface
    specification (section 3.1) states the accuracy. The channel is static
    AWGN, so that SNR is flat across the carriers. The cells beyond the
    tolerance are counted and not checked one by one, because each cell's
    CSI also holds the noise of its own channel estimate, which the dumps do
    not give. Where the receiver has no row for the symbol, the median over
    its symbols of the same type stands for it.
    """
    tol = spec["csi_restart"]
    tx_frames, _ = bol_rx.load_tx(os.path.join(build, "tx_ch0.txt"))
    rows = model.get("per_symbol", {})
    median = {}
    for st in STYPE_NAME:
        values = [row[4] for row in rows.values() if row[0] == st and len(row) > 4 and row[4] > 0]
        if values:
            median[st] = float(np.median(values))

    def epoch(frame):
        start = tx_frames.get(frame, {}).get("start")
        if start is None:
            return None
        if not spec.get("loss") or start < spec["loss_start"]:
            return 0
        return 1 if start >= spec["loss_end"] else None

    checked = 0
    for port, name in (("cell", "cells_ch0.txt"), ("L1", "l1_ch0.txt")):
        done = set()
        all_marked = {}
        for key, stype, _, _, csi, flags in load_dump_order(os.path.join(build, name)):
            marked = (flags & 1).astype(bool)
            number = epoch(key[0])
            if number is None or number in done:
                continue
            if np.all(marked):
                count, cells, first = all_marked.get(number, (0, 0, key))
                all_marked[number] = (count + 1, cells + len(csi), first)
                continue
            row = rows.get(f"{key[0]}:{key[1]}")
            if row is not None and len(row) > 4 and row[4] > 0:
                ref, source = float(row[4]), "receiver's symbol"
            elif stype in median:
                ref, source = median[stype], "receiver's median"
            else:
                fail(f"no receiver SNR for {port} port symbol f{key[0]} s{key[1]}")
                done.add(number)
                continue
            ref_db = 10 * np.log10(ref)
            unmarked = csi[~marked]
            full = int(np.sum(unmarked >= CSI_FULL_SCALE))
            text = (f"CSI after restart {number} on the {port} port, symbol f{key[0]} s{key[1]} "
                    f"type {STYPE_NAME.get(stype, stype)}: {len(csi)} cells, {int(np.sum(marked))} "
                    f"marked invalid, {full} unmarked at full scale")
            count, cells, first = all_marked.get(number, (0, 0, None))
            if count:
                figure(f"CSI after restart {number} on the {port} port: {count} symbols from "
                       f"f{first[0]} s{first[1]} with every cell marked invalid ({cells} cells)")
            got_db = 10 * np.log10(np.maximum(unmarked, 1e-30))
            mean_db = 10 * np.log10(max(float(np.mean(unmarked)), 1e-30))
            out = int(np.sum(np.abs(got_db - ref_db) > tol))
            figure(text + f", unmarked mean {mean_db:.2f} dB against {ref_db:.2f} dB ({source}), "
                   f"difference {mean_db - ref_db:+.2f} dB; cells {np.min(got_db):.2f} to "
                   f"{np.max(got_db):.2f} dB, {out} beyond {tol:.1f} dB (not checked)")
            if abs(mean_db - ref_db) > tol:
                fail(f"mean CSI of the first unmarked {port} port symbol f{key[0]} s{key[1]} "
                     f"after restart {number} {mean_db - ref_db:+.2f} dB from the per-cell SNR, "
                     f"target within {tol:.1f} dB")
            done.add(number)
            checked += 1
            if full:
                fail(f"{full} cells of {port} port symbol f{key[0]} s{key[1]} after restart "
                     f"{number} at full-scale CSI without the CSI-invalid mark")
        expected = {0, 1} if spec.get("loss") else {0}
        if port == "cell" and done != expected:
            fail(f"no unmarked cell-port symbol after restart {sorted(expected - done)}")
    if not checked:
        fail("no symbol with an unmarked cell after a restart")


def compare_timeouts_off(sim_text, figure, fail):
    """Both timeouts read back as off after every bring-up of the channel."""
    values = re.findall(r"FIGURE \S+ ch0 timeouts P1 (\d+) lock (\d+)", sim_text)
    if not values:
        fail("timeout read-back missing from the simulation log")
        return
    figure(f"timeouts read back at {len(values)} bring-ups: "
           f"{', '.join(f'P1 {p} lock {q}' for p, q in values)}")
    if any(int(p) or int(q) for p, q in values):
        fail("a timeout was on; the test needs both off")


PORT_FAULT = re.compile(r"(cell|l1) ch0: symbol f(-?\d+) s(\d+)[^\n]*?(follows no sent symbol|"
                        r"matches no sent symbol|do not follow the sent ones)")


def compare_port_clean(sim_text, figure, fail):
    """No symbol on either port whose cells follow no sent symbol.

    The scoreboard reports at most 20 faults a port, so the count is a floor
    once it reaches 20. Acquisition P2 symbols that leave before EV_L1_READY
    are not failed by the scoreboard and are counted here.
    """
    faults = PORT_FAULT.findall(sim_text)
    by_port = {"cell": 0, "l1": 0}
    for port, *_ in faults:
        by_port[port] += 1
    # acquisition P2 symbols before EV_L1_READY are counted apart by the
    # scoreboard, and here they count too, since FEF samples may be among them
    early = find(r"acquisition P2 symbols before EV_L1_READY that follow no sent symbol (\d+)",
                 sim_text)
    figure(f"symbols that follow no sent symbol: {by_port['cell']} on the cell port, "
           f"{by_port['l1']} on the L1 port, {early} acquisition P2 symbols before EV_L1_READY")
    if early is None:
        fail("acquisition P2 figure missing from the simulation log")
    elif int(early):
        fail(f"{early} acquisition P2 symbols before EV_L1_READY follow no sent symbol")
    if faults:
        port, frm, sym, what = faults[0]
        fail(f"{len(faults)} symbols left that follow no sent symbol (FEF samples or misplaced "
             f"windows), first on the {port} port at tag f{frm} s{sym}: {what}")


def load_cells_marked(path):
    """Cells of the output dump with the marks above the 40 tag bits."""
    return read_cell_dump(path, lambda r: (complex(float(r[0]), float(r[1])),
                                           int(r[3]) if len(r) > 3 else 0))


MARK_SPLIT = 1 << 1


def compare_cells(build, model, figure, fail):
    """Every data cell of a MISO frame against the receiver's cell of the same symbol.

    A cell of a MISO pair that the block equalized alone has an error against
    the Alamouti combine near |H2 / H1|^2 of the constellation power, while
    the two receivers' estimates differ by their own noise. A cell is counted
    as wrong when its distance to the receiver's cell exceeds 20 times the
    median distance of its symbol, which noise alone passes with a
    probability of about e^-14 a cell, and 0.05 of the unit power. Cells
    with the split mark are counted apart. SISO frames are left out, because
    the two receivers' estimates at the band edges differ by more than that
    in the first SISO frames after MISO (up to 0.14 of the unit power in
    miso_backpressure_1k, the receiver as often the further from the sent
    cell as the block).
    """
    cells = model.get("cells", {})
    tx_frames, _ = bol_rx.load_tx(os.path.join(build, "tx_ch0.txt"))
    dut = load_cells_marked(os.path.join(build, "cells_ch0.txt"))
    compared = 0
    symbols = 0
    wrong = []
    marked = 0
    for key, (stype, rows) in sorted(dut.items()):
        ref = cells.get(f"{key[0]}:{key[1]}")
        if ref is None or len(ref) != len(rows) or not tx_frames.get(key[0], {}).get("miso"):
            continue
        ref = np.array([complex(a, b) for a, b in ref])
        got = np.array([c for c, _ in rows])
        marks = np.array([m for _, m in rows])
        dist = np.abs(got - ref) ** 2
        limit = max(20.0 * float(np.median(dist)), 0.05)
        unpaired = (marks & MARK_SPLIT) != 0
        marked += int(np.sum(unpaired))
        bad = np.nonzero((dist > limit) & ~unpaired)[0]
        wrong += [(key, int(i), float(dist[i])) for i in bad]
        compared += len(rows)
        symbols += 1
    figure(f"cells of MISO frames against the receiver's: {compared} cells of {symbols} symbols "
           f"compared, "
           f"{len(wrong)} wrong, {marked} marked as equalized unpaired")
    if symbols == 0:
        fail("no symbol common to the block's cell port and the receiver")
    elif wrong:
        key, index, dist = wrong[0]
        fail(f"{len(wrong)} cells far from the receiver's Alamouti combine without a mark, first "
             f"frame {key[0]} symbol {key[1]} cell {index} at distance {dist:.3f}")


def compare_loss(spec, sim_text, count, figure, fail):
    guard = spec["guard"]
    seen = find(r"loss of lock seen at ([\d.]+) ms", sim_text)
    back = find(r"first P1 after the loss at ([\d.]+) ms in frame (-?\d+), int (-?\d+) "
                r"frac (-?[\d.]+)", sim_text)
    relock = find(r"lock again at ([\d.]+) ms, first data frame after the loss (-?\d+), "
                  r"(-?\d+) frames after that P1", sim_text)
    lost = find(r"signal lost at ([\d.]+) ms, back at ([\d.]+) ms", sim_text)
    if seen is None or back is None or relock is None or lost is None:
        fail("loss figures missing from the simulation log")
        return
    seen_ms = float(seen)
    # CTL_LOSS consecutive misses: the fourth P1 slot after the loss, its gate
    # of N_G + 10,240 samples and one poll of the stand-in
    frame_ms = spec["frame_ms"]
    bound = float(lost[0]) + 4 * frame_ms + (guard + 10240) / bol_rx.ELEM_RATE * 1e3 + \
        int(plus_value(spec, "poll_gap", 2000)) / CORE_RATE * 1e3 + 0.05
    figure(f"loss declared at {seen_ms:.3f} ms for a loss at {lost[0]} ms, bound {bound:.3f} ms "
           f"(four P1 slots and the gate)")
    if seen_ms <= float(lost[0]) or seen_ms > bound:
        fail(f"loss of lock seen at {seen_ms:.3f} ms, outside {lost[0]} to {bound:.3f} ms")
    if count["LOSS"] + count["SIG_LOSS"] == 0:
        # The core reset during re-acquisition clears the event counters. The
        # stand-in reports the loss only from EV_LOSS or EV_SIG_LOSS in the
        # interrupt status, so that report stands for the count there.
        if int(plus_value(spec, "reset_mode")) == 3:
            figure("event counters cleared by the core reset, loss taken from the interrupt "
                   "status read by the stand-in")
        else:
            fail("no EV_LOSS or EV_SIG_LOSS counted")
    p1_ms = float(back[0])
    total = int(back[2]) + float(back[3])
    figure(f"first P1 after the loss at {p1_ms:.3f} ms (signal back at {lost[1]} ms), offset "
           f"{total:+.4f} spacings, sent {spec['offset_p1_after']:+.4f}")
    if p1_ms < float(lost[1]) or abs(total - spec["offset_p1_after"]) > P1_OFFSET_TOL:
        fail("the first P1 event after the loss is not a P1 of the returned signal")
    frames = int(relock[2])
    figure(f"first data frame after the loss {relock[1]}, {frames} frames after that P1")
    if int(relock[1]) < 0 or frames > 3:
        fail(f"first data cell after the return {frames} frames after its first P1, at most 3")


def compare_fef(spec, dut, tx_frames, fefs, count, figure, fail):
    frames = sorted({key[0] for key, (stype, _) in dut.items() if stype == 2})
    figure(f"FEF parts sent {len(fefs)}, EV_FEF {count['FEF']}, EV_P1_MISS {count['P1_MISS']}, "
           f"data frames delivered {frames}")
    if count["FEF"] == 0:
        fail("no FEF P1 recognized")
    blanked = sum(1 for arg in spec["args"] if arg.startswith(("+blank_fef_p1=", "+blank_t2_p1=")))
    blanked = spec.get("misses_at_lock", blanked)
    if count["P1_MISS"] < blanked:
        fail(f"{blanked} P1s blanked at lock, {count['P1_MISS']} EV_P1_MISS counted")
    if frames:
        missing = [f for f in range(frames[0], frames[-1] + 1) if f not in frames]
        if missing:
            fail(f"frames {missing} not delivered between frames {frames[0]} and {frames[-1]}")
        after = [p["after"] for p in fefs if frames[0] <= p["after"] < frames[-1]]
        figure(f"T2 frames after a FEF delivered: {after}")
        if not after:
            fail("no FEF part fell between delivered frames")


# ---------------------------------------------------------------------------
# Captures and interrupts
# ---------------------------------------------------------------------------
def load_cir(path):
    """Impulse-response captures: tags and the {I, Q} mantissa of every tap."""
    captures = []
    for v, rows in read_blocks(path, "C ", 7):
        taps = np.array([complex(int(r[0]), int(r[1])) for r in rows])
        captures.append({"tag_frame": v[1], "frame": v[2], "symbol": v[3], "log2": v[4],
                         "exp": v[5], "woff": v[6], "taps": taps,
                         # 9999: the register read was refused
                         "exp2": v[8] if len(v) > 8 and v[8] != 9999 else None,
                         "stat_done": v[9] if len(v) > 9 else None,
                         "stat": v[10] if len(v) > 10 else None})
    return captures


def two_paths(power, width):
    """Strongest tap and the strongest one at least width taps from it, in delay order."""
    size = len(power)
    first = int(np.argmax(power))
    distance = np.abs((np.arange(size) - first + size // 2) % size - size // 2)
    rest = np.where(distance >= width, power, 0.0)
    second = int(np.argmax(rest))

    def signed(tap):
        return tap - size if tap >= 3 * size // 4 else tap

    paths = sorted([first, second], key=signed)
    return [signed(t) for t in paths], [float(power[t]) for t in paths]


def compare_cir(spec, build, truth, model, figure, fail):
    """Captured impulse response against the float receiver's and the channel.

    The receiver's response is the inverse transform of its time-filtered
    pilot columns of the captured symbol, zero-padded to the capture's size as
    the channel estimator pads its own. A path of delay tau lies at tap
    tau Dx M / N.
    """
    captures = load_cir(os.path.join(build, "cir_ch0.txt"))
    if not captures:
        fail("no impulse-response capture read")
        return
    tol = spec["cir"]
    n = 1 << truth["log2n"]
    columns = len(range(0, bol_rx.Frame(truth["log2n"], truth["guard"], truth["dx"], truth["dy"],
                                        truth["p2dx"], truth["np2"], truth["ldata"],
                                        truth["fc"]).ktot, truth["dx"]))
    size = max(512, 1 << int(np.ceil(np.log2(columns))))
    per_sample = truth["dx"] * size / n
    width = int(np.ceil(4 * size / columns))
    delay = spec["echo_delay"] * per_sample
    echo_db = plus_value(spec, "echo_db")
    advance = spec["guard"] // WINDOW_ADVANCE_DIV
    for index, cap in enumerate(captures):
        taps = cap["taps"]
        label = f"CIR capture {index + 1} (frame {cap['frame']} symbol {cap['symbol']})"
        if len(taps) != size or cap["log2"] != int(np.log2(size)):
            fail(f"{label}: {len(taps)} taps of a 2^{cap['log2']} job, {size} expected for "
                 f"{columns} columns")
            continue
        if not truth["np2"] <= cap["symbol"] < truth["np2"] + truth["ldata"]:
            fail(f"{label}: symbol {cap['symbol']} is not a data symbol")
        taps_at, power = two_paths(np.abs(taps) ** 2, width)
        spacing = taps_at[1] - taps_at[0]
        ratio = 10 * np.log10(power[1] / power[0])
        figure(f"{label}: paths at taps {taps_at[0]} and {taps_at[1]} ({taps_at[0] / per_sample:.2f} "
               f"and {taps_at[1] / per_sample:.2f} samples from the window start, advance "
               f"{advance}), spacing {spacing} taps for a {spec['echo_delay']}-sample echo "
               f"({delay:.1f} taps), echo {ratio:+.2f} dB for {echo_db:+.1f} dB sent, block "
               f"exponent {cap['exp']}, window offset {cap['woff']}")
        if abs(spacing - delay) > tol["taps"]:
            fail(f"{label}: paths {spacing} taps apart, {delay:.1f} expected, tolerance "
                 f"{tol['taps']} tap")
        if index == 0:
            ref = model.get("cir_columns")
            if not ref:
                fail(f"{label}: the float receiver gave no columns for the captured symbol")
                continue
            cols = np.array([complex(a, b) for a, b in ref])
            ref_power = np.abs(np.fft.ifft(cols, size) * size) ** 2
            ref_at, ref_pw = two_paths(ref_power, width)
            ref_ratio = 10 * np.log10(ref_pw[1] / ref_pw[0])
            figure(f"{label}: float receiver paths at taps {ref_at[0]} and {ref_at[1]}, echo "
                   f"{ref_ratio:+.2f} dB; block minus receiver {ratio - ref_ratio:+.2f} dB")
            if abs(ratio - ref_ratio) > tol["power_db"]:
                fail(f"{label}: echo {ratio:+.2f} dB against the receiver's {ref_ratio:+.2f} dB, "
                     f"tolerance {tol['power_db']} dB")
            if abs((taps_at[1] - taps_at[0]) - (ref_at[1] - ref_at[0])) > tol["taps"]:
                fail(f"{label}: path spacing {spacing} taps against the receiver's "
                     f"{ref_at[1] - ref_at[0]}")


def compare_cir_miso(spec, build, model, tx_frames, figure, fail):
    """Captures of a SISO, a MISO and a SISO symbol against the receiver.

    A MISO capture holds the even class of columns (H1 + H2) in words 0 to
    M2 - 1 at the exponent of G_CIR_TAG and the odd class (H1 - H2) in words
    M2 to 2 M2 - 1 at G_CIR_EXP2 (interface specification, section 5.1). The
    receiver's response of a class is the inverse transform of its columns
    of that class, zero-padded to M2. Each class is held to the tolerances of
    cir_capture, and the power of the odd class relative to the even class,
    which carries the two exponents, to the same power tolerance.
    """
    captures = load_cir(os.path.join(build, "cir_ch0.txt"))
    modes = ["SISO", "MISO", "SISO"]
    if len(captures) != len(modes):
        fail(f"{len(captures)} impulse-response captures read, {len(modes)} expected")
    tol = spec["cir_miso"]
    columns_at = model.get("cir_columns_at", {})
    for index, cap in enumerate(captures):
        info = tx_frames.get(cap["frame"])
        label = f"CIR capture {index + 1} (frame {cap['frame']} symbol {cap['symbol']})"
        if info is None:
            fail(f"{label}: the frame tag {cap['tag_frame']} names no frame sent")
            continue
        miso = bool(info.get("miso"))
        mode = "MISO" if miso else "SISO"
        if index < len(modes) and mode != modes[index]:
            fail(f"{label}: a {mode} frame, {modes[index]} expected")
        frame = bol_rx.Frame(info["log2n"], info["guard"], info["dx"], info["dy"], info["p2dx"],
                             info["np2"], info["ldata"], info["fc"])
        n = 1 << info["log2n"]
        columns = len(range(0, frame.ktot, info["dx"]))
        if not info["np2"] <= cap["symbol"] < info["np2"] + info["ldata"]:
            fail(f"{label}: symbol {cap['symbol']} is not a data symbol")
        done = cap["stat_done"] or 0
        stat = cap["stat"] or 0
        taps = cap["taps"]
        if miso:
            class_columns = [(columns + 1) // 2, columns // 2]
            size = max(512, 1 << int(np.ceil(np.log2(class_columns[0]))))
            count = 2 * size
        else:
            class_columns = [columns]
            size = max(512, 1 << int(np.ceil(np.log2(columns))))
            count = size
        figure(f"{label}: {mode}, Dx {info['dx']}, {columns} columns, {len(taps)} words of "
               f"2^{cap['log2']}-tap jobs, exponent {cap['exp']}, G_CIR_EXP2 {cap['exp2']}, "
               f"G_CIR_STAT {done:08x} at DONE and {stat:08x} after the interrupt")
        if len(taps) != count or cap["log2"] != int(np.log2(size)):
            fail(f"{label}: COUNT {len(taps)} and job size 2^{cap['log2']}, {count} words of "
                 f"2^{int(np.log2(size))}-tap jobs expected for {mode} with {columns} columns")
        for name, value in (("at DONE", done), ("after the interrupt", stat)):
            if value >> 16 != count or not value >> 2 & 1 or value & 3:
                fail(f"{label}: G_CIR_STAT {value:08x} {name}, DONE with COUNT {count} and "
                     "neither ARMED nor BUSY expected")
        if cap["exp2"] is None:
            fail(f"{label}: G_CIR_EXP2 not read, the read was refused")
        elif not miso and cap["exp2"] != 0:
            fail(f"{label}: G_CIR_EXP2 {cap['exp2']} after a SISO capture, 0 expected")
        if len(taps) != count or (miso and cap["exp2"] is None):
            continue
        ref = columns_at.get(f"{cap['frame']}:{cap['symbol']}")
        if not ref:
            fail(f"{label}: the float receiver gave no columns for the captured symbol")
            continue
        cols = np.array([complex(a, b) for a, b in ref])
        if miso:
            exps = [cap["exp"], cap["exp2"]]
            parts = [taps[:size] * 2.0 ** exps[0], taps[size:] * 2.0 ** exps[1]]
            refs = [np.fft.ifft(cols[0::2], size) * size, np.fft.ifft(cols[1::2], size) * size]
            names = ["even class", "odd class"]
            per_sample = 2 * info["dx"] * size / n
        else:
            parts = [taps * 2.0 ** cap["exp"]]
            refs = [np.fft.ifft(cols, size) * size]
            names = ["response"]
            per_sample = info["dx"] * size / n
        delay = spec["echo_delay"] * per_sample
        powers = []
        for part, ref_part, name, cls_columns in zip(parts, refs, names, class_columns):
            width = int(np.ceil(4 * size / cls_columns))
            at, pw = two_paths(np.abs(part) ** 2, width)
            ref_at, ref_pw = two_paths(np.abs(ref_part) ** 2, width)
            ratio = 10 * np.log10(pw[1] / pw[0])
            ref_ratio = 10 * np.log10(ref_pw[1] / ref_pw[0])
            figure(f"{label} {name}: paths at taps {at[0]} and {at[1]} (receiver {ref_at[0]} and "
                   f"{ref_at[1]}), {delay:.1f} taps apart sent; second path {ratio:+.2f} dB, "
                   f"receiver {ref_ratio:+.2f} dB, block minus receiver "
                   f"{ratio - ref_ratio:+.2f} dB")
            if abs((at[1] - at[0]) - delay) > tol["taps"]:
                fail(f"{label} {name}: paths {at[1] - at[0]} taps apart, {delay:.1f} expected, "
                     f"tolerance {tol['taps']} tap")
            if abs((at[1] - at[0]) - (ref_at[1] - ref_at[0])) > tol["taps"]:
                fail(f"{label} {name}: path spacing {at[1] - at[0]} taps against the "
                     f"receiver's {ref_at[1] - ref_at[0]}")
            if abs(ratio - ref_ratio) > tol["power_db"]:
                fail(f"{label} {name}: second path {ratio:+.2f} dB against the receiver's "
                     f"{ref_ratio:+.2f} dB, tolerance {tol['power_db']} dB")
            powers.append((float(np.sum(np.abs(part) ** 2)), float(np.sum(np.abs(ref_part) ** 2))))
        if miso:
            odd = 10 * np.log10(powers[1][0] / powers[0][0])
            ref_odd = 10 * np.log10(powers[1][1] / powers[0][1])
            figure(f"{label}: odd class power {odd:+.2f} dB from the even class at exponents "
                   f"{exps[0]} and {exps[1]}, receiver {ref_odd:+.2f} dB")
            if abs(odd - ref_odd) > tol["power_db"]:
                fail(f"{label}: odd class {odd:+.2f} dB from the even class against the "
                     f"receiver's {ref_odd:+.2f} dB, tolerance {tol['power_db']} dB")


def load_cells_exact(path):
    """Cells of the output dump as integers: I and Q in Q3.12, CSI as its
    binary16 word."""
    return read_cell_dump(path, lambda r: (int(round(float(r[0]) * 4096)),
                                           int(round(float(r[1]) * 4096)),
                                           int(np.float16(float(r[2])).view(np.uint16))))


def compare_con(build, truth, figure, fail):
    """Captured cells against the cells that left on the output port."""
    path = os.path.join(build, "con_ch0.txt")
    if not os.path.exists(path):
        fail("no constellation capture read")
        return
    port = load_cells_exact(os.path.join(build, "cells_ch0.txt"))
    port.update(load_cells_exact(os.path.join(build, "l1_ch0.txt")))
    frame = bol_rx.Frame(truth["log2n"], truth["guard"], truth["dx"], truth["dy"], truth["p2dx"],
                         truth["np2"], truth["ldata"], truth["fc"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    captures = 0
    i = 0
    while i < len(lines):
        if not lines[i].startswith("C "):
            i += 1
            continue
        v = [int(x) for x in lines[i].split()[1:]]
        index, tag_frame, sent_frame, sym, stype, k0, every, ctrl, count = v
        rows = [[int(x) for x in lines[i + 1 + k].split()] for k in range(count)]
        i += 1 + count
        captures += 1
        label = f"constellation capture {index + 1} (frame {sent_frame} symbol {sym})"
        want_type = (ctrl >> 4) & 7
        if stype != want_type:
            fail(f"{label}: type {stype}, {want_type} armed")
        if ctrl >> 29 & 1 and sym != (ctrl >> 16) & 0xFFF:
            fail(f"{label}: symbol {sym}, {(ctrl >> 16) & 0xFFF} armed")
        if ctrl >> 28 & 1 and tag_frame != (ctrl >> 8) & 0xFF:
            fail(f"{label}: frame tag {tag_frame}, {(ctrl >> 8) & 0xFF} armed")
        data = np.nonzero(frame.classes(sym) == bol_rx.CLS_DATA)[0]
        expected = list(range(k0, frame.ktot)) if every else [int(k) for k in data if k >= k0]
        carriers = [r[2] for r in rows]
        if carriers != expected:
            fail(f"{label}: {len(carriers)} carriers captured from {carriers[:1]}, "
                 f"{len(expected)} expected from {expected[:1]}")
            continue
        sent = port.get((sent_frame, sym))
        if sent is None:
            fail(f"{label}: the symbol did not leave on the output port")
            continue
        cells = dict(zip([int(k) for k in data], sent[1]))
        mismatched = [r[2] for r in rows if r[2] in cells and
                      (r[0], r[1], r[3]) != cells[r[2]]]
        compared = sum(1 for r in rows if r[2] in cells)
        figure(f"{label}: {count} cells from carrier {k0}{' every carrier' if every else ''}, "
               f"{compared} data cells compared with the output port, {len(mismatched)} differ")
        if mismatched:
            k = mismatched[0]
            row = [r for r in rows if r[2] == k][0]
            fail(f"{label}: {len(mismatched)} cells differ from the output port, first carrier "
                 f"{k}: captured {row[0]} {row[1]} CSI {row[3]}, port {cells[k]}")
        if compared != len([k for k in data if k >= k0]):
            fail(f"{label}: {compared} data cells compared, {len(data)} in the symbol")
    if captures == 0:
        fail("no constellation capture read")


def compare_irq(spec, sim_text, figure, fail):
    for ch, names in spec["irq"].items():
        seen = find(rf"ch{ch} interrupt sources seen and cleared:(.*)", sim_text)
        if seen is None:
            fail(f"ch{ch}: no interrupt figures in the simulation log")
            continue
        missing = [name for name in names if name not in seen.split()]
        if missing:
            fail(f"ch{ch}: interrupt sources not seen: {' '.join(missing)}")


# ---------------------------------------------------------------------------
# Channels at once
# ---------------------------------------------------------------------------
# channels: channels 1 and up, each with its own size, data symbols a frame,
# seed and carrier offset; elem_rate: the elementary rate of every channel;
# sched_check: no ring overrun and no late FFT job may be counted.
FULL_RATE = 12.0e6

SCALE_TESTS = {
    "t2_chan2": {
        "args": ["+snr=25"],
        "frames": 2,
        "channels": [{"fft": 10, "ldata": 16, "seed": 11, "cfo": 0.3}],
        "sched_check": True,
    },
    "t2_dvbt_chan2": {
        "args": ["+snr=25", "+ch1_dvbt=1", "+ch1_guard=64"],
        "frames": 1,
        "channels": [{"fft": 11, "ldata": 68, "seed": 11, "cfo": 0.0, "dvbt": True, "args": [],
                      "mer_model": {"dvbt": 0.2}}],
        "sched_check": True,
    },
    "t2_chan4_mixed": {
        "args": ["+snr=30"],
        "frames": 1,
        "elem_rate": FULL_RATE,
        "channels": [{"fft": 10, "ldata": 16, "seed": 11 + c, "cfo": 0.1 * c} for c in (1, 2, 3)],
        "sched_check": True,
    },
    "t2_chan4_32k": {
        "args": ["+snr=30"],
        "frames": 1,
        "elem_rate": FULL_RATE,
        "channels": [{"fft": 15, "ldata": 4, "seed": 11 + c, "cfo": 0.1 * c} for c in (1, 2, 3)],
        "sched_check": True,
    },
}


def run_model(build, ch, rate, adc_w, spec):
    adc = os.path.join(build, f"adc_ch{ch}.txt")
    if not os.path.exists(adc) or os.path.getsize(adc) == 0:
        return {"error": "no ADC samples dumped", "p1": []}
    default_rate = bol_rx.ELEM_RATE
    bol_rx.ELEM_RATE = rate
    if spec.get("cp_run"):
        first, count = spec["cp_run"]
        bol_rx.EXTRA_CP[:] = list(range(first, first + count))
    bol_rx.DECIM = bol_rx.ADC_RATE / rate
    try:
        frontend = (FRONTEND["dc"], FRONTEND["iq_gain_db"], FRONTEND["iq_phase_deg"], adc_w)
        # A CW at DC is removed with the ADC offset by the block's DC loop, so
        # the receiver takes the record mean then, as its blind front end does.
        if spec.get("blind_frontend"):
            frontend = None
        if spec.get("dvbt"):
            return bol_rx.run_dvbt(adc, os.path.join(build, f"tx_ch{ch}.txt"),
                                   advance_div=WINDOW_ADVANCE_DIV,
                                   wbank=int(plus_value(spec, "wbank", 1)), frontend=frontend,
                                   keep_cells=bool(spec.get("symbol_check")))
        if spec.get("cir_miso"):
            captured = [(cap["frame"], cap["symbol"])
                        for cap in load_cir(os.path.join(build, f"cir_ch{ch}.txt"))
                        if cap["frame"] >= 0]
            return bol_rx.run(adc, os.path.join(build, f"tx_ch{ch}.txt"),
                              advance_div=WINDOW_ADVANCE_DIV, frontend=frontend,
                              cir_symbols=captured)
        if spec.get("cir"):
            first = load_cir(os.path.join(build, f"cir_ch{ch}.txt"))
            if first and first[0]["frame"] >= 0:
                return bol_rx.run(adc, os.path.join(build, f"tx_ch{ch}.txt"), advance_div=WINDOW_ADVANCE_DIV,
                                  frontend=frontend,
                                  cir_symbol=(first[0]["frame"], first[0]["symbol"]))
        if spec.get("genie"):
            return bol_rx.run(adc, os.path.join(build, f"tx_ch{ch}.txt"), advance_div=WINDOW_ADVANCE_DIV,
                              frontend=frontend, sampling_ppm=spec["sro_ppm"],
                              genie_offset=spec["cfo"])
        tap_path = os.path.join(build, "taps_model.npz") if spec.get("taps") else None
        keep = bool(spec.get("cell_check")) or "mer_table" in spec or \
            bool(spec.get("symbol_check") and spec.get("echo_on"))
        step = None
        if spec.get("cfo_step"):
            step = (spec["step_sample"], spec["cfo_step"][1])
        # the testbench holds a fixed tuner whatever the block writes
        tuner = plus_value(spec, "vt_tuner_db", None) if spec.get("args") else None
        p2_spacing = int(plus_value(spec, "p2dx")) or None if spec.get("args") else None
        return bol_rx.run(adc, os.path.join(build, f"tx_ch{ch}.txt"), advance_div=WINDOW_ADVANCE_DIV,
                          frontend=frontend, tap_path=tap_path, keep_cells=keep, offset_step=step,
                          tuner_db=tuner, p2_spacing=p2_spacing)
    except (ValueError, IndexError, KeyError, ZeroDivisionError, TypeError) as err:
        return {"error": f"the model stopped: {type(err).__name__}: {err}", "p1": []}
    finally:
        bol_rx.ELEM_RATE = default_rate
        bol_rx.DECIM = bol_rx.ADC_RATE / default_rate


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True)
    parser.add_argument("--fft", default="1K")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="default",
                        help="build of the block, as in the Makefile: NCH=1,MAX_FFT_LOG2=13")
    parser.add_argument("--sim", choices=["compiled", "default", "verilator"], default=SIM_MODE)
    parser.add_argument("--verilator", action="store_true", help="the same as --sim verilator")
    parser.add_argument("--ldata", type=int, help="data symbols a frame, in place of the size's")
    parser.add_argument("--max-cycles", type=int,
                        help="stop a long run early at the watchdog; the test then fails")
    parser.add_argument("--trace-woff", action="store_true",
                        help="log the tags and window offset of every symbol of channel 0 at "
                             "the channel-estimator output to sim.log")
    parser.add_argument("--trace-gi", action="store_true",
                        help="log every guard-metric evaluation of channel 0 to sim.log")
    parser.add_argument("--compare-only", action="store_true",
                        help="compare the results of the last simulation again")
    args = parser.parse_args()

    start = time.time()
    table = dict(TESTS, **SCALE_TESTS)
    base = base_name(args.test, table)
    if base not in table:
        print(f"unknown test {args.test}; known: {', '.join(sorted(table))}")
        print("TEST FAILED")
        return 1
    spec = dict(table[base], name=args.test, seed=args.seed)
    if args.max_cycles:
        spec["max_cycles"] = args.max_cycles
    if args.trace_gi:
        spec["args"] = list(spec["args"]) + ["+trace_gi=1"]
    if args.trace_woff:
        spec["args"] = list(spec["args"]) + ["+trace_woff=1"]
    if args.ldata:
        spec["ldata"] = {parse_fft(args.fft): args.ldata}
    for arg in spec["args"]:
        if arg.startswith("+change_frame="):
            spec["change_frame"] = int(arg.split("=")[1])
        if arg.startswith("+back_frame="):
            spec["back_frame"] = int(arg.split("=")[1])
    log2n = parse_fft(args.fft)
    resolve(spec, log2n)
    params = parse_build(args.build)
    mode = "verilator" if args.verilator else args.sim
    if mode not in ("compiled", "default", "verilator"):
        print(f"unknown simulator setting {mode}")
        print("TEST FAILED")
        return 1
    channels = 1 + len(spec.get("channels", []))
    nch = params.get("NCH", 2)
    if channels > nch:
        print(f"the test needs {channels} channels, the build has {nch}")
        print("TEST FAILED")
        return 1
    build = os.path.join(ROOT, "build", "top", f"{args.test}_s{args.seed}")
    os.makedirs(build, exist_ok=True)
    rate = spec.get("elem_rate", bol_rx.ELEM_RATE)
    print(f"TEST {args.test}: FFT {1 << log2n}, seed {args.seed}, build {args.build}, "
          f"simulator setting {mode}, {channels} active channels at {rate / 1e6:.4f} MS/s")

    if args.compare_only:
        with open(os.path.join(build, "sim.log")) as log:
            text = log.read()
        code = 0 if "TB CHECKS PASSED" in text else 1
        sim_time = (0.0, 0.0)
    else:
        code, text, sim_time = simulate(build, log2n, args.seed, spec, mode, params)
    for line in text.splitlines():
        if line.startswith(("fw ", "event ", "TB ", "ERROR", "FATAL", "cell ", "l1 ",
                            "tools/sim")):
            print(line)

    failures, figures = check_log(spec, text, channels)
    model_start = time.time()
    for ch in range(channels):
        model_spec = spec if ch == 0 else dict(spec.get("channels")[ch - 1])
        if ch > 0 and not model_spec.get("dvbt"):
            model_spec = {}
        model = run_model(build, ch, rate, params.get("ADC_W", 12), model_spec)
        with open(os.path.join(build, f"model_ch{ch}.json"), "w") as handle:
            json.dump(model, handle, indent=1, default=float)
        more_failures, more_figures = compare(args.test, build, channel_spec(spec, ch), ch,
                                              model, text)
        failures += more_failures
        figures += more_figures
    model_time = time.time() - model_start

    if code != 0:
        failures.insert(0, f"simulator exit status {code}")
    for line in figures:
        print(line)
    print(f"FIGURE {args.test} wall time simulation {sim_time[0]:.0f} s, model {model_time:.0f} s, "
          f"total {time.time() - start:.0f} s; simulation processor time {sim_time[1]:.0f} s")
    for text_line in failures:
        print(f"FAIL {text_line}")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
