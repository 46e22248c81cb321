#!/usr/bin/env python3
# Reset-from-X testbench for a gate-level netlist

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="netlist that holds the top module")
    parser.add_argument("top", help="top module of the netlist")
    parser.add_argument("out", help="testbench to write")
    parser.add_argument("--check", action="append", default=[],
                        help="output to check: NAME, NAME:msb for its top bit, NAME:msb/N "
                        "for the top bit of each of N equal elements, NAME:top=K for its top "
                        "K bits, or NAME[BIT] and NAME[HIGH:LOW] for a part of it")
    parser.add_argument("--cycles", type=int, default=16, help="cycles checked after reset")
    args = parser.parse_args()

    # Read the port widths of the top module
    ports = {}
    inside = False
    with open(args.netlist) as handle:
        for line in handle:
            if line.startswith("module "):
                inside = re.match(r"module\s+" + re.escape(args.top) + r"\s*\(", line) is not None
            if not inside:
                continue
            match = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", line)
            if match:
                width = int(match.group(2)) - int(match.group(3)) + 1 if match.group(2) else 1
                ports[match.group(4)] = (match.group(1), width)
            if line.startswith("endmodule"):
                break
    if "clk" not in ports or "rst_n" not in ports:
        print(f"netsim_reset: {args.top} has no clk or rst_n port in {args.netlist}")
        return 1

    # Every output when none is named
    checks = args.check or [name for name, (kind, _) in ports.items() if kind == "output"]
    terms = []
    for check in checks:
        select = re.fullmatch(r"(\w+)\[(\d+)(?::(\d+))?\]", check)
        name, _, part = check.partition(":")
        if select:
            name = select.group(1)
        if name not in ports or ports[name][0] != "output":
            print(f"netsim_reset: {name} is not an output of {args.top}")
            return 1
        width = ports[name][1]
        if select:
            if max(int(bit) for bit in select.groups()[1:] if bit) >= width:
                print(f"netsim_reset: {check} is outside {name}, which has {width} bits")
                return 1
            terms.append((check, check))
        elif part == "":
            terms.append((check, name))
        elif part == "msb":
            terms.append((check, f"{name}[{width - 1}]"))
        elif re.fullmatch(r"msb/\d+", part) and width % int(part[4:]) == 0:
            step = width // int(part[4:])
            bits = ", ".join(f"{name}[{bit}]" for bit in range(width - 1, -1, -step))
            terms.append((check, "{" + bits + "}"))
        elif re.fullmatch(r"top=\d+", part) and 0 < int(part[4:]) <= width:
            terms.append((check, f"{name}[{width - 1}:{width - int(part[4:])}]"))
        else:
            print(f"netsim_reset: cannot read the check {check}")
            return 1

    lines = ["// Reset-from-X check, written by scripts/netsim_reset.py", "",
             "`timescale 1ns/10ps", "module tb_reset_x;", "  reg clk = 1'b0;",
             "  reg rst_n = 1'b0;"]
    for name, (kind, width) in ports.items():
        if name in ("clk", "rst_n"):
            continue
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if kind == "input":
            lines.append(f"  reg {vector}{name} = {width}'d0;")
        else:
            lines.append(f"  wire {vector}{name};")
    lines.append("  integer cycle;")
    lines.append("  integer errors = 0;")
    lines.append("")
    connections = ",\n".join(f"      .{name}({name})" for name in ports)
    lines.append(f"  {args.top} u_dut (\n{connections}\n  );")
    lines += ["", "  // Run the clock", "  always #5 clk = ~clk;", "",
              "  // Hold reset for four cycles, then check the outputs every cycle",
              "  initial begin",
              "    repeat (4) @(posedge clk);",
              "    #1 rst_n = 1'b1;",
              f"    for (cycle = 0; cycle < {args.cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    for label, expression in terms:
        lines.append(f"      if (^({expression}) === 1'bx) begin")
        lines.append(f"        $display(\"reset_x: cycle %0d {label} = %b\", cycle, {expression});")
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    lines += ["    end",
              f"    $display(\"reset_x: {len(terms)} outputs checked for {args.cycles} cycles, "
              "%0d unknown\", errors);",
              "    if (errors == 0) $display(\"TEST PASSED\");",
              "    else $display(\"TEST FAILED\");",
              "    $finish;",
              "  end", "", "endmodule"]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
