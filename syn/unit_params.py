#!/usr/bin/env python3
"""Parameters of one instance of an elaborated configuration.

Elaborates the configuration (nh_npu_smallcell by default) with slang and
prints the value of every overridable parameter of the instance at PATH
(a hierarchical path below the top, such as u_top.u_cmdproc or
u_top.u_vector.u_core.u_pipe.g_lane[0].u_lane). Synthesizing or laying out
the instance's module alone with these values builds the netlist that the
configuration holds at that place, since the values are the ones that the
wrappers above it pass and derive.

  --format yosys   NAME=VALUE ...  (syn/synth.tcl PARAMS, read_slang -G)
  --format dict    NAME VALUE ...  (the OpenROAD flow's VERILOG_TOP_PARAMS)

Values are printed as decimal integers; a sized literal is converted to
its decimal value, which the parameter's declared type narrows back to
the same bits. Exits non-zero when slang fails, the path names no
instance, or a value is not a plain integer.
"""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

SIZED = re.compile(r"^(\d+)'s?([dhbo])([0-9a-fA-F_]+)$")
BASES = {"d": 10, "h": 16, "b": 2, "o": 8}


def decimal(value):
    """Decimal text of a slang constant, or None if it is not an integer."""
    text = value.strip()
    if re.fullmatch(r"-?\d+", text):
        return text
    match = SIZED.match(text)
    if match:
        return str(int(match.group(3).replace("_", ""), BASES[match.group(2)]))
    return None


def instance_params(top, filelist, path):
    """(name, value) of each overridable parameter of top.path, in order."""
    with tempfile.TemporaryDirectory() as tmp:
        dump = os.path.join(tmp, "ast.json")
        cmd = ["slang", "--quiet", "--disable-instance-caching", "--top", top, "-f", filelist,
               "--ast-json", dump, "--ast-json-scope", top + "." + path]
        run = subprocess.run(cmd, capture_output=True, text=True, check=False)
        if run.returncode != 0:
            sys.exit("unit_params: slang failed:\n" + run.stdout + run.stderr)
        with open(dump, encoding="utf-8") as handle:
            text = handle.read().strip()
    if not text:
        sys.exit(f"unit_params: no instance {top}.{path}")
    node = json.loads(text)
    if node.get("kind") != "Instance":
        sys.exit(f"unit_params: {top}.{path} is a {node.get('kind')}, not an instance")
    params = []
    for member in node["body"]["members"]:
        if member.get("kind") != "Parameter" or member.get("isLocal"):
            continue
        value = decimal(member.get("value", ""))
        if value is None:
            sys.exit(f"unit_params: {path}.{member['name']} = {member.get('value')!r} "
                     "is not an integer")
        params.append((member["name"], value))
    return params


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("path", help="instance path below the top, e.g. u_top.u_regs")
    parser.add_argument("--top", default="nh_npu_smallcell")
    parser.add_argument("--filelist", default="rtl/nh_npu.f")
    parser.add_argument("--format", choices=("yosys", "dict"), default="yosys")
    args = parser.parse_args()
    params = instance_params(args.top, args.filelist, args.path)
    if args.format == "yosys":
        print(" ".join(f"{name}={value}" for name, value in params))
    else:
        print(" ".join(f"{name} {value}" for name, value in params))


if __name__ == "__main__":
    main()
