#!/usr/bin/env python3
# =============================================================================
# run_tests.py : regression and gate-level runner for Poppy and Verilator
# =============================================================================
"""Runs every test of a test list in Poppy and in Verilator, or in the
simulators named, in parallel. With --netlist, runs each test in Poppy on the
synthesized netlist of its block, from unknown register values, and judges it
from the summary lines of the block's monitor and testbench."""

import argparse
import concurrent.futures
import dataclasses
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

BUILDS = ("large", "small", "none")
SIMULATORS = ("poppy", "verilator")
PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)
ERROR_LINE = re.compile(r"^(%Error|%Fatal|ERROR:|FATAL:|TEST FAILED)", re.MULTILINE)
GL_ERROR_LINE = re.compile(r"^(ERROR|FATAL|TEST FAILED)|\bERROR gl:", re.MULTILINE)

# Gate level: the block of each testbench top, its control outputs, those of
# them without a reset value, and the summary lines that its runs must print
GL_BLOCKS = {"tb": ("eoc", ("o_valid", "o_ctrl", "o_first", "o_inj", "o_pready", "o_pslverr"), ("o_ctrl", "o_first")),
             "tb_cluster_finder": ("cf", ("o_valid", "o_kind", "o_ready", "o_pready", "o_pslverr"), ("o_kind",)),
             "tb_concentrator": ("mc", ("o_valid", "o_first", "o_last", "o_pready", "o_pslverr"), ("o_first", "o_last"))}
GL_LINES = {name: re.compile(pattern, re.MULTILINE) for name, pattern in {
    "start": r"^gl: first edge (with|without) an unknown output",
    "edges": r"^gl: (\d+) edges checked in reset, (\d+) after reset",
    "data": r"^gl: o_data unknown with o_valid (\d+), o_prdata unknown in a read (\d+)",
    "compared": r"^SCOREBOARD: \d+ words seen, \d+ expected, \d+ compared \((\d+) records, (\d+) headers\), \w+",
    "errors": r"^SCOREBOARD: (\d+) errors",
    "sectors": r"^gl: records by sector (\d+) (\d+) (\d+) (\d+)",
    "cf_lossless": r"^TARGET Lossless: (\d+) errors over (\d+) records",
    "kinds": r"^gl: words by kind (\d+) (\d+) (\d+) (\d+), idles \d+",
    "mc_lossless": r"^TARGET Lossless: (\d+) errors over (\d+) events and (\d+) records",
    "resets": r"^env: cycles \d+, resets (\d+)",
    "cut": r"^env: events checked .*, cut by reset (\d+)",
    "channel": r"^link channel: frames \d+ \(dropped \d+, corrupted (\d+)\), return words \d+ \(dropped (\d+), "
               r"corrupted (\d+)",
    "frames": r"^gl: uplink frames (\d+), words \d+",
}.items()}
GL_CONTROL = re.compile(r"^gl: (o_\w+) unknown after reset (\d+), unknown in reset \d+, wrong reset value (\d+)",
                        re.MULTILINE)

@dataclasses.dataclass(eq=False)
class Test:
    name: str
    top: str
    build: str
    files: str
    plusargs: list
    xfail: bool  # known to fail
    record_only: bool  # run in the simulator of record only
    missed: frozenset = frozenset()  # targets known to be missed, the only failure allowed

    def plusarg(self, name, default):
        return next((int(arg.split("=", 1)[1]) for arg in self.plusargs if arg.startswith(f"+{name}=")), default)

    @property
    def dut(self):
        # Unit testbenches are named tb_UNIT and test dmp_UNIT.
        return "dmp_" + self.top[3:] if self.top.startswith("tb_") else "dmp_eoc" if self.build != "none" else self.top

    @property
    def defines(self):
        return ["+define+DMP_SMALL_BUILD"] if self.build == "small" else []

    @property
    def key(self):
        return f"{self.top}_{self.build}_" + re.sub(r"[^A-Za-z0-9]+", "_", self.files).strip("_")

