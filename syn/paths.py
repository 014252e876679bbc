#!/usr/bin/env python3
"""Prints the cell count, the area and the worst setup and hold paths of each unit.

With a second argument, the reports folder of a block synthesized unit by unit,
the totals add up the glue and every unit instance it holds.
"""
import json
import pathlib
import re
import sys

reports = pathlib.Path(sys.argv[1])
units = pathlib.Path(sys.argv[2]) if len(sys.argv) > 2 else None
stat_file = units / "wk_rc" / "base" / "synth_stat.txt" if units else reports / "synth_stat.txt"
setup_file = reports / "sta_paths.json"
hold_file = reports / "sta_hold.json"
for needed in (stat_file, setup_file, hold_file):
    if not needed.exists() or needed.stat().st_size == 0:
        sys.exit(f"paths: {needed} is missing, so the timing was not checked")


# instance path of a pin, with the generate scopes dropped and their index kept
def unit(pin):
    if "/" not in pin:
        return "(port)"
    instance = pin.rsplit("/", 1)[0].replace("\\", "")
    levels = re.split(r"[./](?![^\[]*\])", instance)[:-1]
    names = []
    index = ""
    for level in levels:
        scope = re.fullmatch(r"g_\w+(\[\d+\])", level)
        if scope:
            index = scope.group(1)
        elif level.startswith("u_"):
            names.append(level + index)
            index = ""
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


def totals(path):
    stat = path.read_text()
    # a hierarchical netlist gives its totals in the design hierarchy section, a
    # unit without submodules in its own section
    hierarchy = stat.find("=== design hierarchy ===")
    total = stat[hierarchy:] if hierarchy >= 0 else stat
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", total, re.M)
    area = re.search(r"Chip area for (?:top )?module .*?:\s+([\d.]+)", total)
    if not cells or not area:
        sys.exit(f"paths: {path} has no cell count or area")
    return int(cells.group(1)), float(area.group(1)), stat


cells, area, stat = totals(stat_file)
if units:
    print(f"{'instances':>9} {'cells':>9} {'area um2':>9}  unit")
    print(f"{1:9d} {cells:9d} {area:9.0f}  glue")
    for unit_stat in sorted(units.glob("*/base/synth_stat.txt")):
        name = unit_stat.parent.parent.name
        used = re.search(rf"^\s*(\d+)\s+\S*\s+{re.escape(name)}$", stat, re.M)
        if name == "wk_rc" or not used:
            continue
        count = int(used.group(1))
        unit_cells, unit_area, _ = totals(unit_stat)
        print(f"{count:9d} {unit_cells:9d} {unit_area:9.0f}  {name}")
        cells += count * unit_cells
        area += count * unit_area
    print()
print(f"cells {cells}")
print(f"area {area:.0f} um2")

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
