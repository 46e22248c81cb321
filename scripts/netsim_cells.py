#!/usr/bin/env python3
# Cell forms of unit netlists for simulation

import argparse
import itertools
import os
import re
import subprocess
import sys

OPERATORS = {"and": " & ", "or": " | ", "xor": " ^ "}
INSTANCE = re.compile(r"\s+(\w+)\s+(\\\S+ |\S+)\s*\(\s*$")
CONNECTION = re.compile(r"\s*\.(\w+)\((.*)\),?\s*$")
EDGE_PINS = ("CLK", "RESETN", "SETN")


# Read the function part of every cell model
def read_models(paths):
    models = {}
    primitives = ""
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        primitives += "".join(re.findall(r"`ifdef _udp_def_\w+\n.*?`endif\n", text, re.S))
        for name, body in re.findall(r"^module (\w+) \(.*?\);\n(.*?)^endmodule", text, re.S | re.M):
            function = re.search(r"// Function\n(.*?)(?:// Timing|\Z)", body, re.S)
            if function is None:
                continue
            gates = re.findall(r"^\s*(\w+)\s*\((.*)\)\s*;", function.group(1), re.M)
            gates = [(kind, [term.strip().removeprefix("delayed_") for term in terms.split(",")])
                     for kind, terms in gates]
            models[name] = {
                "body": body[:function.end(1)],
                "inputs": re.findall(r"\w+", " ".join(re.findall(r"^\s*input\s+(.*?);", body, re.M))),
                "outputs": re.findall(r"\w+", " ".join(re.findall(r"^\s*output\s+(.*?);", body, re.M))),
                "gates": gates,
                "sequential": any(kind not in ("and", "or", "xor", "not", "buf") for kind, _ in gates),
            }
    return models, primitives


# Compose the gates that drive one net into one expression of the cell inputs
def expression(model, net):
    if net in model["inputs"]:
        return "{" + net + "}"
    if "'" in net:
        return net
    kind, terms = next(gate for gate in model["gates"] if gate[1][0] == net)
    operands = [expression(model, term) for term in terms[1:]]
    if kind == "not":
        return f"~{operands[0]}"
    if kind == "buf":
        return operands[0]
    return "(" + OPERATORS[kind].join(operands) + ")"


# Evaluate the gates that drive one net on levels of 0, 1 and x
def level(model, net, inputs):
    if net in inputs:
        return inputs[net]
    if "'" in net:
        return net[-1]
    kind, terms = next(gate for gate in model["gates"] if gate[1][0] == net)
    levels = [level(model, term, inputs) for term in terms[1:]]
    if kind in ("not", "buf"):
        return {"0": "1", "1": "0"}.get(levels[0], "x") if kind == "not" else levels[0]
    if kind == "xor":
        return "x" if "x" in levels else str(levels.count("1") % 2)
    dominant = "0" if kind == "and" else "1"
    return dominant if dominant in levels else "x" if "x" in levels else levels[0]


# Write one output of a cell of several gates as a UDP, whose missing rows give x
def table(name, model, output):
    rows = []
    for levels in itertools.product("01x", repeat=len(model["inputs"])):
        value = level(model, output, dict(zip(model["inputs"], levels)))
        if value != "x":
            rows.append(f"    {' '.join(levels)} : {value};")
    inputs = ", ".join(model["inputs"])
    return (f"primitive {name}_{output} ({output}, {inputs});\n  output {output};\n  input {inputs};\n"
            "  table\n" + "\n".join(rows) + "\n  endtable\nendprimitive\n")


# Write one cell instance as assignments for Verilator, and as UDPs for Icarus
def forms(name, model, nets):
    assigns, udps = [], []
    for output in model["outputs"]:
        if output in nets:
            assigns.append(f"  assign {nets[output]}= {expression(model, output).format(**nets)};\n")
            if len(model["gates"]) > 1 and model["inputs"]:
                pins = ", ".join(nets[pin] for pin in [output] + model["inputs"])
                udps.append(f"  {name}_{output} ({pins});\n")
            else:
                udps.append(assigns[-1])
    return "".join(assigns), "".join(udps)


