#!/usr/bin/env python3
"""Put a synthesized netlist behind its RTL module's own header.

Testbenches instantiate the unit with parameters, which a netlist lacks. The
netlist's module is renamed and a wrapper with the RTL header (parameters,
imports, typed ports) instantiates it. The wrapper stops the simulation when a
testbench asks for other parameters than the netlist was built with.
"""

import argparse
import re
import sys
from pathlib import Path


def rtl_header(source, module):
    lines = source.read_text().splitlines()
    start = next((i for i, line in enumerate(lines) if re.match(rf"module\s+{module}\b", line)), None)
    if start is None:
        sys.exit(f"{source}: no module {module}")
    for end in range(start, len(lines)):
        if re.match(r"\s*\)\s*;", lines[end]):
            return lines[start:end + 1]
    sys.exit(f"{source}: the port list of {module} has no end")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", required=True, type=Path)
    parser.add_argument("--module", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path, help="folder for the renamed netlist and the wrapper")
    parser.add_argument("parameters", nargs="*", help="NAME=VALUE the netlist was built with")
    args = parser.parse_args()

    inner = f"{args.module}_netlist"
    netlist, count = re.subn(rf"^module\s+{args.module}\s*\(", f"module {inner}(",
                             args.netlist.read_text(), flags=re.MULTILINE)
    if count != 1:
        sys.exit(f"{args.netlist}: {count} modules named {args.module}")
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / f"{inner}.v").write_text(netlist)

    wrapper = rtl_header(args.rtl, args.module)
    wrapper.append("")
    wrapper.append("  initial begin")
    for parameter in args.parameters:
        name, value = parameter.split("=", 1)
        wrapper.append(f"    if ({name} != {value}) $fatal(1, \"{args.module}: netlist built with {name} = {value}\");")
    wrapper.append("  end")
    wrapper.append("")
    wrapper.append(f"  {inner} u_netlist (.*);")
    wrapper.append("")
    wrapper.append("endmodule")
    (args.out / f"{args.module}_wrapper.sv").write_text("\n".join(wrapper) + "\n")


if __name__ == "__main__":
    main()
