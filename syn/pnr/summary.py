#!/usr/bin/env python3
# =============================================================================
# summary.py : layout results per run, pass or fail
# =============================================================================
"""usage: summary.py PNR_DIR RUN..  (one row per run, exit 1 on any miss)"""

import re
import sys
from pathlib import Path

CELL_LIMIT = 40000
SLACKS = [f"{side}_slack_{corner}" for corner in ("WC", "BC") for side in ("setup", "hold")]
KEYS = (["design", "cells", "macros", "area_um2"] + SLACKS + ["reset_" + key for key in SLACKS]
        + ["reset_endpoints", "unrouted_nets", "design_is_routed"])
CELL_LINE = re.compile(r"\s*(?!(?:module|input|output|inout|wire|reg|assign|supply[01])\s)"
                       r"[A-Za-z_][\w$]*\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
DRC_DETAIL = re.compile(r"violation type:|\s+(srcs|bbox|comment|layer)\b|  |\s*$")
COLUMNS = dict(synth="synth", cells="cells", macros="macros", area_um2="area", setup_slack_WC="WNS_WC",
               hold_slack_WC="WHS_WC", setup_slack_BC="WNS_BC", hold_slack_BC="WHS_BC",
               reset_setup_slack_WC="RST_S_WC", reset_hold_slack_BC="RST_H_BC", drc="drc",
               unrouted_nets="unrouted", minutes="minutes")

def number(text):
    try:
        return float(text)
    except (TypeError, ValueError):
        return None

def summarize(run_dir, run):
    row, problems = {}, []
    base = ("asap7", run, "base")
    reports, results = run_dir.joinpath("flow", "reports", *base), run_dir.joinpath("flow", "results", *base)

    netlists = sorted((run_dir / "synth").glob("*.v"))
    if len(netlists) == 1:
        row["synth"] = sum(bool(CELL_LINE.match(line)) for line in netlists[0].read_text().splitlines())
        if row["synth"] >= CELL_LIMIT:
            problems.append(f"{row['synth']} cells, limit {CELL_LIMIT}")
    else:
        problems.append("no synthesized netlist")

    for needed in (results / "6_final.v", results / "6_final.odb", results / "6_final.gds",
                   reports / "6_finish.rpt", reports / "6_signoff.rpt", reports / "5_route_drc.rpt"):
        if not needed.is_file():
            problems.append(f"missing {needed.name}")

    # every line of both reports must be read, and every key found
    signoff = reports / "6_signoff.rpt"
    for line in signoff.read_text().splitlines() if signoff.is_file() else []:
        fields = line.split()
        if len(fields) == 2 and fields[0] in KEYS:
            row[fields[0]] = fields[1]
        elif fields:
            problems.append(f"unparsed line in {signoff.name}: {line!r}")
    if signoff.is_file():
        problems += [f"{signoff.name} has no {key}" for key in KEYS if key not in row]
        for key in SLACKS:
            slack = number(row.get(key))
            if slack is None or slack < 0:
                problems.append(f"{key} is {row.get(key)}")
            if number(row.get("reset_" + key)) is None:
                problems.append(f"reset not timed: {key} is {row.get('reset_' + key)}")
        if row.get("unrouted_nets") != "0":
            problems.append(f"unrouted nets: {row.get('unrouted_nets')}")
        if row.get("design_is_routed") != "1":
            problems.append("design not routed")

    drc = reports / "5_route_drc.rpt"
    if drc.is_file():
        lines = drc.read_text().splitlines()
        row["drc"] = sum(line.startswith("violation type:") for line in lines)
        problems += [f"unparsed line in {drc.name}: {line!r}" for line in lines if not DRC_DETAIL.match(line)]
        if row["drc"]:
            problems.append(f"{row['drc']} DRC violations")

    try:
        seconds = int((run_dir / "end").read_text()) - int((run_dir / "start").read_text())
        row["minutes"] = f"{seconds / 60:.1f}"
    except (OSError, ValueError):
        pass
    return row, problems

def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    print(f"{'run':>16}  " + "  ".join(f"{name:>8}" for name in COLUMNS.values()) + "  result")
    notes = []
    for run in sys.argv[2:]:
        row, problems = summarize(Path(sys.argv[1]) / run, run)
        print(f"{run:>16}  " + "  ".join(f"{str(row.get(key, '-')):>8}" for key in COLUMNS)
              + ("  FAIL" if problems else "  pass"))
        notes += [f"{run}: {problem}" for problem in problems]
    for note in notes:
        print(note)
    return 1 if notes else 0

if __name__ == "__main__":
    sys.exit(main())
