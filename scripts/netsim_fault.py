#!/usr/bin/env python3
# Faulty copy of the unit netlists of make synth, to show that a netlist run can fail
#
# Writes <out>/netlists with every netlist and commit of <work>/netlists linked, except the
# netlist of one run, which is copied with the output of one flop inverted. This is a
# deliberate test fault in a copy under build/; the netlists of make synth are not touched.

import argparse
import os
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", help="folder of make synth that holds netlists/")
    parser.add_argument("out", help="folder for the faulty copy, under build/")
    parser.add_argument("run", help="run whose netlist gets the fault")
    parser.add_argument("flop", help="instance name of the flop, as the netlist spells it")
    args = parser.parse_args()

    source = os.path.join(args.work, "netlists")
    target = os.path.join(args.out, "netlists")
    os.makedirs(target, exist_ok=True)
    for name in sorted(os.listdir(source)):
        if not name.endswith((".v", ".commit")) or name == f"{args.run}.v":
            continue
        link = os.path.join(target, name)
        if os.path.lexists(link):
            os.remove(link)
        os.symlink(os.path.abspath(os.path.join(source, name)), link)

    with open(os.path.join(source, f"{args.run}.v")) as handle:
        text = handle.read()

    # The flop's instance, up to the end of its port list
    found = re.search(r" \\" + re.escape(args.flop) + r"\s+\(", text)
    if found is None:
        print(f"netsim_fault: no flop {args.flop} in the netlist of {args.run}")
        return 1
    start = found.start()
    end = text.index(");", start)
    ports = text[start:end]
    match = re.search(r"\.(QN?)\(([^()]+)\)", ports)
    if match is None:
        print(f"netsim_fault: {args.flop} has no Q or QN output")
        return 1
    net = match.group(2).strip()
    ports = ports[:match.start(2)] + "netsim_fault_q" + ports[match.end(2):]
    text = text[:start] + ports + text[end:]

    # Declare the new net after the module header and drive the old one through an inverter
    header = re.search(r"^module .*?\);\n", text, re.M | re.S)
    text = text[:header.end()] + "  wire netsim_fault_q;\n" + text[header.end():]
    at = text.rindex("endmodule")
    text = (text[:at] + f"  INVx1_ASAP7_75t_R netsim_fault_inverter (.A(netsim_fault_q), "
            f".Y({net} ));\n" + text[at:])
    with open(os.path.join(target, f"{args.run}.v"), "w") as handle:
        handle.write(text)
    print(f"netsim_fault: {args.run} flop {args.flop} drives {net} through an inverter "
          f"in {target}/{args.run}.v")
    return 0


if __name__ == "__main__":
    sys.exit(main())
