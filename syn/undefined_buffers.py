#!/usr/bin/env python3
"""Drops the buffers that drive a net with an undefined constant from an RTLIL file, in place."""
import re
import sys

path = sys.argv[1]
lines = open(path).read().splitlines(keepends=True)
kept = []
pending = []
block = None
dropped = 0
undefined = re.compile(r"^\s+connect \\A \d+'x+\s*$")

for line in lines:
    if block is not None:
        block.append(line)
        if line.startswith("  end"):
            if block[0].split()[1] == "$buf" and any(undefined.match(entry) for entry in block):
                dropped += 1
            else:
                kept.extend(pending + block)
            pending = []
            block = None
    elif line.startswith("  attribute "):
        pending.append(line)
    elif line.startswith("  cell "):
        block = [line]
    else:
        kept.extend(pending)
        pending = []
        kept.append(line)

open(path, "w").writelines(kept)
print(f"undefined_buffers: dropped {dropped} buffers of undefined constants")
