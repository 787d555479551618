#!/usr/bin/env python3
# =============================================================================
# gatelevel_run.py : gate-level test runner for Poppy
# =============================================================================
"""Runs the gate-level tests of a list on the synthesized netlist in Poppy,
from unknown register values, and judges each run from its log."""

import dataclasses
import os
import re
import sys

import runner

ERROR_LINE = re.compile(r"^(ERROR|FATAL|TEST FAILED)|\bERROR gl:", re.MULTILINE)
COMPARED = re.compile(r"^SCOREBOARD: (\d+) words seen, (\d+) expected, (\d+) compared "
                      r"\((\d+) records, (\d+) headers\), (\w+)", re.MULTILINE)
SCOREBOARD_ERRORS = re.compile(r"^SCOREBOARD: (\d+) errors", re.MULTILINE)
START = re.compile(r"^gl: first edge (with|without) an unknown output", re.MULTILINE)
EDGES = re.compile(r"^gl: (\d+) edges checked in reset, (\d+) after reset", re.MULTILINE)
CONTROL = re.compile(r"^gl: (o_\w+) unknown after reset (\d+), unknown in reset (\d+), "
                     r"wrong reset value (\d+)", re.MULTILINE)
DATA = re.compile(r"^gl: o_data unknown with o_valid (\d+), o_prdata unknown in a read (\d+)",
                  re.MULTILINE)
SECTORS = re.compile(r"^gl: records by sector (\d+) (\d+) (\d+) (\d+)", re.MULTILINE)
CONTROLS = ("o_valid", "o_ctrl", "o_first", "o_inj", "o_pready", "o_pslverr")
# outputs that the datasheet holds low in reset
RESET_VALUES = ("o_valid", "o_inj", "o_pready", "o_pslverr")
TOP = "tb"


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
@dataclasses.dataclass(eq=False)
class Test(runner.Test):
    min_records: int


def read_list(path):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3 or not words[1].isdigit() or not all(w.startswith("+") for w in words[2:]):
                sys.exit(f"{path}:{number}: expected 'name min_records +plusarg..'")
            tests.append(Test(words[0], words[2:], int(words[1])))
    if not tests:
        sys.exit(f"{path}: no tests")
    return tests


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------
# Cell and macro models run without their specify blocks. Registers start
# unknown, because no two-state or initial-value option is given.
def poppy_command(test, args, status_path):
    command = ["poppy", "sim", "-f", args.files, args.netlist]
    for library in args.library:
        command += ["-v", library]
    command += ["-nospecify", "--timescale", "1ps/1ps", "--top", TOP, "--seed", str(test.seed),
                "--status", status_path]
    return command + test.plusargs


# -----------------------------------------------------------------------------
# Judging
# -----------------------------------------------------------------------------
# Every check must find its line. A missing summary line fails the run.
def judge(test, status, text, timeout):
    facts = {"records": "-", "headers": "-", "sectors": "-", "in": "-", "after": "-"}
    problems = []
    early = runner.ended_early(status, timeout)
    if early:
        return facts, [early[0]]

    error = ERROR_LINE.search(text)
    if error:
        problems.append("error line: " + text[error.start():].splitlines()[0][:70])
    if status != 0:
        problems.append(f"exit status {status}")
    if not runner.PASS_LINE.search(text):
        problems.append("no TEST PASSED line")

    compared = COMPARED.search(text)
    errors = SCOREBOARD_ERRORS.search(text)
    if not compared or not errors:
        problems.append("no scoreboard summary")
    else:
        facts["records"] = compared.group(4)
        facts["headers"] = compared.group(5)
        if int(compared.group(4)) < test.min_records:
            problems.append(f"{compared.group(4)} records compared, under {test.min_records}")
        if int(errors.group(1)) != 0:
            problems.append(f"{errors.group(1)} scoreboard errors")

    start = START.search(text)
    edges = EDGES.search(text)
    controls = {match.group(1): match for match in CONTROL.finditer(text)}
    data = DATA.search(text)
    sectors = SECTORS.search(text)
    if not (start and edges and data and sectors) or set(controls) != set(CONTROLS):
        problems.append("no unknown-value summary")
        return facts, problems

    facts["in"] = edges.group(1)
    facts["after"] = edges.group(2)
    facts["sectors"] = "/".join(sectors.groups())
    if start.group(1) == "without":
        problems.append("every output was known at the first edge, so the run did not start from X")
    if int(edges.group(1)) == 0 or int(edges.group(2)) == 0:
        problems.append("no edge checked in or after reset")
    for name in CONTROLS:
        if int(controls[name].group(2)):
            problems.append(f"{name} unknown after reset in {controls[name].group(2)} edges")
        if name in RESET_VALUES and int(controls[name].group(4)):
            problems.append(f"{name} off its reset value in {controls[name].group(4)} edges")
    if int(data.group(1)) or int(data.group(2)):
        problems.append("unknown o_data or o_prdata")
    if any(int(count) == 0 for count in sectors.groups()):
        problems.append("a sector sent no record")
    return facts, problems


