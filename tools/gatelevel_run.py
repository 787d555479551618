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
LINES = {name: re.compile(pattern, re.MULTILINE) for name, pattern in {
    "start": r"^gl: first edge (with|without) an unknown output",
    "edges": r"^gl: (\d+) edges checked in reset, (\d+) after reset",
    "data": r"^gl: o_data unknown with o_valid (\d+), o_prdata unknown in a read (\d+)",
    # EOC: scoreboard summary and records by sector
    "compared": r"^SCOREBOARD: \d+ words seen, \d+ expected, \d+ compared \((\d+) records, (\d+) headers\), \w+",
    "errors": r"^SCOREBOARD: (\d+) errors",
    "sectors": r"^gl: records by sector (\d+) (\d+) (\d+) (\d+)",
    # cluster finder: lossless check and output words by kind
    "cf_lossless": r"^TARGET Lossless: (\d+) errors over (\d+) records",
    "kinds": r"^gl: words by kind (\d+) (\d+) (\d+) (\d+), idles \d+",
    # concentrator: lossless check, the reset that cuts an event, channel errors
    "mc_lossless": r"^TARGET Lossless: (\d+) errors over (\d+) events and (\d+) records",
    "resets": r"^env: cycles \d+, resets (\d+)",
    "cut": r"^env: events checked .*, cut by reset (\d+)",
    "channel": r"^link channel: frames \d+ \(dropped \d+, corrupted (\d+)\), return words \d+ \(dropped (\d+), "
               r"corrupted (\d+)",
    "frames": r"^gl: uplink frames (\d+), words \d+",
}.items()}
CONTROL = re.compile(r"^gl: (o_\w+) unknown after reset (\d+), unknown in reset \d+, wrong reset value (\d+)",
                     re.MULTILINE)

# testbench top, control outputs, and those of them that have no reset value
BLOCKS = {
    "eoc": ("tb", ("o_valid", "o_ctrl", "o_first", "o_inj", "o_pready", "o_pslverr"), ("o_ctrl", "o_first")),
    "cf": ("tb_cluster_finder", ("o_valid", "o_kind", "o_ready", "o_pready", "o_pslverr"), ("o_kind",)),
    "mc": ("tb_concentrator", ("o_valid", "o_first", "o_last", "o_pready", "o_pslverr"), ("o_first", "o_last")),
}


@dataclasses.dataclass(eq=False)
class Test:
    name: str
    plusargs: list
    min_records: int
    block: str
    files: str
    netlist: str


def numbers(found, name):
    return [int(value) for value in found[name].groups()]


# Each block's summary lines give the records checked and what its runs must
# show: records from every sector (EOC), control and cluster words and none of
# the unused kind (cluster finder), or a corrupted frame, a lost return word
# and a reset after the first that cuts an event (concentrator).
def judge_block(test, found, facts):
    needed = {"eoc": ("compared", "errors", "sectors"), "cf": ("cf_lossless", "kinds"),
              "mc": ("mc_lossless", "resets", "cut", "channel", "frames")}[test.block]
    missing = [name for name in needed if not found[name]]
    if missing:
        return ["no summary line " + ", ".join(missing)]
    if test.block == "eoc":
        (records, headers), (errors,), sectors = (numbers(found, name) for name in needed)
        facts.update(records=records, headers=headers, spread="sectors " + "/".join(map(str, sectors)))
        checks = {"a sector sent no record": 0 in sectors}
    elif test.block == "cf":
        (errors, records), (record, control, cluster, unused) = (numbers(found, name) for name in needed)
        facts.update(records=records, headers=control, spread=f"kinds {record}/{control}/{cluster}")
        checks = {"no control or no cluster word sent": not (control and cluster),
                  f"{unused} words of the unused kind": unused}
    else:
        (errors, events, records), (resets,), (cut,), channel, (frames,) = (numbers(found, name) for name in needed)
        corrupted, returns_lost = channel[0], channel[1] + channel[2]
        facts.update(records=records, headers=events, spread=f"frames {frames}, resets {resets}, cut {cut}, "
                     f"corrupted {corrupted}, returns lost {returns_lost}")
        checks = {"no frame sent": not frames, "no reset that cut an event": resets < 2 or not cut,
                  "no corrupted frame or no lost return word": not (corrupted and returns_lost)}
    checks[f"{records} records checked, under {test.min_records}"] = records < test.min_records
    checks[f"{errors} scoreboard errors"] = errors
    return [problem for problem, failed in checks.items() if failed]


