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
KINDS = ("line", "branch")
COVER_TABLE = re.compile(r"^\s*Cover point\s+Counted when.*?\n\s*=+[ =]*\n(.*?)\n\s*=+[ =]*\n",
                         re.MULTILINE | re.DOTALL)

# Blocks by module name, first match. Shared modules such as the FIFO count
# with the EOC.
BLOCKS = (("cluster finder", re.compile(r"^dmp_(cf_|cluster_finder)")),
          ("concentrator", re.compile(r"^dmp_(mc_|concentrator)")),
          ("EOC", re.compile(r"")))


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def merge(data_dir, merged, annotate_dir):
    inputs = sorted(glob.glob(os.path.join(data_dir, "*.dat")))
    if not inputs:
        sys.exit(f"no coverage data in {data_dir}")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--annotate", annotate_dir, "--annotate-min", "1",
                    merged], check=True, stdout=subprocess.DEVNULL)
    return len(inputs)


def read_points(merged):
    """Points of the same source place in several instances or builds count once."""
    points = {}
    with open(merged, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = POINT.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(FIELD.findall(match.group(1)))
            key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            words = [word.strip() for word in text.rstrip("\n").split("\t") if word.strip()]
            if len(words) != 4 or words[1] not in KINDS + ("all",):
                sys.exit(f"{path}:{number}: expected file, kind, pattern and reason, "
                         "separated by tabs")
            region = REGION.match(words[2])
            patterns = region.groups() if region else (words[2], None)
            rules.append({"where": f"{path}:{number}", "file": words[0], "kind": words[1],
                          "start": re.compile(patterns[0]),
                          "end": re.compile(patterns[1]) if patterns[1] else None,
                          "reason": words[3], "used": 0})
    return rules


def excluded_lines(rule, lines):
    """Numbers of the source lines that a rule covers."""
    numbers = set()
    inside = False
    for number, text in enumerate(lines, 1):
        if not inside and rule["start"].search(text):
            numbers.add(number)
            inside = rule["end"] is not None
        elif inside:
            numbers.add(number)
            inside = not rule["end"].search(text)
    return numbers


def source_lines(cache, path):
    if path not in cache:
        with open(path, encoding="utf-8", errors="replace") as handle:
            cache[path] = handle.read().splitlines()
    return cache[path]


def plan_cover_points(plan):
    """First column of every cover point table of the test plan, one per block."""
    with open(plan, encoding="utf-8") as handle:
        text = handle.read()
    tables = COVER_TABLE.findall(text)
    if not tables:
        sys.exit(f"{plan}: no cover point table")
    names = []
    for body in tables:
        # a row whose first column is blank continues the row above
        lines = [row for row in body.splitlines() if row.strip()]
        indent = len(lines[0]) - len(lines[0].lstrip()) if lines else 0
        rows = [row.split()[0] for row in lines if not row[indent:indent + 1].isspace()]
        if not rows:
            sys.exit(f"{plan}: a cover point table is empty")
        names += rows
    return names


def block_of(module):
    return next(name for name, pattern in BLOCKS if pattern.search(module))


def read_cover_lines(log_dir):
    counts = collections.Counter()
    runs = 0
    for path in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        with open(path, encoding="utf-8", errors="replace") as handle:
            found = COVER_LINE.findall(handle.read())
        runs += bool(found)
        for body in found:
            words = body.split()
            for name, value in zip(words[0::2], words[1::2]):
                counts[name] += int(value)
    return counts, runs


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder of the per-test data files")
    parser.add_argument("--logs", required=True, help="folder of the run logs")
    parser.add_argument("--out", required=True, help="folder for the merged data and reports")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    parser.add_argument("--scope", default="rtl/", help="path prefix of the measured sources")
    parser.add_argument("--goal", type=float, default=90.0, help="percent, lines and branches")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    files = merge(args.data, merged, os.path.join(args.out, "annotated"))
    points = read_points(merged)
    rules = read_exclusions(args.exclusions)
    failures = []

    # Exclusions and tally
    cache = {}
    spans = {}

    def rule_lines(rule, path, lines):
        key = (rule["where"], path)
        if key not in spans:
            spans[key] = excluded_lines(rule, lines)
        return spans[key]

    tally = collections.defaultdict(lambda: {kind: [0, 0, 0] for kind in KINDS})
    missed = []
    for (path, line, column, kind, comment), count in sorted(points.items()):
        if not path.startswith(args.scope) or kind not in KINDS:
            continue
        module = os.path.splitext(os.path.basename(path))[0]
        lines = source_lines(cache, path)
        text = lines[line - 1] if 0 < line <= len(lines) else ""
        rule = next((rule for rule in rules
                     if fnmatch.fnmatch(path, rule["file"]) and rule["kind"] in (kind, "all")
                     and line in rule_lines(rule, path, lines)), None)
        entry = tally[module][kind]
        if rule:
            rule["used"] += 1
            entry[2] += 1
            continue
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            missed.append(f"{path}:{line}: {kind} {comment}: {text.strip()}")
    if not tally:
        failures.append(f"no coverage points under {args.scope}")
    for rule in rules:
        if not rule["used"]:
            failures.append(f"{rule['where']}: exclusion matches no point")

    print(f"Coverage of {args.scope} from {files} runs (points hit / points, excluded)")
    print()
    print(f"{'module':<24} {'lines':>16} {'branches':>16} {'excluded':>9}")
    print("-" * 68)
    total = {kind: [0, 0, 0] for kind in KINDS}
    for module in sorted(tally):
        cells = []
        for kind in KINDS:
            hit, count, excluded = tally[module][kind]
            for index, value in enumerate((hit, count, excluded)):
                total[kind][index] += value
            cells.append(f"{hit:>5}/{count:<5} {percent(hit, count):5.1f}%")
        excluded = sum(tally[module][kind][2] for kind in KINDS)
        print(f"{module:<24} {cells[0]:>16} {cells[1]:>16} {excluded:>9}")
    print("-" * 68)
    cells = [f"{total[kind][0]:>5}/{total[kind][1]:<5} {percent(*total[kind][:2]):5.1f}%"
             for kind in KINDS]
    print(f"{'total':<24} {cells[0]:>16} {cells[1]:>16} "
          f"{total['line'][2] + total['branch'][2]:>9}")
    for kind in KINDS:
        figure = percent(*total[kind][:2])
        if figure < args.goal:
            failures.append(f"{kind} coverage {figure:.1f}% is under {args.goal:.0f}%")

    # Each block measured must meet the goal on its own too.
    blocks = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for module, entry in tally.items():
        for kind in KINDS:
            for index in (0, 1):
                blocks[block_of(module)][kind][index] += entry[kind][index]
    print()
    for name, _ in BLOCKS:
        if name not in blocks:
            continue
        cells = [f"{blocks[name][kind][0]:>5}/{blocks[name][kind][1]:<5} "
                 f"{percent(*blocks[name][kind]):5.1f}%" for kind in KINDS]
        print(f"{name:<24} {cells[0]:>16} {cells[1]:>16}")
        for kind in KINDS:
            figure = percent(*blocks[name][kind])
            if figure < args.goal:
                failures.append(f"{name}: {kind} coverage {figure:.1f}% is under {args.goal:.0f}%")

    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(missed) + "\n")
    print(f"\n{len(missed)} points missed, listed in {os.path.join(args.out, 'missed.txt')}")

    # Cover points of the test plan
    names = plan_cover_points(args.plan)
    counts, runs = read_cover_lines(args.logs)
    print(f"\nCover points of the test plan, summed over {runs} runs")
    print()
    for name in names:
        if name not in counts:
            failures.append(f"cover point {name} is printed by no run")
            state = "not printed"
        elif counts[name] == 0:
            failures.append(f"cover point {name} is never hit")
            state = "MISSED"
        else:
            state = "hit"
        print(f"  {name:<20} {counts.get(name, 0):>12}  {state}")

    if failures:
        print()
        for failure in failures:
            print(f"COVERAGE FAILED: {failure}")
        return 1
    print("\nCOVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
