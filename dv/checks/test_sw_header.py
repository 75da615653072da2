"""The C register header sw/nh_npu_regs.h against the RTL definitions.

Every NH_* value macro defined in both sw/nh_npu_regs.h and the Verilog
include files rtl/include/nh_regs.vh and nh_defs.vh must have the same value,
and every register offset NH_REG_* / NH_RING_* of nh_regs.vh must exist in the
C header. Function-like macros are not compared.
"""

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
VH_FILES = [ROOT / "rtl" / "include" / "nh_regs.vh", ROOT / "rtl" / "include" / "nh_defs.vh"]
C_HEADER = ROOT / "sw" / "nh_npu_regs.h"

VH_DEFINE = re.compile(r"^\s*`define\s+(NH_\w+)\s+([^/\n]+)")
C_DEFINE = re.compile(r"^\s*#define\s+(NH_\w+)\s+([^/\n]+)")


def verilog_value(text):
    """Value of a Verilog constant such as 12'h0A0, 32'h4E48_4E50, 5'd3 or 64."""
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdbo])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
        return int(match.group(3), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def c_value(text):
    """Value of a C integer constant such as 0x0A0u, 12u or (1u << 3)."""
    text = text.strip()
    match = re.fullmatch(r"\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?", text)
    if match:
        return int(match.group(1), 0)
    match = re.fullmatch(r"\(\s*(\d+)[uU]?\s*<<\s*(\d+)\s*\)", text)
    if match:
        return int(match.group(1)) << int(match.group(2))
    return None


def parse(path, pattern, convert):
    values = {}
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match and "(" not in match.group(1):
            value = convert(match.group(2))
            if value is not None:
                values[match.group(1)] = value
    return values


def test_header_values_match_rtl():
    rtl = {}
    for path in VH_FILES:
        rtl.update(parse(path, VH_DEFINE, verilog_value))
    c_defs = parse(C_HEADER, C_DEFINE, c_value)
    common = sorted(set(rtl) & set(c_defs))
    assert len(common) >= 30, f"only {len(common)} names shared; header or parser broken"
    mismatches = [(n, rtl[n], c_defs[n]) for n in common if rtl[n] != c_defs[n]]
    assert not mismatches, f"values differ between RTL and C header: {mismatches}"


def test_header_has_every_register_offset():
    rtl = parse(VH_FILES[0], VH_DEFINE, verilog_value)
    c_defs = parse(C_HEADER, C_DEFINE, c_value)
    offsets = [n for n in rtl if n.startswith(("NH_REG_", "NH_RING_"))]
    assert offsets, "no register offsets parsed from nh_regs.vh"
    missing = [n for n in offsets if n not in c_defs]
    assert not missing, f"register offsets missing from the C header: {missing}"
