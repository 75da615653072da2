#!/usr/bin/env python3
"""Port adapter of a synthesized netlist for gate-level simulation.

The synthesis script splits every port into single-bit ports (Yosys
``splitnets -ports``), so the netlist's top module has ports such as
``\\m_axi_awaddr[3]`` where the RTL has the vector ``m_axi_awaddr``. This
script reads the port declarations of the netlist's top module and writes a
wrapper module with the RTL's vector ports, connected bit by bit to the
netlist by name, so that testbenches written against the RTL ports drive
the netlist unchanged. It adds no logic.

    nh_gls_wrap.py NETLIST TOP WRAPPER OUT.v

It fails when the top module is missing, has no ports, or a split vector
has a gap in its bit indices.
"""

import re
import sys
from pathlib import Path

DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
BIT = re.compile(r"^\\(\w+)\[(\d+)\]$")


def top_ports(netlist, top):
    """[(direction, base name, [bit indices] or None for a scalar)] in the
    order of the declarations of module ``top``."""
    ports = {}
    order = []
    inside = False
    start = re.compile(rf"^module\s+{re.escape(top)}\s*\(")
    with open(netlist) as text:
        for line in text:
            if not inside:
                inside = bool(start.match(line))
                continue
            if line.startswith("endmodule"):
                break
            match = DECL.match(line)
            if not match:
                continue
            direction, msb, lsb, name = match.groups()
            bit = BIT.match(name)
            if bit:
                base, index = bit.group(1), [int(bit.group(2))]
            elif msb is not None:
                lo, hi = sorted((int(msb), int(lsb)))
                base, index = name, list(range(lo, hi + 1))
            else:
                base, index = name.lstrip("\\"), None
            if base not in ports:
                ports[base] = [direction, None if index is None else []]
                order.append(base)
            if index is not None:
                ports[base][1].extend(index)
    if not inside:
        raise SystemExit(f"nh_gls_wrap: module {top} not found in {netlist}")
    if not order:
        raise SystemExit(f"nh_gls_wrap: module {top} has no ports")
    result = []
    for base in order:
        direction, bits = ports[base]
        if bits is not None:
            bits = sorted(bits)
            if bits != list(range(bits[0], bits[0] + len(bits))):
                raise SystemExit(f"nh_gls_wrap: port {base} has a gap in its bits")
        result.append((direction, base, bits))
    return result


def wrapper(ports, top, name, netlist):
    lines = [
        f"// {name}: vector-port adapter of the synthesized {top} netlist",
        "// (written by dv/gls/nh_gls_wrap.py from the netlist's port list; no logic).",
        "`timescale 1ps / 1ps",
        "",
        f"module {name} (",
    ]
    decls = []
    for direction, base, bits in ports:
        rng = "" if bits is None else f"[{bits[-1]}:{bits[0]}] "
        decls.append(f"    {direction} wire {rng}{base}")
    lines.append(",\n".join(decls))
    lines += [");", "", f"  {top} u_netlist ("]
    conns = []
    for _, base, bits in ports:
        if bits is None:
            conns.append(f"      .{base}({base})")
        else:
            conns += [f"      .\\{base}[{i}] ({base}[{i}])" for i in bits]
    lines.append(",\n".join(conns))
    lines += ["  );", "", "endmodule", ""]
    return "\n".join(lines)


def main(argv):
    if len(argv) != 5:
        raise SystemExit(__doc__)
    netlist, top, name, out = argv[1:]
    ports = top_ports(netlist, top)
    Path(out).write_text(wrapper(ports, top, name, netlist))
    width = sum(1 if bits is None else len(bits) for _, _, bits in ports)
    print(f"nh_gls_wrap: {name}: {len(ports)} ports, {width} bits of {top}")


if __name__ == "__main__":
    main(sys.argv)