def read_list(path):
    tests = []
    for number, line in enumerate(open(path, encoding="utf-8"), 1):
        words = shlex.split(line, comments=True)
        markers, missed = set(), frozenset()
        while words and (words[-1] in ("xfail", "record") or words[-1].startswith("xfail=")):
            marker = words.pop()
            if marker.startswith("xfail="):
                marker, missed = "xfail", frozenset(marker[6:].split(","))
            markers.add(marker)
        if not words and not markers:
            continue
        problem = ("expected name, top, build, file list and plusargs" if len(words) < 4
                   else f"build '{words[2]}' is not one of {', '.join(BUILDS)}" if words[2] not in BUILDS
                   else f"file list {words[3]} is missing" if not os.path.isfile(words[3])
                   else next((f"'{arg}' is not a plusarg" for arg in words[4:] if not arg.startswith("+")), None)
                   or (f"test {words[0]} is listed twice" if words[0] in {test.name for test in tests} else None))
        if problem:
            sys.exit(f"{path}:{number}: {problem}")
        tests.append(Test(*words[:4], words[4:], "xfail" in markers, "record" in markers, missed))
    return tests or sys.exit(f"{path}: no tests")

# -----------------------------------------------------------------------------
# Processes
# -----------------------------------------------------------------------------
# The status is the exit status, None after a time-out, -1 where the command
# could not start, or minus the signal that ended it. Each command runs in a
# process group of its own, so that a time-out also ends its children.
def run(command, log_path, timeout):
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
            try:
                return process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return -1

def known_miss(text, missed, error_line):
    """True where a run failed only by missing targets of the set missed."""
    misses = re.findall(r"^TARGET (\S+) .* miss\s*$", text, re.MULTILINE)
    count = re.compile(r"^FATAL: \S+: (\d+) errors\s*$")
    for match in error_line.finditer(text):
        line = text[match.start():].splitlines()[0]
        counted = count.match(line)
        if line.strip() != "TEST FAILED" and not (counted and int(counted.group(1)) == len(misses)):
            return False
    return bool(misses) and set(misses) <= missed

def judge(status, text, timeout, error_line):
    """Reason and cause of a failed run, or None for a pass."""
    if status is None:
        return f"time-out after {timeout} s", "timeout"
    if status < 0:
        return ("could not start" if status == -1 else f"crash (signal {-status})"), "crash"
    error = error_line.search(text)
    if error:
        return "error line: " + text[error.start():].splitlines()[0][:70], "fail"
    if status != 0:
        return f"exit status {status}", "nopass"
    return None if PASS_LINE.search(text) else ("no TEST PASSED line", "nopass")

