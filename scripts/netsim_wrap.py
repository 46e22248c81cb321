#!/usr/bin/env python3
# Wrapper that puts a unit netlist behind its RTL interface

import argparse
import re
import sys


# Split a port list on its top-level commas
def split_ports(text):
    parts, depth, current = [], 0, ""
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    parts.append(current)
    return [part.strip() for part in parts if part.strip()]


# Read the parameters and ports of a module header
def read_header(header):
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", header, flags=re.S)
    body = text[text.index("module") :]
    parameters = re.findall(r"\bparameter\s+(?:\w+(?:::\w+)?\s+)?(\w+)\s*=", body)
    start = 0
    if "#(" in body:
        depth = 0
        for index in range(body.index("#(") + 1, len(body)):
            depth += {"(": 1, ")": -1}.get(body[index], 0)
            if depth == 0:
                start = index + 1
                break
    ports_text = body[body.index("(", start) + 1 : body.rindex(")")]
    ports = []
    for declaration in split_ports(ports_text):
        match = re.fullmatch(r"(input|output)\s+(.*?)\s*\b(\w+)", declaration, re.S)
        if not match:
            return parameters, None, declaration
        kind = " ".join(match.group(2).split()) or "logic"
        ports.append((match.group(1), kind, match.group(3)))
    return parameters, ports, None


# Find the declaration of an internal net in the module body
def find_declaration(source, name):
    pattern = r"^\s*(\w+(?:::\w+)?(?:\s*\[[^\]]*\])*)\s+" + re.escape(name) + r"\s*;"
    match = re.search(pattern, source, re.M)
    return " ".join(match.group(1).split()) if match else None


