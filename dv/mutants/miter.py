#!/usr/bin/env python3
"""Writes a miter of one module with and without a mutant, for a proof from reset with sby.

The two copies of the module are renamed, given the same inputs and held in reset in the first
cycle. From the second cycle on every output must be equal, except those that the rules qualify:
  valid=DATA:VALID  DATA is compared only while VALID is high,
  after=DATA:PULSE  DATA is compared from the first cycle in which PULSE is high on, until the
                    next reset.
The outputs VALID and PULSE themselves are compared in every cycle.
"""

import argparse
import json
import os
import re
import subprocess
import sys


def read_list(tree, filelist):
    files = []
    for line in open(os.path.join(tree, filelist)):
        line = line.strip()
        if line and not line.startswith(("#", "//")):
            files.append(line)
    return files


def renamed_copy(source, module, name, target):
    text = open(source).read()
    text, count = re.subn(r"\bmodule\s+%s\b" % re.escape(module), "module " + name, text)
    if count != 1:
        sys.exit(f"miter: module {module} found {count} times in {source}")
    with open(target, "w") as handle:
        handle.write(text)


def module_ports(files, module, work):
    listing = os.path.join(work, "ports.f")
    with open(listing, "w") as handle:
        handle.write("\n".join(files) + "\n")
    netlist = os.path.join(work, "ports.json")
    script = (f"read_slang -D SYNTHESIS --top {module} -f {listing}; hierarchy -top {module}; "
              f"write_json {netlist}")
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0:
        sys.exit(f"miter: yosys could not read {module}:\n{result.stderr[-2000:]}")
    ports = json.load(open(netlist))["modules"][module]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]


def unpacked_types(files, module, work):
    listing = os.path.join(work, "ports.f")
    tree = os.path.join(work, "ports_ast.json")
    result = subprocess.run(["slang", "-q", "--top", module, "-f", listing, "--ast-json", tree,
                             "--ast-json-scope", module], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"miter: slang could not read {module}:\n{result.stdout[-2000:]}")
    types = {}

    def walk(node):
        if isinstance(node, dict):
            if node.get("kind") == "Port" and "$" in str(node.get("type", "")):
                types[node["name"]] = re.sub(r"^\d+ ", "", node["type"])
            for value in node.values():
                walk(value)
        elif isinstance(node, list):
            for value in node:
                walk(value)

    walk(json.load(open(tree)))
    return types


def parse_rules(words):
    rules = {}
    for word in words:
        kind, _, pairs = word.partition("=")
        if kind not in ("valid", "after") or not pairs:
            sys.exit(f"miter: rule {word} is neither valid=DATA:VALID nor after=DATA:PULSE")
        for pair in pairs.split(","):
            data, _, qualifier = pair.partition(":")
            if not data or not qualifier:
                sys.exit(f"miter: rule {word} has no qualifier for {data}")
            rules[data] = (kind, qualifier)
    return rules


def width(bits):
    return "" if bits == 1 else f"[{bits - 1}:0] "


def write_miter(path, module, ports, unpacked, rules, clock, reset):
    names = {name for name, _, _ in ports}
    for data, (_, qualifier) in rules.items():
        for name in (data, qualifier):
            if name not in names:
                sys.exit(f"miter: {module} has no port {name}")
    inputs = [(n, b) for n, d, b in ports if d == "input"]
    outputs = [(n, b) for n, d, b in ports if d == "output"]
    if (clock, 1) not in inputs or (reset, 1) not in inputs:
        sys.exit(f"miter: {module} has no one-bit inputs {clock} and {reset}")
    for name, _ in outputs:
        if name in unpacked:
            sys.exit(f"miter: output {name} of {module} is an unpacked array")
    lines = ["module bmcr_mutant_miter ("]
    lines += [f"    input logic {width(b)}{n}," for n, b in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines.append(");")

    # unpacked inputs take the flat input through a bit-stream cast
    for name, text in unpacked.items():
        base, _, dimensions = text.partition("$")
        lines.append(f"  typedef {base} {name}_t {dimensions};")
    for side in ("gold", "gate"):
        lines += [f"  logic {width(b)}{side}_{n};" for n, b in outputs]
    for side in ("gold", "gate"):
        connections = [f"      .{n}({n}_t'({n}))" if n in unpacked else f"      .{n}({n})"
                       for n, _ in inputs]
        connections += [f"      .{n}({side}_{n})" for n, _ in outputs]
        lines.append(f"  {module}_{side} {side} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines += [
        "",
        "  logic first = 1'b1;",
        f"  always_ff @(posedge {clock}) begin",
        "    first <= 1'b0;",
        "  end",
        "",
        "  always_comb begin",
        f"    if (first) assume (!{reset});",
        "  end",
    ]
    for data, (kind, qualifier) in rules.items():
        if kind == "after":
            lines += [
                f"  logic seen_{data} = 1'b0;",
                f"  always_ff @(posedge {clock} or negedge {reset}) begin",
                f"    if (!{reset}) seen_{data} <= 1'b0;",
                f"    else if (gold_{qualifier}) seen_{data} <= 1'b1;",
                "  end",
            ]
    lines.append("")
    lines.append("  always_comb begin")
    lines.append("    if (!first) begin")
    for name, _ in outputs:
        equal = f"gold_{name} == gate_{name}"
        if name not in rules:
            lines.append(f"      assert ({equal});")
        elif rules[name][0] == "valid":
            lines.append(f"      if (gold_{rules[name][1]}) assert ({equal});")
        else:
            qualifier = rules[name][1]
            lines.append(f"      if ({reset} && (seen_{name} || gold_{qualifier})) assert ({equal});")
    lines.append("    end")
    lines.append("  end")
    lines.append("endmodule")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gold", required=True, help="tree without the mutant")
    parser.add_argument("--gate", required=True, help="tree with the mutant")
    parser.add_argument("--file", required=True, help="mutated file, relative to the trees")
    parser.add_argument("--filelist", default="rtl/bmcr.f")
    parser.add_argument("--out", required=True)
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--reset", default="rst_ni")
    parser.add_argument("rules", nargs="*")
    args = parser.parse_args()

    module = os.path.splitext(os.path.basename(args.file))[0]
    rules = parse_rules(args.rules)
    os.makedirs(args.out, exist_ok=True)
    files = [os.path.join(args.gold, f) for f in read_list(args.gold, args.filelist)]
    original = os.path.join(args.gold, args.file)
    if original not in files:
        sys.exit(f"miter: {args.file} is not in {args.filelist}")
    ports = module_ports(files, module, args.out)
    unpacked = unpacked_types(files, module, args.out)

    copies = []
    for side, tree in (("gold", args.gold), ("gate", args.gate)):
        target = os.path.join(args.out, f"{module}_{side}.sv")
        renamed_copy(os.path.join(tree, args.file), module, f"{module}_{side}", target)
        copies.append(target)
    write_miter(os.path.join(args.out, "miter.sv"), module, ports, unpacked, rules, args.clock,
                args.reset)
    sources = [f for f in files if f != original] + copies + [os.path.join(args.out, "miter.sv")]
    with open(os.path.join(args.out, "miter.f"), "w") as handle:
        handle.write("\n".join(sources) + "\n")

    # pdr proves the miter for every depth, so no bounded run is needed beside it
    with open(os.path.join(args.out, "miter.sby"), "w") as handle:
        handle.write(f"""[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top bmcr_mutant_miter -f {os.path.join(args.out, "miter.f")}
prep -top bmcr_mutant_miter
""")

if __name__ == "__main__":
    main()
