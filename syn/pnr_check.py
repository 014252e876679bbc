#!/usr/bin/env python3
"""Pass or fail a finished layout from its reports folder."""
import pathlib
import re
import sys

CORNERS = ("WC", "BC")


def main():
    reports = pathlib.Path(sys.argv[1])
    failures = []

    check = reports / "6_pnr_check.txt"
    if not check.is_file():
        print(f"pnr: {check} is missing, so slack and routing were not checked")
        return 1
    slack = {}
    routed = None
    for line in check.read_text().splitlines():
        field = line.split()
        if len(field) == 3 and field[0] in ("setup", "hold"):
            slack[field[0], field[1]] = float(field[2])
        elif len(field) == 2 and field[0] == "routed":
            routed = field[1] == "1"
        else:
            print(f"pnr: unparsed line in {check}: {line}")
            return 1
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            if (kind, corner) not in slack:
                failures.append(f"no {kind} slack for corner {corner}")
                continue
            value = slack[kind, corner]
            print(f"pnr: worst {kind} slack {corner} {value:.1f} ps")
            if value < 0:
                failures.append(f"negative {kind} slack {value:.1f} ps at {corner}")
    if routed is None:
        failures.append("routing state not reported")
    elif not routed:
        failures.append("unrouted nets")

    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        failures.append(f"{drc} is missing")
    else:
        violations = len(re.findall(r"violation type", drc.read_text()))
        print(f"pnr: router violations {violations}")
        if violations:
            failures.append(f"{violations} router violations")

    for failure in failures:
        print(f"FAIL pnr: {failure}")
    if not failures:
        print("PASS pnr")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
