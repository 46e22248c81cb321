#!/usr/bin/env python3
# Unique module names for one unit netlist

import re
import sys


def main():
    if len(sys.argv) != 5:
        print("usage: netlist_rename.py NETLIST DESIGN RUN OUTPUT")
        return 2
    netlist, design, run, output = sys.argv[1:]
    with open(netlist) as handle:
        text = handle.read()

    # Name the top module by its run and every other module under the run
    names = re.findall(r"^\s*module\s+(\\\S+|[\w$]+)", text, re.M)
    if design not in names:
        print(f"netlist_rename: no module {design} in {netlist}")
        return 1
    mapping = {}
    for name in names:
        mapping[name] = run if name == design else "\\" + run + "__" + name.lstrip("\\")

    # Rewrite definitions and instances
    def rename(match):
        name = match.group(2)
        if name not in mapping:
            return match.group(0)
        return match.group(1) + mapping[name] + (" " if mapping[name].startswith("\\") else "")

    text = re.sub(r"^(\s*(?:module\s+)?)(\\\S+|[\w$]+)(?=[\s(;])", rename, text, flags=re.M)

    with open(output, "w") as handle:
        handle.write(text)
    print(f"netlist_rename: {run} from {design}, {len(names)} modules")
    return 0


if __name__ == "__main__":
    sys.exit(main())
