#!/usr/bin/env python3
# Wrapper that puts a unit netlist behind its RTL interface

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtl", help="RTL source of the unit")
    parser.add_argument("module", help="module name of the unit")
    parser.add_argument("out", help="wrapper to write")
    parser.add_argument("--case", nargs=2, action="append", default=[],
                        metavar=("CONDITION", "GATES"),
                        help="parameter condition and the netlist module it takes")
    parser.add_argument("--zero", action="append", default=[],
                        help="internal net of the RTL that the testbench reads, tied to zero")
    args = parser.parse_args()

    with open(args.rtl) as handle:
        source = handle.read()

    # Copy the module header, parameters and ports as they are
    match = re.search(r"^module\s+" + re.escape(args.module) + r"\b.*?^\);", source,
                      re.M | re.S)
    if not match:
        print(f"netsim_wrap: no header of {args.module} in {args.rtl}")
        return 1
    lines = [f"// {args.module} with its netlist inside, written by scripts/netsim_wrap.py", "",
             match.group(0), ""]

    # Declare the internal nets that the testbench probes
    if args.zero:
        lines.append("  // The netlist has no such nets, so these probes read zero")
        for declaration in args.zero:
            lines.append(f"  {declaration} = '0;")
        lines.append("")

    # Pick the netlist by parameter set
    lines.append("  // Netlist of this parameter set")
    for index, (condition, gates) in enumerate(args.case):
        keyword = "if" if index == 0 else "end else if"
        lines.append(f"  {keyword} ({condition}) begin : g_gates")
        lines.append(f"    {gates} u_gates (.*);")
    lines.append("  end else begin : g_gates")
    lines.append(f"    initial $fatal(1, \"{args.module}: no netlist for this parameter set\");")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
