#!/usr/bin/env python3
"""Prints the cell count, the area and the worst setup and hold paths of each unit."""
import json
import pathlib
import re
import sys

reports = pathlib.Path(sys.argv[1])
stat_file = reports / "synth_stat.txt"
setup_file = reports / "sta_paths.json"
hold_file = reports / "sta_hold.json"
for needed in (stat_file, setup_file, hold_file):
    if not needed.exists() or needed.stat().st_size == 0:
        sys.exit(f"paths: {needed} is missing, so the timing was not checked")


# instance path of a pin, with the generate scopes and their indices dropped
def unit(pin):
    if "/" not in pin:
        return "(port)"
    instance = pin.rsplit("/", 1)[0].replace("\\", "")
    levels = re.split(r"[./](?![^\[]*\])", instance)[:-1]
    names = [re.sub(r"\[\d+\]", "", level) for level in levels]
    names = [name for name in names if name.startswith("u_")]
    return ".".join(names[:2]) or "(top)"


# cells on a path, not counting the flop it starts from
def levels(check):
    points = check.get("source_path", [])
    driven = [point for point in points if point.get("instance") and "capacitance" in point]
    return len(driven) - (1 if points and points[0].get("instance") else 0)


def load(path):
    text = path.read_text()
    start = text.find("{")
    if start < 0:
        return []
    checks = json.loads(text[start:]).get("checks", [])
    # OpenSTA writes seconds, the report uses picoseconds
    for check in checks:
        check["slack"] = float(check["slack"]) * 1e12
    return checks


stat = stat_file.read_text()
# a hierarchical netlist gives its totals in the design hierarchy section, a
# unit without submodules in its own section
hierarchy = stat.find("=== design hierarchy ===")
total = stat[hierarchy:] if hierarchy >= 0 else stat
cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", total, re.M)
area = re.search(r"Chip area for (?:top )?module .*?:\s+([\d.]+)", total)
if not cells or not area:
    sys.exit("paths: the synthesis statistics have no cell count or area")
print(f"cells {int(cells.group(1))}")
print(f"area {float(area.group(1)):.0f} um2")

for title, path in (("setup", setup_file), ("hold", hold_file)):
    checks = load(path)
    if not checks:
        sys.exit(f"paths: {path} holds no path")
    worst = {}
    failing = {}
    for check in checks:
        key = (unit(check["startpoint"]), unit(check["endpoint"]))
        slack = float(check["slack"])
        if key not in worst or slack < float(worst[key]["slack"]):
            worst[key] = check
        if slack < 0:
            failing[key] = failing.get(key, 0) + 1
    print()
    print(f"{title}: worst slack {min(float(c['slack']) for c in checks):.1f} ps over {len(checks)} endpoints")
    print(f"{'slack ps':>9} {'failing':>8} {'levels':>7}  {'from unit':<28} {'to unit':<28} start -> end")
    for key, check in sorted(worst.items(), key=lambda item: float(item[1]["slack"])):
        print(f"{float(check['slack']):9.1f} {failing.get(key, 0):8d} {levels(check):7d}  "
              f"{key[0]:<28} {key[1]:<28} {check['startpoint']} -> {check['endpoint']}")
