#!/usr/bin/env python3
# ============================================================================
# gen_cell.py : carrier stream and expected cells for tb_cell
# ============================================================================
"""Writes the stimulus and the expected output of the cell mapper test.

The carrier classes come from the pattern rules applied to the project's
table set (dv/model/bol_tables.py), written here independently of the RTL
classifier: P2 pilots every P2 spacing, closing-symbol pilots every Dx,
scattered pilots from the scattered-pilot listing, then continual pilots
(T2 data and DVB-T symbols, from the list of the bank's pilot pattern),
reserved tones (T2, when enabled) and TPS (DVB-T), edges always pilots.

Files, one record a line, hexadecimal fields separated by spaces:
  tbl.hex    carrier flag words
  cpl.hex    address and word of every continual-pilot list entry, both banks
  cfg.hex    24 words, bank 0 then bank 1, register n of a bank on line n
  beats.hex  k first last cls re im csi sym stype frm bank disc out_en pulse pfrm
             restart (gi_part_frm = pfrm at this beat, gi_part_start when pulse
             is set, and a restart of the channel before the beat when restart
             is set)
  cell.hex   data user last, cells expected on the demapper port
  l1.hex     data user last, cells expected on the L1 port
  done.hex   bank of every expected frame-done pulse, in order
  disc.hex   count of expected discontinuity pulses
  part.hex   count of expected dropped partial-frame symbols
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "../../model"))
import bol_tables as tables  # noqa: E402

CLS_DATA, CLS_SP, CLS_CP, CLS_P2P, CLS_TPS, CLS_RT = 0, 1, 2, 3, 4, 5
ST_P2, ST_DATA, ST_FC, ST_TDATA = 1, 2, 3, 4
MAX_FFT_LOG2 = 15


def classes(ktot, stype, sym, bank, cp, rt, tps):
    k = np.arange(ktot)
    cls = np.full(ktot, CLS_DATA)
    pilot = np.zeros(ktot, dtype=bool)
    pilot[[0, ktot - 1]] = True
    if stype == ST_P2:
        pilot |= (k % bank["p2dx"]) == 0
        pilot_cls = CLS_P2P
    elif stype == ST_FC:
        pilot |= (k % bank["dx"]) == 0
        pilot_cls = CLS_P2P
    else:
        pilot[tables.scattered_pilots(ktot, bank["dx"], bank["dy"], sym)] = True
        pilot_cls = CLS_SP
    is_cp = np.isin(k, cp[bank["pp"]]) & (stype in (ST_DATA, ST_TDATA)) & (bank["ldata"] != 0)
    is_rt = np.isin(k, rt) if bank["rt"] else np.zeros(ktot, dtype=bool)
    is_tps = np.isin(k, tps) if stype == ST_TDATA else np.zeros(ktot, dtype=bool)
    cls[is_tps] = CLS_TPS
    cls[is_rt & (stype != ST_TDATA)] = CLS_RT
    cls[is_cp] = CLS_CP
    cls[pilot] = pilot_cls
    return cls


def bank_words(bank, log2n, ktot, dvbt):
    words = [0] * 12
    words[0] = dvbt | (log2n << 1) | (bank["miso"] << 6) | (bank["rt"] << 18) | (1 << 17)
    words[1] = 1 << 7
    words[2] = bank["dx"] | (bank["dy"] << 6) | (bank["p2dx"] << 11)
    words[3] = bank["ldata"] | (bank["np2"] << 12)
    words[4] = ktot
    words[9] = bank["cdata"] | (bank["cfc"] << 16)
    words[10] = bank["cp2"]
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", choices=["t2", "dvbt", "dvbt_part", "dvbt_lock", "dvbt_lock_edge", "disc"],
                        default="t2")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cp-low", action="store_true",
                        help="continual pilots also at carriers 0, 1 and 2 of every list")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    dvbt = int(args.mode not in ("t2", "disc"))
    log2n = 11 if dvbt else 10
    ktot = tables.k_total(log2n)
    cp = {pp: tables.cp_positions(log2n, pp=pp) for pp in range(9)}
    # entry 0 of every list at carrier 0, where the walk starts, and two
    # adjacent carriers after it
    if args.cp_low:
        cp = {pp: np.union1d(cp[pp], [0, 1, 2]) for pp in cp}
    rt = tables.rt_positions(log2n) if not dvbt else np.array([], dtype=int)
    tps = tables.tps_positions(log2n) if dvbt else np.array([], dtype=int)

    # partial frames: frame number -> (frame, symbol index) at whose first
    # beat the start pulse is raised
    pulses = {}
    restarts = set()
    if args.mode == "disc":
        # Bank 0 is an acquisition configuration (CFG_LDATA zero), bank 1 a
        # full one. The discontinuity flag is given per symbol. Flagged
        # acquisition data symbols leave on no port, so the next P2 takes the
        # flag to the L1 port and the first data symbol after lock to the
        # demapper port. A flagged data symbol leaves the flag pending for the
        # L1 port and a flagged P2 for the demapper port. Frame 6 drops an
        # unflagged data symbol by the output enable, frame 7 has two flagged
        # data symbols in a row, and the channel restarts before frames 10
        # and 13, the first time with a flag pending on both ports.
        banks = [dict(dx=6, dy=4, p2dx=3, np2=1, ldata=0, rt=1, miso=0),
                 dict(dx=6, dy=4, p2dx=3, np2=1, ldata=4, rt=1, miso=0)]
        frames = [(0, 1, range(0, 5), [1] * 5, [0] * 5),
                  (1, 0, range(0, 3), [0] * 3, [0, 1, 1]),
                  (2, 0, range(0, 3), [0] * 3, [0] * 3),
                  (3, 1, range(0, 5), [1] * 5, [0] * 5),
                  (4, 1, range(0, 5), [1] * 5, [0, 0, 1, 0, 0]),
                  (5, 1, range(0, 5), [1] * 5, [1, 0, 0, 0, 0]),
                  (6, 1, range(0, 5), [1, 1, 0, 1, 1], [0] * 5),
                  (7, 1, range(0, 5), [1] * 5, [0, 1, 1, 0, 0]),
                  (8, 1, range(0, 5), [1] * 5, [0] * 5),
                  (9, 0, range(0, 3), [0] * 3, [0, 1, 0]),
                  (10, 0, range(0, 3), [0] * 3, [1, 0, 0]),
                  (11, 1, range(0, 5), [1] * 5, [0] * 5),
                  (12, 1, range(0, 3), [1] * 3, [0] * 3),
                  (13, 1, range(0, 5), [1] * 5, [0] * 5),
                  (14, 1, range(0, 5), [0, 1, 1, 1, 1], [0] * 5),
                  (15, 1, range(0, 5), [1] * 5, [0] * 5)]
        restarts = {(10, 0), (13, 0)}
        # The enable rises at symbol 1 of frame 14 with the frame counter at
        # 15, so symbols 1 to 4 of frame 14 are dropped as before the first
        # locked frame and the first data symbol of frame 15 takes the flag.
        counter_from = {(14, 1): 15}
    elif args.mode == "dvbt_part":
        banks = [dict(dx=3, dy=4, p2dx=3, np2=0, ldata=6, rt=0, miso=0),
                 dict(dx=3, dy=4, p2dx=3, np2=0, ldata=6, rt=0, miso=1)]
        # A locked frame cut by a write, a partial frame, a locked frame with
        # the flag, two partial frames in a row, a locked frame cut after one
        # symbol between two partial frames whose second pulse comes before
        # its cells (dropped with them), and frames after the range closed.
        frames = [(0, 0, range(0, 6), [1] * 6, 1),
                  (1, 0, range(0, 3), [1] * 3, 0),
                  (2, 0, range(3, 6), [1] * 3, 1),
                  (3, 1, range(0, 6), [1] * 6, 0),
                  (4, 1, range(2, 6), [1] * 4, 1),
                  (5, 1, range(4, 6), [1] * 2, 1),
                  (6, 1, range(0, 6), [1] * 6, 0),
                  (7, 1, range(5, 6), [1] * 1, 1),
                  (8, 1, range(0, 1), [1] * 1, 0),
                  (9, 1, range(1, 6), [1] * 5, 1),
                  (10, 0, range(0, 6), [1, 1, 0, 1, 1, 1], 0),
                  (11, 0, range(0, 6), [1] * 6, 0)]
        pulses = {2: (1, 1), 4: (3, 5), 5: (4, 0), 7: (6, 3), 9: (7, 0)}
    elif args.mode in ("dvbt_lock", "dvbt_lock_edge"):
        # The full configuration is in bank 0 from the start. Frame 1 holds
        # symbols of the running count, and lock comes at the start of frame
        # 2 while symbols 13 to 15 of frame 1 are still ahead of the unit, so
        # the frame counter already reads 2 when the enable rises.
        banks = [dict(dx=3, dy=4, p2dx=3, np2=0, ldata=8, rt=0, miso=0),
                 dict(dx=3, dy=4, p2dx=3, np2=0, ldata=8, rt=0, miso=1)]
        # In dvbt_lock_edge the enable rises in the cycle in which the first
        # carrier of symbol 13 is at the classifier output (code 2).
        rise = 2 if args.mode == "dvbt_lock_edge" else 1
        frames = [(1, 0, range(10, 16), [0, 0, 0, rise, 1, 1], 1),
                  (2, 0, range(0, 8), [1] * 8, 0),
                  (3, 0, range(0, 3), [1] * 3, 0)]
        counter_from = {(1, 3): 2}
    elif dvbt:
        banks = [dict(dx=3, dy=4, p2dx=3, np2=0, ldata=6, rt=0, miso=0),
                 dict(dx=3, dy=4, p2dx=3, np2=0, ldata=5, rt=0, miso=1)]
        # (frame, bank, symbols present, out_en per symbol, disc of the first)
        frames = [(0, 0, range(0, 6), [0, 1, 1, 1, 1, 1], 1),
                  (1, 1, range(0, 3), [1, 1, 0], 0),
                  (2, 1, range(0, 5), [1, 1, 1, 1, 1], 1)]
    else:
        banks = [dict(dx=6, dy=4, p2dx=3, np2=1, ldata=4, rt=1, miso=0),
                 dict(dx=12, dy=2, p2dx=6, np2=2, ldata=3, rt=0, miso=1)]
        frames = [(0, 0, range(0, 5), [0, 0, 1, 1, 1], 1),
                  (1, 1, range(0, 5), [1, 1, 1, 1, 1], 0),
                  (2, 0, range(0, 3), [1, 1, 1], 0),
                  (3, 1, range(0, 5), [1, 1, 0, 1, 1], 1)]

    # expected data-cell counts from the listing, per symbol type and bank
    def stype_of(bank, sym):
        if dvbt:
            return ST_TDATA
        if sym < bank["np2"]:
            return ST_P2
        return ST_FC if sym == bank["np2"] + bank["ldata"] - 1 else ST_DATA

    for bank in banks:
        bank["pp"] = 0 if dvbt else tables.pilot_pattern(bank["dx"], bank["dy"])
    for bank in banks:
        bank["cdata"], bank["cfc"], bank["cp2"] = 0, 0, 0
        counts = {}
        for sym in range(bank["np2"] + bank["ldata"]):
            stype = stype_of(bank, sym)
            count = int(np.sum(classes(ktot, stype, sym, bank, cp, rt, tps) == CLS_DATA))
            counts.setdefault(stype, set()).add(count)
        # a count is programmed only where every symbol of the type agrees
        for stype, name in ((ST_DATA, "cdata"), (ST_TDATA, "cdata"), (ST_FC, "cfc"),
                            (ST_P2, "cp2")):
            if stype in counts and len(counts[stype]) == 1:
                bank[name] = counts[stype].pop()

    os.makedirs(args.out, exist_ok=True)
    beats, cells, l1, done = [], [], [], []
    discs = 0
    drops = 0
    open_frame = None
    # the cell mapper's partial-frame range, as specified
    part_lo, part_hi, part_open = 0, 0, False
    # The discontinuity flag pending for each port. The stream follows a
    # restart, which leaves it pending on both.
    pend_l1, pend_data = True, True
    pulse_at = {where: number for number, where in pulses.items()}
    # the frame counter on gi_part_frm, where the mode gives it, and the
    # first locked frame taken from it when the output enable rises
    counter = None
    lock_frame, lock_wait, out_en_before = 0, False, 0
    for frame, bank_index, symbols, out_en, disc_given in frames:
        bank = banks[bank_index]
        last_sym = bank["np2"] + bank["ldata"] - 1
        for position, sym in enumerate(symbols):
            stype = stype_of(bank, sym)
            cls = classes(ktot, stype, sym, bank, cp, rt, tps)
            if isinstance(disc_given, list):
                disc = disc_given[position]
            else:
                disc = disc_given if position == 0 else 0
            restart = int((frame, position) in restarts)
            if restart:
                pend_l1, pend_data = True, True
                part_open = False
                open_frame = None
            pulse_frame = pulse_at.get((frame, position))
            # the pulse reaches the unit before this symbol's classifier output
            if pulse_frame is not None:
                if not part_open:
                    part_lo = pulse_frame
                part_hi = pulse_frame
                part_open = True
            after = part_open and 0 < ((frame - part_hi) & 0xFF) < 128
            hit = part_open and ((frame - part_lo) & 0xFF) <= ((part_hi - part_lo) & 0xFF)
            if after:
                part_open = False
            if args.mode in ("dvbt_lock", "dvbt_lock_edge", "disc"):
                counter = counter_from.get((frame, position), counter if counter is not None
                                           else frame)
            pfrm = pulse_frame if pulse_frame is not None else (counter or 0)
            if out_en[position] and not out_en_before:
                lock_frame, lock_wait = pfrm, True
            out_en_before = out_en[position]
            reached = not lock_wait or ((frame - lock_frame) & 0xFF) < 128
            if reached:
                lock_wait = False
            passes = bool(out_en[position]) and not hit and reached
            if out_en[position] and hit and reached:
                drops += 1
            # each port takes the flag on the first symbol that leaves on it
            to_l1_sym = stype in (ST_P2, ST_TDATA)
            data_kind = stype != ST_P2
            leaves_data = data_kind and passes
            flag_l1 = int(pend_l1 or bool(disc))
            flag_data = int(pend_data or bool(disc))
            discs += int((flag_l1 and to_l1_sym) or (flag_data and leaves_data))
            pend_l1 = bool(flag_l1) and not to_l1_sym
            pend_data = (not leaves_data) if data_kind else bool(flag_data)
            if open_frame is not None and open_frame[0] != frame:
                done.append(open_frame[1])
            open_frame = (frame, bank_index)
            re = rng.integers(-32768, 32768, ktot)
            im = rng.integers(-32768, 32768, ktot)
            csi = rng.integers(0, 65536, ktot)
            index_cell, index_l1 = 0, 0
            sym_cells, sym_l1 = [], []
            for k in range(ktot):
                pulse = int(k == 0 and pulse_frame is not None)
                beats.append(f"{k & 0xFFFF:x} {int(k == 0)} {int(k == ktot - 1)} {cls[k]:x} "
                             f"{re[k] & 0xFFFF:x} {im[k] & 0xFFFF:x} {csi[k]:x} {sym:x} "
                             f"{stype:x} {frame:x} {bank_index:x} {disc:x} "
                             f"{out_en[position]:x} {pulse:x} "
                             f"{pfrm & 0xFF:x} {int(k == 0 and restart)}")
                keep = cls[k] == CLS_DATA or (stype == ST_TDATA and cls[k] == CLS_TPS)
                to_l1 = stype == ST_P2 or (stype == ST_TDATA and cls[k] == CLS_TPS)
                if not keep or (not to_l1 and not passes):
                    continue
                data = (int(csi[k]) << 32) | ((int(im[k]) & 0xFFFF) << 16) | (int(re[k]) & 0xFFFF)
                index = index_l1 if to_l1 else index_cell
                # the testbench sets the split flag on these data cells and
                # the CSI-invalid flag on these carriers
                split = int(cls[k] == CLS_DATA and k % 11 == 5)
                invalid = int(k % 13 == 7)
                flag = flag_l1 if to_l1 else flag_data
                user = (index | (sym << 15) | (stype << 27) | (frame << 30) | (flag << 38)
                        | (bank["miso"] << 39) | (invalid << 40) | (split << 41))
                (sym_l1 if to_l1 else sym_cells).append([data, user, 0])
                if to_l1:
                    index_l1 += 1
                else:
                    index_cell += 1
            for group in (sym_cells, sym_l1):
                if group:
                    group[-1][2] = 1
            cells += sym_cells
            l1 += sym_l1
            if sym == last_sym:
                done.append(bank_index)
                open_frame = None

    def dump(name, rows):
        with open(os.path.join(args.out, name), "w") as handle:
            for row in rows:
                handle.write(row + "\n")

    dump("tbl.hex", [f"{w:08x}" for w in tables.cflag_words(log2n, dvbt=bool(dvbt))])
    depth = 1 << (MAX_FFT_LOG2 - 5)
    dump("cpl.hex", [f"{index * depth + entry:x} {word:08x}" for index, bank in enumerate(banks)
                     for entry, word in enumerate([int(k) for k in cp[bank["pp"]]]
                                                  + [tables.CPL_END])])
    dump("cfg.hex", [f"{w:08x}" for b in banks for w in bank_words(b, log2n, ktot, dvbt)])
    dump("beats.hex", beats)
    dump("cell.hex", [f"{d:012x} {u:010x} {t:x}" for d, u, t in cells])
    dump("l1.hex", [f"{d:012x} {u:010x} {t:x}" for d, u, t in l1])
    dump("done.hex", [f"{b:x}" for b in done])
    dump("disc.hex", [f"{discs:x}"])
    dump("part.hex", [f"{drops:x}"])
    print(f"beats {len(beats)}, cells {len(cells)}, L1 cells {len(l1)}, frame ends {len(done)}, "
          f"partial-frame symbols dropped {drops}")


if __name__ == "__main__":
    main()
