#!/usr/bin/env python3
# =============================================================================
# summary.py : layout results per run, pass or fail
# =============================================================================
"""Prints one row per layout run and exits 1 on any miss.

usage: summary.py PNR_DIR RUN..
"""

import re
import sys
from pathlib import Path

CELL_LIMIT = 40000
CORNERS = ("WC", "BC")

SIGNOFF_KEYS = (
    ["design", "cells", "macros", "area_um2"]
    + [f"{side}_slack_{corner}" for corner in CORNERS for side in ("setup", "hold")]
    + [f"reset_{side}_slack_{corner}" for corner in CORNERS for side in ("setup", "hold")]
    + ["reset_endpoints", "unrouted_nets", "design_is_routed"]
)

# Verilog words that open a line without being a cell instance
NOT_CELLS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}


def synth_cells(netlist):
    """Counts cell instances in a flat structural netlist."""
    count = 0
    for line in netlist.read_text().splitlines():
        match = re.match(r"\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", line)
        if match and match.group(1) not in NOT_CELLS:
            count += 1
    return count


def read_signoff(path, problems):
    values = {}
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != 2 or fields[0] not in SIGNOFF_KEYS:
            problems.append(f"unparsed line in {path.name}: {line!r}")
            continue
        values[fields[0]] = fields[1]
    for key in SIGNOFF_KEYS:
        if key not in values:
            problems.append(f"{path.name} has no {key}")
    return values


def drc_count(path, problems):
    """Counts the violations in the router's final DRC report."""
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"\s+(srcs|bbox|comment|layer)\b", line) \
                and not line.startswith("  "):
            problems.append(f"unparsed line in {path.name}: {line!r}")
    return count


def number(values, key, problems):
    try:
        return float(values[key])
    except (KeyError, ValueError):
        problems.append(f"{key} is not a number: {values.get(key)!r}")
        return None


def summarize(pnr_dir, run):
    problems = []
    row = {"run": run}
    run_dir = pnr_dir / run
    flow = run_dir / "flow"
    reports = flow / "reports" / "asap7" / run / "base"
    results = flow / "results" / "asap7" / run / "base"

    netlists = sorted((run_dir / "synth").glob("*.v"))
    if len(netlists) != 1:
        problems.append("no synthesized netlist")
    else:
        row["synth"] = synth_cells(netlists[0])
        if row["synth"] >= CELL_LIMIT:
            problems.append(f"{row['synth']} cells, limit {CELL_LIMIT}")

    signoff = reports / "6_signoff.rpt"
    for needed in (results / "6_final.v", results / "6_final.odb", results / "6_final.gds",
                   reports / "6_finish.rpt", signoff):
        if not needed.is_file():
            problems.append(f"missing {needed.name}")
    values = read_signoff(signoff, problems) if signoff.is_file() else {}

    drc = reports / "5_route_drc.rpt"
    if drc.is_file():
        row["drc"] = drc_count(drc, problems)
        if row["drc"]:
            problems.append(f"{row['drc']} DRC violations")
    else:
        problems.append("missing 5_route_drc.rpt")

    if values:
        row["cells"] = values.get("cells", "?")
        row["macros"] = values.get("macros", "?")
        row["area"] = values.get("area_um2", "?")
        for corner in CORNERS:
            for side in ("setup", "hold"):
                key = f"{side}_slack_{corner}"
                slack = number(values, key, problems)
                row[key] = values.get(key, "?")
                if slack is not None and slack < 0:
                    problems.append(f"{side} slack {slack} ps at {corner}")
                reset_key = f"reset_{key}"
                row[reset_key] = values.get(reset_key, "?")
                if number(values, reset_key, problems) is None:
                    problems.append(f"reset not timed for {side} at {corner}")
        unrouted = number(values, "unrouted_nets", problems)
        row["unrouted"] = values.get("unrouted_nets", "?")
        if unrouted:
            problems.append(f"{values['unrouted_nets']} unrouted nets")
        if values.get("design_is_routed") != "1":
            problems.append("design not routed")
        row["reset_endpoints"] = values.get("reset_endpoints", "?")

    try:
        start = int((run_dir / "start").read_text())
        end = int((run_dir / "end").read_text())
        row["minutes"] = f"{(end - start) / 60:.1f}"
    except (OSError, ValueError):
        row["minutes"] = "?"

    return row, problems


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip())
        return 2
    pnr_dir = Path(sys.argv[1])
    columns = [
        ("run", 16), ("synth", 7), ("cells", 7), ("macros", 6), ("area", 9),
        ("setup_slack_WC", 9), ("hold_slack_WC", 9), ("setup_slack_BC", 9), ("hold_slack_BC", 9),
        ("reset_setup_slack_WC", 9), ("reset_hold_slack_BC", 9), ("drc", 5), ("unrouted", 8),
        ("minutes", 7),
    ]
    headers = {
        "setup_slack_WC": "WNS_WC", "hold_slack_WC": "WHS_WC",
        "setup_slack_BC": "WNS_BC", "hold_slack_BC": "WHS_BC",
        "reset_setup_slack_WC": "RST_S_WC", "reset_hold_slack_BC": "RST_H_BC",
    }
    print("  ".join(f"{headers.get(name, name):>{width}}" for name, width in columns) + "  result")
    failed = False
    notes = []
    for run in sys.argv[2:]:
        row, problems = summarize(pnr_dir, run)
        result = "FAIL" if problems else "pass"
        failed |= bool(problems)
        print("  ".join(f"{str(row.get(name, '-')):>{width}}" for name, width in columns) + f"  {result}")
        notes += [f"{run}: {problem}" for problem in problems]
    for note in notes:
        print(note)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
