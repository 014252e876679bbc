#!/usr/bin/env python3
"""Fails on latches, combinational loops, undriven or multiply driven nets, and misplaced undefined values."""
import pathlib
import re
import sys

folder = pathlib.Path(sys.argv[1])
names = ("yosys.log", "check.txt", "latch.txt", "stat.txt", "ports.txt", "undriven.txt", "undefined.txt",
         "undefined_select.txt", "undefined_other.txt", "undefined_output.txt")
reports = {}
for name in names:
    path = folder / name
    if not path.exists():
        sys.exit(f"elab: {path} is missing, so the check did not run")
    reports[name] = path.read_text()
if "wire bits" not in reports["stat.txt"]:
    sys.exit("elab: the statistics report has no wire count")
problems = []

patterns = {
    "combinational loop": re.compile(r"found logic loop", re.I),
    "undriven net": re.compile(r"(used but has no driver|undriven)", re.I),
    "multiply driven net": re.compile(r"(multiple conflicting drivers|driven by multiple)", re.I),
}
for line in reports["check.txt"].splitlines():
    for kind, pattern in patterns.items():
        if pattern.search(line):
            problems.append(f"{kind}: {line.strip()}")
if "Found and reported 0 problems" not in reports["check.txt"]:
    problems.append("yosys check did not report zero problems")

# flattening resolves two drivers of one net silently, with a warning only
for line in reports["yosys.log"].splitlines():
    if "Driver-driver conflict" in line:
        problems.append(f"multiply driven net: {line.strip()}")

for line in reports["latch.txt"].splitlines():
    if "$dlatch" in line or "$adlatch" in line or "$sr" in line or "$dlatchsr" in line:
        problems.append(f"latch: {line.strip()}")

# nets without a driver, exposed as extra inputs by the elaboration script
ports = set(reports["ports.txt"].split())
for net in reports["undriven.txt"].split():
    if net not in ports:
        problems.append(f"undriven net: {net.split('/', 1)[1]}")

# undefined constants of the frontend
undefined = sum(int(width) for width in re.findall(r"parameter \\WIDTH (\d+)", reports["undefined.txt"]))
constants = reports["undefined.txt"].count("cell $anyseq")
if constants != len(re.findall(r"parameter \\WIDTH", reports["undefined.txt"])):
    problems.append("the count of undefined constants could not be read")
for name, place in (("undefined_select.txt", "a multiplexer select"), ("undefined_other.txt", "a cell other than a multiplexer"),
                    ("undefined_output.txt", "an output")):
    for line in reports[name].splitlines():
        if "/" in line:
            problems.append(f"undefined value reaches {place}: {line.strip()}")

for problem in problems:
    print(problem)
if problems:
    sys.exit(f"elab: {len(problems)} problem(s)")
print(f"elab: no latch, loop, undriven or multiply driven net; {constants} undefined constants "
      f"({undefined} bits) on multiplexer data inputs only")
