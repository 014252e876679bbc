#!/usr/bin/env python3
"""Leaves one unit driving each net of the glue in an RTLIL file, in place.

Several units share an interface array and each drives only its own bits of
it, so seen as black boxes they all drive every bit. The first instance in name
order keeps each bit, and the other instances' output bits are left open.
"""
import re
import sys

path, top = sys.argv[1], sys.argv[2]
units = set(sys.argv[3:])
lines = open(path).read().splitlines(keepends=True)

wire_line = re.compile(r"^\s*wire\s+(.*?)(\S+)\s*$")


def wire_shape(text):
    width = re.search(r"width (\d+)", text)
    offset = re.search(r"offset (\d+)", text)
    return (int(width.group(1)) if width else 1, int(offset.group(1)) if offset else 0)


# wires and output ports of every module
modules = {}
module = None
for line in lines:
    if line.startswith("module "):
        module = line.split()[1]
        modules[module] = {"wires": {}, "outputs": set()}
    elif module and line.startswith("  wire "):
        match = wire_line.match(line)
        modules[module]["wires"][match.group(2)] = wire_shape(match.group(1))
        if " output " in match.group(1):
            modules[module]["outputs"].add(match.group(2))
    elif line.startswith("end"):
        module = None

wires = modules[top]["wires"]


# bits of a signal, least significant first
def bits(sigspec):
    tokens = sigspec.replace("{", " { ").replace("}", " } ").split()
    chunks = []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        index += 1
        if token in "{}":
            continue
        if token[0] in "\\$":
            width, offset = wires[token]
            selected = list(range(offset, offset + width))
            if index < len(tokens) and tokens[index].startswith("["):
                bounds = [int(bound) for bound in tokens[index].strip("[]").split(":")]
                selected = list(range(min(bounds), max(bounds) + 1))
                index += 1
            chunks.append([(token, bit) for bit in selected])
        else:
            size, value = token.split("'")
            chunks.append([("const", digit) for digit in reversed(value)])
    return [bit for chunk in reversed(chunks) for bit in chunk]


def text(bit_list):
    parts = []
    for name, bit in reversed(bit_list):
        parts.append(f"1'{bit}" if name == "const" else f"{name} [{bit}]")
    return "{ " + " ".join(parts) + " }"


# output connections of the unit instances in the glue
cells = []
start = None
module = None
for number, line in enumerate(lines):
    if line.startswith("module "):
        module = line.split()[1]
    elif module == top and line.startswith("  cell "):
        kind, name = line.split()[1:3]
        start = (kind, name) if kind.lstrip("\\") in units else None
    elif module == top and start and line.startswith("    connect "):
        port, sigspec = line.split(None, 2)[1:]
        if port in modules[start[0]]["outputs"]:
            cells.append((start[1], number, port, bits(sigspec.strip())))

owner = {}
opened = 0
for name, number, port, bit_list in sorted(cells):
    changed = False
    for position, bit in enumerate(bit_list):
        if bit[0] == "const":
            continue
        if bit in owner:
            opened += 1
            bit_list[position] = (f"$open${opened}", 0)
            changed = True
        else:
            owner[bit] = name
    if changed:
        lines[number] = f"    connect {port} {text(bit_list)}\n"

declarations = [f"  wire $open${count}\n" for count in range(1, opened + 1)]
for number, line in enumerate(lines):
    if line.startswith(f"module {top}\n") or line.rstrip() == f"module {top}":
        lines[number + 1:number + 1] = declarations
        break

open(path, "w").writelines(lines)
print(f"shared_outputs: left {opened} output bits of units open")
