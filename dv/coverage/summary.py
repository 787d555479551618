#!/usr/bin/env python3
# =============================================================================
# summary.py : merges coverage data and checks the coverage goals
# =============================================================================
"""Merges the Verilator coverage data of a regression, applies the exclusions
and reports line and branch coverage of the RTL per module, per block and in
total, and the test plan's cover points."""

import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_LINE = re.compile(r"^cover:\s+(.*)$", re.MULTILINE)
REGION = re.compile(r"^/(.*)/,/(.*)/$")
COVER_TABLE = re.compile(r"^\s*Cover point\s+Counted when.*?\n\s*=+[ =]*\n(.*?)\n\s*=+[ =]*\n", re.M | re.S)
KINDS = ("line", "branch")
# Blocks by module name, first match. Shared modules such as the FIFO count with the EOC.
BLOCKS = (("cluster finder", r"^dmp_(cf_|cluster_finder)"), ("concentrator", r"^dmp_(mc_|concentrator)"),
          ("track trigger", r"^dmp_(tt_|track_trigger)"), ("EOC", r""))

def read_points(data_dir, out):
    """Points of the same source place in several instances or builds count once."""
    inputs = sorted(glob.glob(os.path.join(data_dir, "*.dat")))
    if not inputs:
        sys.exit(f"no coverage data in {data_dir}")
    merged = os.path.join(out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"), "--annotate-min", "1",
                    merged], check=True, stdout=subprocess.DEVNULL)
    points = collections.Counter()
    for match in map(POINT.match, open(merged, encoding="utf-8", errors="replace").read().splitlines()):
        if match:
            fields = dict(FIELD.findall(match.group(1)))
            points[(fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                    fields.get("o", ""))] += int(match.group(2))
    return points, len(inputs)

def read_exclusions(path):
    rules = []
    for number, text in enumerate(open(path, encoding="utf-8"), 1):
        words = [word.strip() for word in text.rstrip("\n").split("\t") if word.strip()]
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        if len(words) != 4 or words[1] not in KINDS + ("all",):
            sys.exit(f"{path}:{number}: expected file, kind, pattern and reason, separated by tabs")
        start, end = REGION.match(words[2]).groups() if REGION.match(words[2]) else (words[2], None)
        rules.append(dict(where=f"{path}:{number}", file=words[0], kind=words[1], start=re.compile(start),
                          end=end and re.compile(end), used=0, lines={}))
    return rules

def excluded(rule, path, lines):
    """Numbers of the source lines of a file that a rule covers: a line, or a
    region from a start line to an end line."""
    if path not in rule["lines"]:
        numbers, inside = set(), False
        for number, text in enumerate(lines, 1):
            if inside or rule["start"].search(text):
                numbers.add(number)
                inside = bool(rule["end"]) and not (inside and rule["end"].search(text))
        rule["lines"][path] = numbers
    return rule["lines"][path]

def plan_cover_points(plan):
    """First column of every cover point table of the test plan. A row whose
    first column is blank continues the row above."""
    names = []
    for body in COVER_TABLE.findall(open(plan, encoding="utf-8").read()):
        lines = [row for row in body.splitlines() if row.strip()]
        indent = len(lines[0]) - len(lines[0].lstrip()) if lines else 0
        rows = [row.split()[0] for row in lines if not row[indent:indent + 1].isspace()]
        if not rows:
            sys.exit(f"{plan}: a cover point table is empty")
        names += rows
    return names or sys.exit(f"{plan}: no cover point table")

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    for name in ("data", "logs", "out", "exclusions", "plan"):
        parser.add_argument("--" + name, required=True)
    parser.add_argument("--scope", default="rtl/", help="path prefix of the measured sources")
    parser.add_argument("--goal", type=float, default=90.0, help="percent, lines and branches")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    points, runs = read_points(args.data, args.out)
    rules = read_exclusions(args.exclusions)
    failures, missed, sources = [], [], {}

    # hit, counted and excluded points per module, block and in total
    tally = collections.defaultdict(lambda: {kind: [0, 0, 0] for kind in KINDS})
    for (path, line, _, kind, comment), count in sorted(points.items()):
        if not path.startswith(args.scope) or kind not in KINDS:
            continue
        lines = sources.setdefault(path, open(path, encoding="utf-8", errors="replace").read().splitlines())
        module = os.path.splitext(os.path.basename(path))[0]
        block = next(name for name, pattern in BLOCKS if re.search(pattern, module))
        rule = next((rule for rule in rules if fnmatch.fnmatch(path, rule["file"]) and rule["kind"] in (kind, "all")
                     and line in excluded(rule, path, lines)), None)
        if rule:
            rule["used"] += 1
        elif not count:
            missed.append(f"{path}:{line}: {kind} {comment}: {lines[line - 1].strip() if 0 < line <= len(lines) else ''}")
        for entry in (tally[module], tally[" " + block], tally["  total"]):
            entry[kind] = [entry[kind][0] + bool(count and not rule), entry[kind][1] + (not rule), entry[kind][2] + bool(rule)]
    if not tally:
        failures.append(f"no coverage points under {args.scope}")
    failures += [f"{rule['where']}: exclusion matches no point" for rule in rules if not rule["used"]]

    # modules, then the total and each block, which must meet the goal on its own too
    print(f"Coverage of {args.scope} from {runs} runs (points hit / points, excluded)\n")
    print(f"{'module':<24} {'lines':>16} {'branches':>16} {'excluded':>9}")
    blocks = ["  total"] + [" " + name for name, _ in BLOCKS if " " + name in tally]
    for name in sorted(name for name in tally if not name.startswith(" ")) + blocks:
        cells = [f"{hit:>5}/{count:<5} {100.0 * hit / count if count else 100.0:5.1f}%"
                 for hit, count, _ in tally[name].values()]
        print(f"{name.strip():<24} {cells[0]:>16} {cells[1]:>16} {sum(e[2] for e in tally[name].values()):>9}")
        for kind, (hit, count, _) in tally[name].items() if name.startswith(" ") else ():
            if count and 100.0 * hit / count < args.goal:
                failures.append(f"{'' if name == '  total' else name.strip() + ': '}{kind} coverage "
                                f"{100.0 * hit / count:.1f}% is under {args.goal:.0f}%")
    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(missed) + "\n")
    print(f"\n{len(missed)} points missed, listed in {os.path.join(args.out, 'missed.txt')}")

    # cover points of the test plan, summed over the runs that print them
    counts, printing = collections.Counter(), 0
    for path in sorted(glob.glob(os.path.join(args.logs, "*.log"))):
        found = COVER_LINE.findall(open(path, encoding="utf-8", errors="replace").read())
        printing += bool(found)
        for words in (body.split() for body in found):
            for name, value in zip(words[0::2], words[1::2]):
                counts[name] += int(value)
    print(f"\nCover points of the test plan, summed over {printing} runs\n")
    for name in plan_cover_points(args.plan):
        state = "hit" if counts[name] else "MISSED" if name in counts else "not printed"
        if state != "hit":
            failures.append(f"cover point {name} is " + ("never hit" if name in counts else "printed by no run"))
        print(f"  {name:<20} {counts[name]:>12}  {state}")

    print("\n" + "\n".join(f"COVERAGE FAILED: {failure}" for failure in failures) if failures else "\nCOVERAGE PASSED")
    return 1 if failures else 0

if __name__ == "__main__":
    sys.exit(main())
