#!/usr/bin/env python3
# =============================================================================
# gatelevel_run.py : gate-level test runner for Poppy
# =============================================================================
"""Runs the gate-level tests of each block's list on its synthesized netlist
in Poppy, from unknown register values, and judges each run from its log."""

import dataclasses
import os
import re
import sys

import runner

ERROR_LINE = re.compile(r"^(ERROR|FATAL|TEST FAILED)|\bERROR gl:", re.MULTILINE)
START = re.compile(r"^gl: first edge (with|without) an unknown output", re.MULTILINE)
EDGES = re.compile(r"^gl: (\d+) edges checked in reset, (\d+) after reset", re.MULTILINE)
CONTROL = re.compile(r"^gl: (o_\w+) unknown after reset (\d+), unknown in reset (\d+), "
                     r"wrong reset value (\d+)", re.MULTILINE)
DATA = re.compile(r"^gl: o_data unknown with o_valid (\d+), o_prdata unknown in a read (\d+)",
                  re.MULTILINE)

# EOC: scoreboard summary and records by sector
COMPARED = re.compile(r"^SCOREBOARD: (\d+) words seen, (\d+) expected, (\d+) compared "
                      r"\((\d+) records, (\d+) headers\), (\w+)", re.MULTILINE)
SCOREBOARD_ERRORS = re.compile(r"^SCOREBOARD: (\d+) errors", re.MULTILINE)
SECTORS = re.compile(r"^gl: records by sector (\d+) (\d+) (\d+) (\d+)", re.MULTILINE)

# Cluster finder: lossless check and output words by kind
LOSSLESS = re.compile(r"^TARGET Lossless: (\d+) errors over (\d+) records", re.MULTILINE)
KINDS = re.compile(r"^gl: words by kind (\d+) (\d+) (\d+) (\d+), idles (\d+)", re.MULTILINE)

# Concentrator: lossless check, the reset that cuts an event, channel errors
MC_LOSSLESS = re.compile(r"^TARGET Lossless: (\d+) errors over (\d+) events and (\d+) records", re.MULTILINE)
MC_RESETS = re.compile(r"^env: cycles \d+, resets (\d+)", re.MULTILINE)
MC_CUT = re.compile(r"^env: events checked .*, cut by reset (\d+)", re.MULTILINE)
MC_CHANNEL = re.compile(r"^link channel: frames \d+ \(dropped (\d+), corrupted (\d+)\), "
                        r"return words \d+ \(dropped (\d+), corrupted (\d+)", re.MULTILINE)
MC_FRAMES = re.compile(r"^gl: uplink frames (\d+), words (\d+)", re.MULTILINE)


@dataclasses.dataclass
class Block:
    top: str
    controls: tuple
    reset_values: tuple  # outputs that the datasheet holds low in reset


BLOCKS = {
    "eoc": Block("tb", ("o_valid", "o_ctrl", "o_first", "o_inj", "o_pready", "o_pslverr"),
                 ("o_valid", "o_inj", "o_pready", "o_pslverr")),
    "cf": Block("tb_cluster_finder", ("o_valid", "o_kind", "o_ready", "o_pready", "o_pslverr"),
                ("o_valid", "o_ready", "o_pready", "o_pslverr")),
    "mc": Block("tb_concentrator", ("o_valid", "o_first", "o_last", "o_pready", "o_pslverr"),
                ("o_valid", "o_pready", "o_pslverr")),
}


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
@dataclasses.dataclass(eq=False)
class Test(runner.Test):
    min_records: int
    block: str = ""
    files: str = ""
    netlist: str = ""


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
    command = ["poppy", "sim", "-f", test.files, test.netlist]
    for library in args.library:
        command += ["-v", library]
    command += ["-nospecify", "--timescale", "1ps/1ps", "--top", BLOCKS[test.block].top,
                "--seed", str(test.seed), "--status", status_path]
    return command + test.plusargs


# -----------------------------------------------------------------------------
# Judging
# -----------------------------------------------------------------------------
# Every check must find its line. A missing summary line fails the run.
def judge(test, status, text, timeout):
    facts = {"records": "-", "headers": "-", "spread": "-", "in": "-", "after": "-"}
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

    if test.block == "eoc":
        judge_eoc(test, text, facts, problems)
    elif test.block == "mc":
        judge_mc(test, text, facts, problems)
    else:
        judge_cf(test, text, facts, problems)
    judge_unknowns(test, text, facts, problems)
    return facts, problems


def judge_eoc(test, text, facts, problems):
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

    sectors = SECTORS.search(text)
    if not sectors:
        problems.append("no records by sector")
        return
    facts["spread"] = "sectors " + "/".join(sectors.groups())
    if any(int(count) == 0 for count in sectors.groups()):
        problems.append("a sector sent no record")


# The kinds are records, control words and cluster words. Every run must send
# control and cluster words, and none of the unused kind.
def judge_cf(test, text, facts, problems):
    lossless = LOSSLESS.search(text)
    if not lossless:
        problems.append("no lossless summary")
    else:
        facts["records"] = lossless.group(2)
        if int(lossless.group(2)) < test.min_records:
            problems.append(f"{lossless.group(2)} records checked, under {test.min_records}")
        if int(lossless.group(1)) != 0:
            problems.append(f"{lossless.group(1)} scoreboard errors")

    kinds = KINDS.search(text)
    if not kinds:
        problems.append("no words by kind")
        return
    record, control, cluster, unused = (int(count) for count in kinds.groups()[:4])
    facts["headers"] = str(control)
    facts["spread"] = f"kinds {record}/{control}/{cluster}"
    if control == 0 or cluster == 0:
        problems.append("no control or no cluster word sent")
    if unused:
        problems.append(f"{unused} words of the unused kind")


