#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : synthesis figures and worst slack per unit
# =============================================================================
"""usage: synth_summary.py LOG  (a gatesyn log written by tools/synth.tcl)"""

import re
import sys

FIGURE = re.compile(r"(cells|registers|area|worst slack|total negative slack) (\S+)")
ENDPOINT = re.compile(r"Endpoint (\S+), slack (\S+), from (\S+)")

def unit_of(pin):
    parts = pin.split(".")
    depth = next((depth for depth, part in enumerate(parts) if part.startswith("u_")), None)
    return "(top)" if depth is None else ".".join(parts[:depth + 1])

def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    figures, units, failing, section = {}, {}, {}, None
    with open(sys.argv[1], encoding="utf-8", errors="replace") as log:
        for line in log:
            if line.startswith("==== "):
                section = line[5:].strip()
            elif section == "results" and FIGURE.match(line):
                figures.update([FIGURE.match(line).groups()])
            elif section == "endpoints" and ENDPOINT.match(line):
                end, slack, start = ENDPOINT.match(line).groups()
                unit, slack = unit_of(end), float(slack)
                if unit not in units or slack < units[unit][0]:
                    units[unit] = (slack, end, start)
                failing[unit] = failing.get(unit, 0) + (slack < 0)

    names = ("cells", "area", "worst slack", "total negative slack")
    if any(name not in figures for name in names):
        sys.exit(f"{sys.argv[1]}: no figure for {', '.join(name for name in names if name not in figures)}")
    for label, key in (("cells", "cells"), ("registers", "registers"), ("area (um2)", "area"),
                       ("WNS (ps)", "worst slack"), ("TNS (ps)", "total negative slack")):
        print(f"{label:<24}{figures.get(key, '-')}")
    print(f"{'failing endpoints':<24}{sum(failing.values())}\n")
    print(f"{'unit':<28}{'slack (ps)':>12}{'failing':>9}  endpoint / startpoint")
    for unit, (slack, end, start) in sorted(units.items(), key=lambda item: item[1][0]):
        print(f"{unit:<28}{slack:>12.1f}{failing[unit]:>9}  {end}\n{'':<51}{start}")

if __name__ == "__main__":
    main()