class Builds:
    """Compiles each Verilator model once, on first use."""

    def __init__(self, args):
        self.args, self.lock, self.done = args, threading.Lock(), {}

    def get(self, test):
        folder = os.path.join(self.args.out, "verilator", test.key)
        with self.lock:
            owner = test.key not in self.done
            if owner:
                self.done[test.key] = [threading.Event(), None]
        if owner:
            os.makedirs(folder, exist_ok=True)
            log_path = os.path.join(folder, "build.log")
            command = (["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--x-initial", "unique",
                        "--x-assign", "unique", "-f", test.files, "--top-module", test.top, "--Mdir", folder,
                        "-o", "sim", "--build-jobs", str(max(1, self.args.jobs // 2))]
                       + shlex.split(self.args.verilator_options) + test.defines)
            built = run(command, log_path, self.args.timeout) == 0 and os.path.isfile(os.path.join(folder, "sim"))
            self.done[test.key][1] = None if built else f"build failed, see {log_path}"
            self.done[test.key][0].set()
        self.done[test.key][0].wait()
        return folder, self.done[test.key][1]

# -----------------------------------------------------------------------------
# Gate level
# -----------------------------------------------------------------------------
# Each block's summary lines give the records checked and what its runs must
# show: records from every sector (EOC), control and cluster words and none of
# the unused kind (cluster finder), or a corrupted frame, a lost return word
# and a reset after the first that cuts an event (concentrator). The monitor
# fails a run on an unknown or wrong control output itself, and its summary
# shows that the run started from unknown values and checked edges in and
# after reset.
def gl_judge(test, text, notes):
    block, controls, unchecked = GL_BLOCKS[test.top]
    found = {name: pattern.search(text) for name, pattern in GL_LINES.items()}
    needed = {"eoc": ("compared", "errors", "sectors"), "cf": ("cf_lossless", "kinds"),
              "mc": ("mc_lossless", "resets", "cut", "channel", "frames")}[block] + ("start", "edges", "data")
    if not all(found[name] for name in needed):
        return ["no summary line " + ", ".join(name for name in needed if not found[name])]
    values = {name: [int(value) for value in found[name].groups() if value.isdigit()] for name in needed}
    if block == "eoc":
        (records, headers), (errors,), sectors = values["compared"], values["errors"], values["sectors"]
        notes.append("sectors " + "/".join(map(str, sectors)))
        checks = {"a sector sent no record": 0 in sectors}
    elif block == "cf":
        (errors, records), (record, headers, cluster, unused) = values["cf_lossless"], values["kinds"]
        notes.append(f"kinds {record}/{headers}/{cluster}")
        checks = {"no control or no cluster word sent": not (headers and cluster),
                  f"{unused} words of the unused kind": unused}
    else:
        (errors, headers, records), (corrupted, dropped, bad) = values["mc_lossless"], values["channel"]
        (resets,), (cut,), (frames,) = values["resets"], values["cut"], values["frames"]
        notes.append(f"frames {frames}, resets {resets}, cut {cut}, corrupted {corrupted}, returns lost {dropped + bad}")
        checks = {"no frame sent": not frames, "no reset that cut an event": resets < 2 or not cut,
                  "no corrupted frame or no lost return word": not (corrupted and dropped + bad)}
    notes.append(f"{records} records, {headers} headers, edges {values['edges'][0]} in and {values['edges'][1]} after reset")
    summary = {match.group(1): match.groups()[1:] for match in GL_CONTROL.finditer(text)}
    checks.update({f"{records} records checked, under {test.plusarg('min_records', 1)}":
                   records < test.plusarg("min_records", 1),
                   f"{errors} scoreboard errors": errors,
                   "every output was known at the first edge, so the run did not start from X":
                   found["start"].group(1) == "without",
                   "no edge checked in or after reset": 0 in values["edges"],
                   "unknown o_data or o_prdata": any(values["data"]),
                   "no unknown-value summary of every control output": set(summary) != set(controls)})
    checks.update({f"{name} unknown after reset or off its reset value": summary[name][0] != "0"
                   or name not in unchecked and summary[name][1] != "0" for name in controls if name in summary})
    return [problem for problem, failed in checks.items() if failed]

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
def run_one(test, simulator, args, builds):
    log_path = os.path.join(args.out, "logs", f"{test.name}.{simulator}.log")
    start, failure, notes = time.monotonic(), None, []
    seed = str(test.plusarg("seed", 1))
    if simulator != "verilator":
        status_path = log_path[:-4] + ".status"
        if os.path.exists(status_path):
            os.remove(status_path)
        command = ["poppy", "sim", "-f", test.files, "--top", test.top, "--seed", seed, "--status", status_path]
        if simulator == "gatelevel":
            # cell and macro models without their specify blocks, registers starting unknown
            command[4:4] = [args.netlists[GL_BLOCKS[test.top][0]]] + [w for cell in args.library for w in ("-v", cell)]
            command += ["-nospecify", "--timescale", "1ps/1ps"]
        else:
            command += [f"--two-state=random:{seed}", "--two-state-module", test.dut]
        status = run(command + test.defines + test.plusargs, log_path, args.timeout)
        if status is not None and os.path.isfile(status_path) and open(status_path).readline().strip() == "refused":
            failure = ("sources refused", "build")
    else:
        folder, failure = builds.get(test)
        if failure:
            open(log_path, "w", encoding="utf-8").write(failure + "\n")
            failure = (failure, "build")
        else:
            command = [os.path.join(folder, "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
            if args.coverage:
                command.append(f"+verilator+coverage+file+{os.path.join(args.coverage, test.name + '.dat')}")
            status = run(command + test.plusargs, log_path, args.timeout)
    text = open(log_path, encoding="utf-8", errors="replace").read()
    error_line = GL_ERROR_LINE if simulator == "gatelevel" else ERROR_LINE
    failure = failure or judge(status, text, args.timeout, error_line)
    problems = []
    if simulator == "gatelevel" and (not failure or failure[1] not in ("timeout", "crash")):
        problems = gl_judge(test, text, notes)
        if problems and not failure:
            failure = ("; ".join(problems), "fail")
        elif problems:
            notes += problems
    if failure and test.missed and (failure[1] != "fail" or problems or not known_miss(text, test.missed, error_line)):
        failure, verdict = (f"failed beyond the known miss of {', '.join(sorted(test.missed))}: {failure[0]}",
                            failure[1]), "FAIL"
    else:
        verdict = ("XPASS" if not failure else "XFAIL") if test.xfail else ("PASS" if not failure else "FAIL")
    reason, cause = failure or ("", "pass")
    return test, simulator, verdict, time.monotonic() - start, reason, log_path, cause, "; ".join(notes)

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test_list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per build or run")
    parser.add_argument("--simulators", default=" ".join(SIMULATORS), help="separated by blanks or commas")
    for name in ("out", "only", "results", "verilator-options", "coverage"):
        parser.add_argument("--" + name, default="", required=name == "out")
    for name in ("netlist", "library"):  # block=netlist and cell models of a gate-level run
        parser.add_argument("--" + name, action="append", default=[])
    parser.add_argument("--skip-long", action="store_true", help="leave out the long runs marked record")
    args = parser.parse_args()

    args.netlists = dict(spec.split("=", 1) for spec in args.netlist)
    simulators = ["gatelevel"] if args.netlist else [name for name in re.split(r"[\s,]+", args.simulators) if name]
    if not simulators or set(simulators) - set(SIMULATORS) - {"gatelevel"}:
        sys.exit(f"simulators must be among {', '.join(SIMULATORS)}, not '{args.simulators}'")
    if args.coverage and simulators != ["verilator"]:
        sys.exit("coverage is counted in Verilator only: run with --simulators verilator")
    missing = [path for path in list(args.netlists.values()) + args.library if not os.path.isfile(path)]
    if missing or args.netlist and not args.library:
        sys.exit(f"missing input {missing[0] if missing else 'cell model files'}")
    tests = [test for test in read_list(args.test_list) if re.search(args.only, test.name)
             and not (args.skip_long and test.record_only)]
    if args.netlist:
        if any(test.top not in GL_BLOCKS for test in tests):
            sys.exit("a gate-level test has a testbench top of no block")
        tests = [test for test in tests if GL_BLOCKS[test.top][0] in args.netlists]
    if not tests:
        sys.exit(f"no test matches {args.only}")
    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)
    if args.coverage:
        os.makedirs(args.coverage, exist_ok=True)

    # Verilator builds go first, so that no worker waits on one while others idle.
    both = [test for test in tests if not test.record_only and "verilator" in simulators]
    first = {}
    for test in both:
        first.setdefault(test.key, test)
    queue = ([(test, "verilator") for test in first.values()]
             + [(test, simulator) for test in tests for simulator in simulators if simulator != "verilator"]
             + [(test, "verilator") for test in both if test not in first.values()])
    builds, results = Builds(args), []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        calls = [pool.submit(run_one, test, simulator, args, builds) for test, simulator in queue]
        for future in concurrent.futures.as_completed(calls):
            results.append(future.result())
            print(f"{results[-1][2]:<6} {results[-1][0].name} ({results[-1][1]}, {results[-1][3]:.0f} s)", flush=True)

    # failures and known failures again, in list order, with their reasons
    order = {pair: index for index, pair in enumerate((test.name, sim) for test in tests for sim in simulators)}
    results.sort(key=lambda result: order[(result[0].name, result[1])])
    for test, simulator, verdict, _, reason, log_path, _, notes in results:
        if verdict != "PASS":
            print(f"{verdict:<6} {test.name} ({simulator}): " + {"FAIL": f"{reason} ({log_path}) {notes}",
                  "XPASS": "expected to fail: take xfail off the list"}.get(verdict, reason))
    counts = {verdict: sum(result[2] == verdict for result in results) for verdict in ("PASS", "FAIL", "XFAIL", "XPASS")}
    print("  ".join(f"{verdict} {count}" for verdict, count in counts.items()))
    if args.results:
        with open(args.results, "w", encoding="utf-8") as handle:
            handle.write("test\tsimulator\tverdict\tcause\tseconds\tlog\tnotes\n")
            for test, simulator, verdict, seconds, _, log_path, cause, notes in results:
                handle.write(f"{test.name}\t{simulator}\t{verdict}\t{cause}\t{seconds:.0f}\t{log_path}\t{notes}\n")
    return 1 if counts["FAIL"] else 0

if __name__ == "__main__":
    sys.exit(main())