# Every run must meet a corrupted frame, a lost or corrupted return word, and
# a reset after the first that cuts an event.
def judge_mc(test, text, facts, problems):
    lossless = MC_LOSSLESS.search(text)
    if not lossless:
        problems.append("no lossless summary")
    else:
        facts["records"] = lossless.group(3)
        facts["headers"] = lossless.group(2)
        if int(lossless.group(3)) < test.min_records:
            problems.append(f"{lossless.group(3)} records checked, under {test.min_records}")
        if int(lossless.group(1)) != 0:
            problems.append(f"{lossless.group(1)} scoreboard errors")

    resets, cut, channel, frames = (pattern.search(text) for pattern in (MC_RESETS, MC_CUT, MC_CHANNEL, MC_FRAMES))
    if not (resets and cut and channel and frames):
        problems.append("no reset, channel or frame summary")
        return
    corrupted = int(channel.group(2))
    returns_lost = int(channel.group(3)) + int(channel.group(4))
    facts["spread"] = (f"frames {frames.group(1)}, resets {resets.group(1)}, cut {cut.group(1)}, "
                       f"corrupted {corrupted}, returns lost {returns_lost}")
    if int(frames.group(1)) == 0:
        problems.append("no frame sent")
    if int(resets.group(1)) < 2 or int(cut.group(1)) == 0:
        problems.append("no reset that cut an event")
    if corrupted == 0 or returns_lost == 0:
        problems.append("no corrupted frame or no lost return word")


def judge_unknowns(test, text, facts, problems):
    controls_expected = BLOCKS[test.block].controls
    start = START.search(text)
    edges = EDGES.search(text)
    controls = {match.group(1): match for match in CONTROL.finditer(text)}
    data = DATA.search(text)
    if not (start and edges and data) or set(controls) != set(controls_expected):
        problems.append("no unknown-value summary")
        return

    facts["in"] = edges.group(1)
    facts["after"] = edges.group(2)
    if start.group(1) == "without":
        problems.append("every output was known at the first edge, so the run did not start from X")
    if int(edges.group(1)) == 0 or int(edges.group(2)) == 0:
        problems.append("no edge checked in or after reset")
    for name in controls_expected:
        if int(controls[name].group(2)):
            problems.append(f"{name} unknown after reset in {controls[name].group(2)} edges")
        if name in BLOCKS[test.block].reset_values and int(controls[name].group(4)):
            problems.append(f"{name} off its reset value in {controls[name].group(4)} edges")
    if int(data.group(1)) or int(data.group(2)):
        problems.append("unknown o_data or o_prdata")


def run_one(test, args):
    log_path = os.path.join(args.out, "logs", f"{test.name}.log")
    status_path = os.path.join(args.out, "logs", f"{test.name}.status")
    status, seconds = runner.run(poppy_command(test, args, status_path), log_path, args.timeout)
    facts, problems = judge(test, status, runner.read_log(log_path), args.timeout)
    return test, seconds, facts, problems, log_path


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def read_blocks(specs):
    tests = []
    for spec in specs:
        fields = spec.split(":")
        if len(fields) != 4 or fields[0] not in BLOCKS:
            sys.exit(f"expected --block {'|'.join(BLOCKS)}:test_list:file_list:netlist, not {spec}")
        block, test_list, files, netlist = fields
        for path in (test_list, files, netlist):
            if not os.path.isfile(path):
                sys.exit(f"missing input {path}")
        for test in read_list(test_list):
            test.block, test.files, test.netlist = block, files, netlist
            tests.append(test)
    names = [test.name for test in tests]
    if len(set(names)) != len(names):
        sys.exit("a test name appears twice in the lists")
    return tests


def main():
    parser = runner.arguments(__doc__, 2, 1200, "seconds per run", test_list=False)
    parser.add_argument("--block", action="append", default=[],
                        help="block:test_list:file_list:netlist, once a block")
    parser.add_argument("--library", action="append", default=[], help="cell model file")
    args = parser.parse_args()

    for path in args.library:
        if not os.path.isfile(path):
            sys.exit(f"missing input {path}")
    if not args.library:
        sys.exit("no cell model files")
    if not args.block:
        sys.exit("no blocks")
    tests = runner.select(read_blocks(args.block), args.only)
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
    print(f"{'test':<{width}}  {'block':<5} {'result':<6} {'time':>6} {'records':>8} {'headers':>8} "
          f"{'edges in reset':>14} {'after':>8}  records by sector or words by kind")
    print("-" * (width + 80))
    failed = 0
    for test, seconds, facts, problems, log_path in results:
        verdict = "FAIL" if problems else "PASS"
        failed += bool(problems)
        print(f"{test.name:<{width}}  {test.block:<5} {verdict:<6} {seconds:>5.0f}s {facts['records']:>8} "
              f"{facts['headers']:>8} {facts['in']:>14} {facts['after']:>8}  {facts['spread']}")
        for problem in problems:
            print(f"{'':<{width}}  {problem} ({log_path})")
    print("-" * (width + 80))
    print(f"PASS {len(results) - failed}  FAIL {failed}")

    with open(os.path.join(args.out, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("test\tblock\tverdict\tseconds\trecords\theaders\tedges_in_reset\t"
                     "edges_after_reset\tspread\tlog\n")
        for test, seconds, facts, problems, log_path in results:
            handle.write(f"{test.name}\t{test.block}\t{'FAIL' if problems else 'PASS'}\t{seconds:.0f}\t"
                         f"{facts['records']}\t{facts['headers']}\t{facts['in']}\t{facts['after']}\t"
                         f"{facts['spread']}\t{log_path}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
