#!/usr/bin/env python3
"""Writes a module with a unit's RTL ports around the unit's netlist, renamed to <unit>_gate."""
import argparse
import re

parser = argparse.ArgumentParser()
parser.add_argument("rtl")
parser.add_argument("netlist")
parser.add_argument("unit")
parser.add_argument("--netlist-out", required=True)
args = parser.parse_args()

source = open(args.rtl).read()
start = re.search(r"^module\s+%s\b" % re.escape(args.unit), source, re.M)
if not start:
    raise SystemExit(f"wrap_unit: no module {args.unit} in {args.rtl}")


# the header ends at the parenthesis that closes the port list
def closing(text, position):
    depth = 0
    for index in range(position, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise SystemExit(f"wrap_unit: unbalanced header of {args.unit}")


position = start.end()
parameters = re.compile(r"\s*(import\s+[\w:*,\s]+;\s*)*#\s*\(", re.M).match(source, position)
if parameters:
    position = closing(source, parameters.end() - 1) + 1
ports_open = source.index("(", position)
header = source[start.start():closing(source, ports_open) + 1]

netlist = open(args.netlist).read()
top = re.search(r"^module\s+%s\s*\(" % re.escape(args.unit), netlist, re.M)
if not top:
    raise SystemExit(f"wrap_unit: no module {args.unit} in {args.netlist}")
body = netlist[top.end():netlist.index("endmodule", top.end())]
names = re.findall(r"^\s*(?:input|output|inout)\s+(?:\[\d+:\d+\]\s+)?(\\\S+\s|\w+)\s*;", body, re.M)

connections = []
for name in names:
    name = name.strip()
    port = name + " " if name.startswith("\\") else name
    connections.append(f".{port}({name.lstrip(chr(92))})")

with open(args.netlist_out, "w") as renamed:
    renamed.write(netlist[:top.start()] + f"module {args.unit}_gate(" + netlist[top.end():])

print(header + ";\n")
print(f"  {args.unit}_gate u_gate (\n    " + ",\n    ".join(connections) + "\n  );\n")
print("endmodule")