# Write one form of a cell as a module of its own, 0 for Verilator and 1 for Icarus
def form_module(name, model, side):
    pins = {port: port + " " for port in model["outputs"] + model["inputs"]}
    lines = [f"module {name}_form ({', '.join(model['outputs'] + model['inputs'])});",
             f"  output {', '.join(model['outputs'])};"]
    if model["inputs"]:
        lines.append(f"  input {', '.join(model['inputs'])};")
    return "\n".join(lines) + "\n" + forms(name, model, pins)[side] + "endmodule\n"


# Rewrite the combinational cells of a netlist into both forms
def rewrite(netlist, out, models, used):
    edges = set()
    composed = {}
    base = os.path.basename(netlist)
    with open(netlist) as source, open(f"{out}/verilator/{base}", "w") as verilator, \
            open(f"{out}/icarus/{base}", "w") as icarus:
        lines = iter(source)
        for line in lines:
            if re.match(r"\s*\(\*.*\*\)\s*$", line):
                continue
            match = INSTANCE.match(line)
            model = models.get(match.group(1)) if match else None
            if model is None:
                verilator.write(line)
                icarus.write(line)
                continue
            used.add(match.group(1))
            block = [line]
            nets = {}
            for line in lines:
                block.append(line)
                if re.match(r"\s*\);", line):
                    break
                connection = CONNECTION.match(line)
                if connection is None:
                    sys.exit(f"netsim_cells: cannot read '{line.strip()}' in {netlist}")
                nets[connection.group(1)] = connection.group(2).strip() + " "
            if model["sequential"]:
                edges.update(nets[pin] for pin in EDGE_PINS if pin in nets)
                verilator.write("".join(block))
                icarus.write("".join(block))
                continue
            if len(model["gates"]) > 1:
                composed.update((nets[output], match.group(1)) for output in model["outputs"]
                                if output in nets)
            for handle, text in zip((verilator, icarus), forms(match.group(1), model, nets)):
                handle.write(text)

    # Refuse a cell of several gates on a clock or reset pin
    # Neither form shows the zero-width glitches between the gates of the model, and on an
    # edge pin such a glitch would change the state.
    for net in edges & composed.keys():
        sys.exit(f"netsim_cells: {composed[net]} drives the clock or reset net {net.strip()} in {netlist}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="folder for the rewritten netlists and cell files")
    parser.add_argument("netlists", nargs="+")
    parser.add_argument("--models", nargs="+", required=True, help="cell models of the platform")
    parser.add_argument("--liberty", nargs="+", required=True, help="Liberty files of the cells")
    args = parser.parse_args()

    models, primitives = read_models(args.models)
    used = set()
    for folder in ("verilator", "icarus"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)
    for netlist in args.netlists:
        rewrite(netlist, args.out, models, used)
    sequential = sorted(name for name in used if models[name]["sequential"])
    combinational = sorted(used - set(sequential))
    print(f"netsim_cells: {len(args.netlists)} netlists, {len(combinational)} combinational "
          f"and {len(sequential)} sequential cell types")

    # Write the cells for Icarus, the flops as the function part of their models
    def flop(name, suffix=""):
        body = re.sub(r"^\s*wire delayed_.*\n", "", models[name]["body"], flags=re.M)
        ports = ", ".join(models[name]["outputs"] + models[name]["inputs"])
        return f"module {name}{suffix} ({ports});\n{body.replace('delayed_', '')}endmodule\n"

    tables = "".join(table(name, models[name], output) for name in combinational
                     for output in models[name]["outputs"]
                     if len(models[name]["gates"]) > 1 and models[name]["inputs"])
    with open(os.path.join(args.out, "icarus", "cells.v"), "w") as out:
        out.write("`timescale 1ns/10ps\n" + primitives + tables + "".join(map(flop, sequential)))

    # Compare the Icarus form of every cell with its model, on each input of 0, 1, x and z and
    # then on random steps for the flops
    # A buffer form passes z where its model gives x. Both are unknown and every reader takes z
    # as x, so the two count as equal.
    width = max(len(models[name]["inputs"]) for name in used)
    lines = ["`timescale 1ns/10ps", tables, "".join(flop(name, "_form") for name in sequential),
             "".join(form_module(name, models[name], 1) for name in combinational),
             "module tb_cells;", f"  reg [{width - 1}:0] in;", "  reg [3:0] levels = 4'bzx10;",
              "  integer code, value, bit, errors = 0;"]
    compares = []
    for number, name in enumerate(combinational + sequential):
        for side in ("model", "form"):
            outputs = [f"{side}{number}_{port}" for port in models[name]["outputs"]]
            pins = [f".{port}({net})" for port, net in zip(models[name]["outputs"], outputs)]
            pins += [f".{port}(in[{bit}])" for bit, port in enumerate(models[name]["inputs"])]
            lines += [f"  wire {', '.join(outputs)};",
                      f"  {name}{'_form' if side == 'form' else ''} {side}{number} ({', '.join(pins)});"]
        compares += [(name, f"model{number}_{port}", f"form{number}_{port}")
                     for port in models[name]["outputs"]]
    lines += ["  initial begin",
              f"    for (code = 0; code < {4 ** width + 20000}; code = code + 1) begin",
              f"      value = code < {4 ** width} ? code : $random;",
              f"      for (bit = 0; bit < {width}; bit = bit + 1)",
              "        in[bit] = levels[(value >> (2 * bit)) & 3];",
              "      #1;"]
    for name, model_net, form_net in compares:
        unknown = f"^{model_net} === 1'bx && ^{form_net} === 1'bx"
        lines += [f"      if ({model_net} !== {form_net} && !({unknown})) begin",
                  f"        $display(\"cells: {name} gives %b, its form %b, inputs %b\", "
                  f"{model_net}, {form_net}, in);",
                  "        errors = errors + 1;",
                  "      end"]
    lines += ["    end", "    $display(\"cells: %0d differences\", errors);", "    $finish;", "  end",
              "endmodule"]
    with open(os.path.join(args.out, "check.v"), "w") as out:
        out.write("\n".join(lines) + "\n")
    compare = subprocess.run(f"iverilog -o {args.out}/check.vvp -s tb_cells {args.out}/check.v "
                             f"{' '.join(args.models)} && vvp -n {args.out}/check.vvp",
                             shell=True, capture_output=True, text=True).stdout
    for line in [line for line in compare.splitlines() if line.startswith("cells:")][:10]:
        print(line)
    if "cells: 0 differences" not in compare:
        print("netsim_cells: a cell form differs from its model")
        return 1

    # Prove the Verilator form of every cell equal to its Liberty function
    with open(os.path.join(args.out, "forms.v"), "w") as out:
        out.write("".join(form_module(name, models[name], 0) for name in combinational))
    script = [f"read_liberty -ignore_miss_func {path}" for path in args.liberty]
    script.append(f"read_verilog {os.path.join(args.out, 'forms.v')}")
    for name in combinational:
        script += [f"miter -equiv -flatten -make_assert {name} {name}_form miter_{name}",
                   f"sat -verify -prove-asserts -show-ports miter_{name}"]

    # Write every flop of the platform for Verilator from its Liberty function
    # The file is the same whatever the netlists use, so the libraries built on it stay valid.
    flops = " ".join(name for name in sorted(models) if models[name]["sequential"])
    script += [f"select -none; select {flops}",
               f"write_verilog -noattr -selected {os.path.join(args.out, 'verilator', 'cells.v')}"]
    log = os.path.join(args.out, "cells.log")
    with open(log, "w") as handle:
        status = subprocess.run(["yosys", "-p", "; ".join(script)], stdout=handle,
                                stderr=subprocess.STDOUT).returncode
    if status != 0:
        print(f"netsim_cells: a cell form differs from its Liberty function, see {log}")
        return 1
    print(f"netsim_cells: {len(combinational)} forms proved equal to their Liberty functions")
    return 0


if __name__ == "__main__":
    sys.exit(main())
