#!/usr/bin/env python3
# Unit netlist behind its RTL interface

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtl", help="RTL source of the unit")
    parser.add_argument("module", help="module name of the unit")
    parser.add_argument("out", help="folder for the wrapper and the RTL copy")
    parser.add_argument("--case", nargs=2, action="append", required=True,
                        metavar=("CONDITION", "RUN"), help="parameter condition and its run")
    parser.add_argument("--instance", action="append", required=True,
                        help="instance of the unit in spk_top")
    parser.add_argument("--testbench", default="dv/top/tb_top.sv")
    args = parser.parse_args()

    with open(args.rtl) as handle:
        source = handle.read()
    with open(args.testbench) as handle:
        testbench = handle.read()
    header = re.search(r"^module\s+" + args.module + r"\b.*?^\);", source, re.M | re.S)
    if header is None:
        print(f"netsim_wrap: no header of {args.module} in {args.rtl}")
        return 1
    header = header.group(0)
    parameters = re.findall(r"^\s*parameter\b.*?(\w+)\s*=", header, re.M)
    outputs = [re.findall(r"\w+", line.split("//")[0])[-1]
               for line in header.splitlines() if re.match(r"\s*output\b", line)]

    # Find the nets inside the unit that the testbench reads
    probes = set()
    for instance in args.instance:
        pattern = re.sub(r"\\\[.*?\\\]", r"\\[[^]]*\\]", re.escape(instance))
        probes.update(re.findall(r"u_dut\." + pattern + r"\.(\w+)", testbench))

    # Connect the netlist of this parameter set to the ports
    lines = [header, ""]
    for index, (condition, run) in enumerate(args.case):
        lines += [f"  {'end else ' if index else ''}if ({condition}) begin : g_gates",
                  f"    {run}_gates u_gates (.*);",
                  f"    initial $display(\"netsim: %m runs the netlist of {run}\");"]
    lines += ["  end", ""]

    # Read the probed nets from the RTL beside the netlist, which sees the same inputs
    if probes:
        overrides = ", ".join(f".{name}({name})" for name in parameters)
        unconnected = "".join(f", .{name}()" for name in outputs)
        lines.append(f"  {args.module}_rtl #({overrides}) u_rtl (.*{unconnected});")
        for name in sorted(probes):
            lines.append(f"  var type(u_rtl.{name}) {name};")
            lines.append(f"  assign {name} = u_rtl.{name};")
        with open(f"{args.out}/{args.module}_rtl.sv", "w") as handle:
            handle.write(re.sub(r"^module\s+" + args.module + r"\b", f"module {args.module}_rtl",
                                source, count=1, flags=re.M))
    with open(f"{args.out}/{args.module}_wrap.sv", "w") as handle:
        handle.write("\n".join(lines + ["endmodule", ""]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