# Collect the local typedefs and localparams that a declaration needs, in source order
def local_definitions(source, text, found=None):
    found = {} if found is None else found
    for word in set(re.findall(r"\b[A-Za-z_]\w*\b", text)):
        if word in found:
            continue
        pattern = (r"^[ \t]*(?:typedef\b[^;]*\b" + word + r"\s*;|localparam\b[^;=]*\b" + word +
                   r"\s*=[^;]*;)")
        match = re.search(pattern, source, re.M)
        if match:
            found[word] = (match.start(), " ".join(match.group(0).split()))
            local_definitions(source, match.group(0).split(word, 1)[0] + "=" +
                              match.group(0).split("=", 1)[-1], found)
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtl", help="RTL source of the unit")
    parser.add_argument("module", help="module name of the unit")
    parser.add_argument("out", help="wrapper to write")
    parser.add_argument("--case", nargs=2, action="append", default=[],
                        metavar=("CONDITION", "GATES"),
                        help="parameter condition and the netlist module it takes")
    parser.add_argument("--probe", action="append", default=[],
                        help="internal net of the RTL that the testbench reads")
    parser.add_argument("--beside", metavar="RTL_OUT",
                        help="keep the RTL beside the netlist, renamed and written here, and "
                        "take the outputs of the netlist only when +NETSIM_GATES names the unit")
    args = parser.parse_args()

    with open(args.rtl) as handle:
        source = handle.read()

    # Copy the module header, parameters and ports as they are
    match = re.search(r"^module\s+" + re.escape(args.module) + r"\b.*?^\);", source,
                      re.M | re.S)
    if not match:
        print(f"netsim_wrap: no header of {args.module} in {args.rtl}")
        return 1
    parameters, ports, bad = read_header(match.group(0))
    if ports is None:
        print(f"netsim_wrap: cannot read the port {bad!r} of {args.module}")
        return 1
    outputs = [(kind, name) for direction, kind, name in ports if direction == "output"]
    lines = [f"// {args.module} with its netlist inside, written by scripts/netsim_wrap.py", "",
             match.group(0), ""]

    # Find the internal nets that the testbench probes
    probes = []
    for name in args.probe:
        kind = find_declaration(source, name)
        if kind is None:
            print(f"netsim_wrap: no declaration of {name} in {args.rtl}")
            return 1
        probes.append((kind, name))

    # Connect the netlist straight to the ports, or to nets of its own beside the RTL
    suffix = "_gates" if args.beside else ""
    # Repeat the local types of the probes
    body = source[match.end() :]
    definitions = local_definitions(body, " ".join(kind for kind, _ in probes))
    if definitions:
        lines.append("  // Local types of the probed nets")
        for _, statement in sorted(definitions.values()):
            lines.append(f"  {statement}")
        lines.append("")

    if args.beside:
        lines.append("  // Outputs of the netlist and of the RTL")
        for kind, name in outputs:
            lines.append(f"  {kind} {name}_gates;")
            lines.append(f"  {kind} {name}_rtl;")
        lines.append("")
    connections = ", ".join(f".{name}({name}{suffix if direction == 'output' else ''})"
                            for direction, _, name in ports)

    # Pick the netlist by parameter set
    lines.append("  // Netlist of this parameter set")
    if args.beside:
        lines.append("  bit gates_on;")
    for index, (condition, gates) in enumerate(args.case):
        keyword = "if" if index == 0 else "end else if"
        lines.append(f"  {keyword} ({condition}) begin : g_gates")
        lines.append(f"    {gates} u_gates ({connections});")
        if args.beside:
            run = gates[: -len("_gates")] if gates.endswith("_gates") else gates
            lines.append(f"    initial gates_on = listed(\"{run}\");")
    lines.append("  end else begin : g_gates")
    if args.beside:
        lines.append("    initial gates_on = 0;")
    else:
        lines.append(f"    initial $fatal(1, \"{args.module}: no netlist for this parameter set\");")
    lines.append("  end")
    lines.append("")

    if args.beside:
        # Run the RTL on the same inputs
        overrides = ", ".join(f".{name}({name})" for name in parameters)
        overrides = f" #({overrides})" if overrides else ""
        rtl_connections = ", ".join(f".{name}({name}{'_rtl' if direction == 'output' else ''})"
                                    for direction, _, name in ports)
        lines.append("  // RTL on the same inputs")
        lines.append(f"  {args.module}_rtl{overrides} u_rtl ({rtl_connections});")
        lines.append("")

        # Take the netlist when the plusarg names its run, its unit or all
        lines += [
            "  // Tell whether +NETSIM_GATES names this netlist",
            "  function automatic bit listed(string run);",
            "    string list;",
            "    int first;",
            "    bit found;",
            "    found = 0;",
            "    if ($value$plusargs(\"NETSIM_GATES=%s\", list)) begin",
            "      first = 0;",
            "      for (int i = 0; i <= list.len(); i++) begin",
            "        if (i == list.len() || list[i] == \",\") begin",
            f"          if (list.substr(first, i - 1) inside {{run, \"{args.module}\", \"all\"}})"
            " found = 1;",
            "          first = i + 1;",
            "        end",
            "      end",
            "    end",
            f"    if (found) $display(\"netsim: %m, %s from its netlist\", run);",
            "    return found;",
            "  endfunction",
            "",
            "  // Select the outputs"]
        for _, name in outputs:
            lines.append(f"  assign {name} = gates_on ? {name}_gates : {name}_rtl;")
        lines.append("")
        if probes:
            lines.append("  // The netlist has no such nets, so these probes read the RTL beside it")
            for kind, name in probes:
                lines.append(f"  {kind} {name};")
                lines.append(f"  assign {name} = u_rtl.{name};")
            lines.append("")
    elif probes:
        lines.append("  // The netlist has no such nets, so these probes read zero")
        for kind, name in probes:
            lines.append(f"  {kind} {name};")
            lines.append(f"  assign {name} = '0;")
        lines.append("")
    lines.append("endmodule")

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # Write the RTL under its new name
    if args.beside:
        renamed, count = re.subn(r"^module\s+" + re.escape(args.module) + r"\b",
                                 f"module {args.module}_rtl", source, count=1, flags=re.M)
        if count != 1:
            print(f"netsim_wrap: cannot rename {args.module} in {args.rtl}")
            return 1
        with open(args.beside, "w") as handle:
            handle.write(renamed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