def judge(test, status, text, timeout):
    facts = dict(records="-", headers="-", edges_in="-", edges_after="-", spread="-")
    failure = runner.judge(status, text, timeout, ERROR_LINE)
    if failure and failure[1] in ("timeout", "crash"):
        return facts, [failure[0]]
    problems = [failure[0]] if failure else []
    found = {name: pattern.search(text) for name, pattern in LINES.items()}
    problems += judge_block(test, found, facts)

    _, controls, unchecked = BLOCKS[test.block]
    summary = {match.group(1): match for match in CONTROL.finditer(text)}
    if not (found["start"] and found["edges"] and found["data"]) or set(summary) != set(controls):
        return facts, problems + ["no unknown-value summary"]
    facts["edges_in"], facts["edges_after"] = numbers(found, "edges")
    if found["start"].group(1) == "without":
        problems.append("every output was known at the first edge, so the run did not start from X")
    if 0 in numbers(found, "edges"):
        problems.append("no edge checked in or after reset")
    for name in controls:
        if int(summary[name].group(2)):
            problems.append(f"{name} unknown after reset in {summary[name].group(2)} edges")
        if name not in unchecked and int(summary[name].group(3)):
            problems.append(f"{name} off its reset value in {summary[name].group(3)} edges")
    if any(numbers(found, "data")):
        problems.append("unknown o_data or o_prdata")
    return facts, problems


# Cell and macro models run without their specify blocks. Registers start
# unknown, because no two-state or initial-value option is given.
def run_one(test, args):
    log_path = os.path.join(args.out, "logs", f"{test.name}.log")
    command = (["poppy", "sim", "-f", test.files, test.netlist] + [word for cell in args.library for word in ("-v", cell)]
               + ["-nospecify", "--timescale", "1ps/1ps", "--top", BLOCKS[test.block][0], "--seed",
                  str(runner.seed(test.plusargs)), "--status", log_path[:-4] + ".status"] + test.plusargs)
    status, seconds = runner.run(command, log_path, args.timeout)
    return (test, seconds, *judge(test, status, runner.read_log(log_path), args.timeout), log_path)


def read_blocks(specs):
    tests = []
    for spec in specs:
        fields = spec.split(":")
        if len(fields) != 4 or fields[0] not in BLOCKS:
            sys.exit(f"expected --block {'|'.join(BLOCKS)}:test_list:file_list:netlist, not {spec}")
        for path in fields[1:]:
            if not os.path.isfile(path):
                sys.exit(f"missing input {path}")
        for number, line in enumerate(open(fields[1], encoding="utf-8"), 1):
            words = line.split("#", 1)[0].split()
            if words and (len(words) < 3 or not words[1].isdigit() or not all(w.startswith("+") for w in words[2:])):
                sys.exit(f"{fields[1]}:{number}: expected 'name min_records +plusarg..'")
            if words:
                tests.append(Test(words[0], words[2:], int(words[1]), *fields[:1], *fields[2:]))
        if not any(test.block == fields[0] for test in tests):
            sys.exit(f"{fields[1]}: no tests")
    if len({test.name for test in tests}) != len(tests):
        sys.exit("a test name appears twice in the lists")
    return tests


def main():
    parser = runner.arguments(__doc__, 2, 1200, "seconds per run", test_list=False)
    parser.add_argument("--block", action="append", default=[], help="block:test_list:file_list:netlist")
    parser.add_argument("--library", action="append", default=[], help="cell model file")
    args = parser.parse_args()
    if not args.library or not args.block:
        sys.exit("no cell model files or no blocks")
    for path in args.library:
        if not os.path.isfile(path):
            sys.exit(f"missing input {path}")
    tests = runner.select(read_blocks(args.block), args.only)
    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)
    results = runner.run_all(args.jobs, [(run_one, test, args) for test in tests],
                             lambda result: f"{'FAIL' if result[3] else 'PASS':<6} {result[0].name} ({result[1]:.0f} s)")

    results.sort(key=lambda result: tests.index(result[0]))
    width = max(len(test.name) for test in tests)
    rows = [("test", "block", "result", "seconds", "records", "headers", "edges_in_reset", "edges_after_reset",
             "spread", "log")]
    for test, seconds, facts, problems, log_path in results:
        rows.append((test.name, test.block, "FAIL" if problems else "PASS", f"{seconds:.0f}", *map(str, facts.values()),
                     log_path))
        print(f"{test.name:<{width}}  " + "  ".join(rows[-1][1:9]) + "".join(f"\n    {p}" for p in problems))
    failed = sum(row[2] == "FAIL" for row in rows)
    print(f"PASS {len(results) - failed}  FAIL {failed}")
    with open(os.path.join(args.out, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("".join("\t".join(row) + "\n" for row in rows))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
