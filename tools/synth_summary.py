#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : synthesis figures and worst slack per unit
# =============================================================================
"""Reads a gatesyn log written by tools/synth.tcl and prints a summary."""

import re
import sys


def unit_of(pin):
    parts = pin.split(".")
    for depth, part in enumerate(parts):
        if part.startswith("u_"):
            return ".".join(parts[: depth + 1])
    return "(top)"


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: synth_summary.py LOG")
    figures = {}
    units = {}
    failing = {}
    section = None
    with open(sys.argv[1], encoding="utf-8", errors="replace") as log:
        for line in log:
            line = line.rstrip("\n")
            if line.startswith("==== "):
                section = line[5:]
                continue
            if section == "results":
                match = re.match(r"(cells|registers|area|worst slack|total negative slack) (\S+)", line)
                if match:
                    figures[match.group(1)] = match.group(2)
            elif section == "endpoints":
                match = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)", line)
                if match:
                    unit = unit_of(match.group(1))
                    slack = float(match.group(2))
                    if unit not in units or slack < units[unit][0]:
                        units[unit] = (slack, match.group(1), match.group(3))
                    if slack < 0:
                        failing[unit] = failing.get(unit, 0) + 1

    missing = [name for name in ("cells", "area", "worst slack", "total negative slack") if name not in figures]
    if missing:
        sys.exit(f"{sys.argv[1]}: no figure for {', '.join(missing)}")

    print(f"{'cells':<24}{figures['cells']}")
    print(f"{'registers':<24}{figures.get('registers', '-')}")
    print(f"{'area (um2)':<24}{figures['area']}")
    print(f"{'WNS (ps)':<24}{figures['worst slack']}")
    print(f"{'TNS (ps)':<24}{figures['total negative slack']}")
    print(f"{'failing endpoints':<24}{sum(failing.values())}")
    print()
    print(f"{'unit':<28}{'slack (ps)':>12}{'failing':>9}  endpoint / startpoint")
    for unit, (slack, end, start) in sorted(units.items(), key=lambda item: item[1][0]):
        print(f"{unit:<28}{slack:>12.1f}{failing.get(unit, 0):>9}  {end}")
        print(f"{'':<51}{start}")


if __name__ == "__main__":
    main()
