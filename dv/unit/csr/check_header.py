#!/usr/bin/env python3
# ============================================================================
# check_header.py : software header against the include files
# ============================================================================
"""Every localparam of bol_regs.vh, and the table, flag, event, symbol type
and output field names of bol_defs.vh, must appear in sw/bol_regs.h as
BOL_<name> with the same value. Configuration and control vector fields
(CFG_*_LSB, CTL_*_LSB) appear as BOL_<field>_REG and BOL_<field>_SHIFT, and
where the header gives a mask it must match the field width. Masks of one
register must not overlap, and every configuration field must hold the
largest value listed in NEED."""
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
DEFS_PREFIXES = ("TBL_", "CF_", "EV_", "OUT_", "OU_", "STYPE_")

# vector widths of the hardware only, with no meaning for software
SKIP = {"CFG_W": "width of the configuration vector",
        "CTL_W": "width of the control vector",
        "STYPE_W": "tag field width"}

# Largest value each configuration field must hold over every FFT size and
# guard of DVB-T2 and DVB-T at elementary rates up to 12 MS/s
NEED = {
    "CFG_LOG2": (15, "32K"),
    "CFG_GI": (4864, "32K at 19/128"),
    "CFG_DX": (32, "largest Dx of the specification"),
    "CFG_DY": (16, "PP8"),
    "CFG_P2DX": (6, "P2 pilots of SISO 32K"),
    "CFG_LDATA": (2757, "1K at 1/16 in a 250 ms frame at 12 MS/s"),
    "CFG_NP2": (16, "1K"),
    "CFG_FEFINT": (255, "8-bit FEF_INTERVAL"),
    "CFG_FEFLEN": (3000000, "250 ms FEF part at 12 MS/s"),
    "CFG_KTOT": (27841, "32K extended"),
    "CFG_CDATA": (27841, "bounded by K_total"),
    "CFG_CFC": (27841, "bounded by K_total"),
    "CFG_CP2": (27841, "bounded by K_total"),
    "CFG_SEED": (2047, "11-bit reference sequence register"),
}
WIDTH_OF = {"CFG_CDATA": "CFG_CIDX_W", "CFG_CFC": "CFG_CIDX_W", "CFG_CP2": "CFG_CIDX_W"}


def verilog_int(text):
    text = text.replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdbo])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
        return str(int(match.group(3), base))
    return text


def parse_vh(path, values):
    names = []
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0]
            match = pattern.search(line)
            if not match:
                if "localparam" in line:
                    sys.exit(f"{path}: unparsed line: {line.strip()}")
                continue
            name, expr = match.groups()
            expr = re.sub(r"\d*'[hdbo][0-9a-fA-F_]+", lambda m: verilog_int(m.group(0)), expr)
            try:
                values[name] = int(eval(expr, {}, dict(values)))
            except Exception as err:  # an expression the checker cannot read fails the test
                sys.exit(f"{path}: cannot evaluate {name} = {expr}: {err}")
            names.append(name)
    return names


def parse_h(path):
    defines = {}
    pattern = re.compile(r"#define\s+(BOL_\w+)\s+(.+?)\s*$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.split("/*")[0].rstrip())
            if not match or "(" in match.group(1):
                continue
            name, value = match.groups()
            if value.startswith("("):
                continue
            value = value.rstrip("uU")
            if re.fullmatch(r"0[xX][0-9a-fA-F]+|\d+", value):
                defines[name] = int(value, 0)
            elif value in defines:
                defines[name] = defines[value]
            else:
                sys.exit(f"{path}: unparsed define {name} {value}")
    return defines


def main():
    values = {}
    defs_names = parse_vh(os.path.join(ROOT, "rtl/include/bol_defs.vh"), values)
    regs_names = parse_vh(os.path.join(ROOT, "rtl/include/bol_regs.vh"), values)
    header = parse_h(os.path.join(ROOT, "sw/bol_regs.h"))
    names = [n for n in defs_names if n.startswith(DEFS_PREFIXES)] + regs_names
    errors = []
    compared = 0
    for name in names:
        if name in SKIP:
            print(f"skipped {name}: {SKIP[name]}")
            continue
        value = values[name]
        vector = re.fullmatch(r"(CFG|CTL)_(\w+)_LSB", name)
        if vector:
            base = name[:-4]
            reg, shift = header.get(f"BOL_{base}_REG"), header.get(f"BOL_{base}_SHIFT")
            if reg is None or shift is None:
                errors.append(f"{name}: BOL_{base}_REG or _SHIFT missing")
                continue
            index = reg // 4 if vector.group(1) == "CFG" else (reg - values["CTL_BASE"]) // 4
            if 32 * index + shift != value:
                errors.append(f"{name} = {value}: header gives register {reg:#x} bit {shift}")
            width = values.get(f"{base}_W")
            mask = header.get(f"BOL_{base}_MASK")
            if mask is not None and width is not None and mask != ((1 << width) - 1) << shift:
                errors.append(f"BOL_{base}_MASK {mask:#x} does not match width {width}")
            if mask is not None and (mask >> shift) & ((mask >> shift) + 1):
                errors.append(f"BOL_{base}_MASK {mask:#x} is not one field at bit {shift}")
            compared += 1
            continue
        key = name if name.startswith("BOL_") else "BOL_" + name
        if key not in header:
            errors.append(f"{name}: {key} missing from the header")
        elif header[key] != value:
            errors.append(f"{name} = {value:#x}, header {key} = {header[key]:#x}")
        compared += 1
    # every field holds the largest value it must carry
    for base, (need, reason) in NEED.items():
        width = values.get(WIDTH_OF.get(base, f"{base}_W"))
        if width is None:
            errors.append(f"{base}: no width in the include file")
        elif need > (1 << width) - 1:
            errors.append(f"{base}: {width} bits cannot hold {need} ({reason})")
        compared += 1

    # fields of one register never overlap and stay inside it
    owners = {}
    for name, value in values.items():
        vector = re.fullmatch(r"(CFG|CTL)_(\w+)_LSB", name)
        if not vector:
            continue
        base = name[:-4]
        mask = header.get(f"BOL_{base}_MASK")
        if mask is None:
            continue
        shift = header.get(f"BOL_{base}_SHIFT", 0)
        if mask >> 32 or mask & ((1 << shift) - 1):
            errors.append(f"BOL_{base}_MASK {mask:#x} has bits below its shift or above bit 31")
        reg = (vector.group(1), value // 32)
        for other, other_mask in owners.get(reg, []):
            if mask & other_mask:
                errors.append(f"BOL_{base}_MASK overlaps BOL_{other}_MASK")
        owners.setdefault(reg, []).append((base, mask))

    for error in errors:
        print("MISMATCH", error)
    print(f"FIGURE header names compared {compared}, mismatches {len(errors)}")
    if errors:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