def run_one(test, args):
    log_path = os.path.join(args.out, "logs", f"{test.name}.log")
    status_path = os.path.join(args.out, "logs", f"{test.name}.status")
    status, seconds = runner.run(poppy_command(test, args, status_path), log_path, args.timeout)
    facts, problems = judge(test, status, runner.read_log(log_path), args.timeout)
    return test, seconds, facts, problems, log_path


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = runner.arguments(__doc__, 2, 1200, "seconds per run")
    parser.add_argument("--files", required=True, help="file list of the testbench")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--library", action="append", default=[], help="cell model file")
    args = parser.parse_args()

    for path in [args.files, args.netlist] + args.library:
        if not os.path.isfile(path):
            sys.exit(f"missing input {path}")
    if not args.library:
        sys.exit("no cell model files")
    tests = runner.select(read_list(args.test_list), args.only)
    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)

    results = runner.run_all(
        max(1, args.jobs), [(run_one, test, args) for test in tests],
        lambda result: f"{'FAIL' if result[3] else 'PASS':<6} {result[0].name} ({result[1]:.0f} s)")

    # -------------------------------------------------------------------------
    # Summary
    # -------------------------------------------------------------------------
    order = {test.name: index for index, test in enumerate(tests)}
    results.sort(key=lambda result: order[result[0].name])
    width = max(len(test.name) for test in tests)
    print()
    print(f"{'test':<{width}}  {'result':<6} {'time':>6} {'records':>8} {'headers':>8} "
          f"{'edges in reset':>14} {'after':>8}  records by sector")
    print("-" * (width + 80))
    failed = 0
    for test, seconds, facts, problems, log_path in results:
        verdict = "FAIL" if problems else "PASS"
        failed += bool(problems)
        print(f"{test.name:<{width}}  {verdict:<6} {seconds:>5.0f}s {facts['records']:>8} "
              f"{facts['headers']:>8} {facts['in']:>14} {facts['after']:>8}  {facts['sectors']}")
        for problem in problems:
            print(f"{'':<{width}}  {problem} ({log_path})")
    print("-" * (width + 80))
    print(f"PASS {len(results) - failed}  FAIL {failed}")

    with open(os.path.join(args.out, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("test\tverdict\tseconds\trecords\theaders\tedges_in_reset\tedges_after_reset\t"
                     "sectors\tlog\n")
        for test, seconds, facts, problems, log_path in results:
            handle.write(f"{test.name}\t{'FAIL' if problems else 'PASS'}\t{seconds:.0f}\t"
                         f"{facts['records']}\t{facts['headers']}\t{facts['in']}\t{facts['after']}\t"
                         f"{facts['sectors']}\t{log_path}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
