#!/usr/bin/env python3
# Reset-from-X testbench of a netlist

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="netlist that holds the top module")
    parser.add_argument("top")
    parser.add_argument("out", help="testbench to write")
    parser.add_argument("--check", action="append", default=[],
                        help="output to check, whole (NAME), by the top bit of each of N equal "
                        "elements (NAME:msb/N) or by its top K bits (NAME:top=K)")
    args = parser.parse_args()

    # Read the port widths of the top module
    with open(args.netlist) as handle:
        module = re.search(r"^module\s+" + args.top + r"\s*\(.*?^endmodule", handle.read(), re.M | re.S)
    ports = {name: (kind, int(high) - int(low) + 1 if high else 1)
             for kind, high, low, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;",
                                                     module.group(0) if module else "", re.M)}
    if "clk" not in ports or "rst_n" not in ports:
        print(f"netsim_reset: {args.top} has no clk or rst_n port in {args.netlist}")
        return 1

    # Select the checked bits, every output when none is named
    terms = []
    for check in args.check or [name for name, (kind, _) in ports.items() if kind == "output"]:
        name, _, part = check.partition(":")
        kind, width = ports.get(name, ("", 0))
        elements = re.fullmatch(r"msb/(\d+)", part)
        top = re.fullmatch(r"top=(\d+)", part)
        if kind != "output":
            print(f"netsim_reset: {name} is not an output of {args.top}")
            return 1
        if part == "":
            terms.append((check, name))
        elif elements and width % int(elements.group(1)) == 0:
            step = width // int(elements.group(1))
            terms.append((check, "{" + ", ".join(f"{name}[{bit}]" for bit in range(width - 1, -1, -step)) + "}"))
        elif top and 0 < int(top.group(1)) <= width:
            terms.append((check, f"{name}[{width - 1}:{width - int(top.group(1))}]"))
        else:
            print(f"netsim_reset: cannot read the check {check}")
            return 1

    # Hold the inputs at zero and reset low for four cycles, then check the outputs for 16
    lines = ["`timescale 1ns/10ps", "module tb_reset_x;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    for name, (kind, width) in ports.items():
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if name not in ("clk", "rst_n"):
            lines.append(f"  reg {vector}{name} = 0;" if kind == "input" else f"  wire {vector}{name};")
    lines += ["  integer cycle, errors = 0;",
              f"  {args.top} u_dut ({', '.join(f'.{name}({name})' for name in ports)});",
              "  always #5 clk = ~clk;",
              "  initial begin",
              "    repeat (4) @(posedge clk);",
              "    #1 rst_n = 1'b1;",
              "    for (cycle = 0; cycle < 16; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    for label, expression in terms:
        lines += [f"      if (^({expression}) === 1'bx) begin",
                  f"        $display(\"reset_x: cycle %0d {label} = %b\", cycle, {expression});",
                  "        errors = errors + 1;",
                  "      end"]
    lines += ["    end",
              f"    $display(\"reset_x: {len(terms)} outputs checked for 16 cycles, %0d unknown\", errors);",
              "    if (errors == 0) $display(\"TEST PASSED\");",
              "    else $display(\"TEST FAILED\");",
              "    $finish;",
              "  end",
              "endmodule"]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
