#!/usr/bin/env python3
# =============================================================================
# run_tests.py : regression runner for Poppy and Verilator
# =============================================================================
"""Runs every test of a test list in Poppy and in Verilator, or in the simulators
named, in parallel."""

import dataclasses
import os
import re
import shlex
import sys
import threading
import time

import runner

BUILDS = ("large", "small", "none")
SIMULATORS = ("poppy", "verilator")
ERROR_LINE = re.compile(r"^(%Error|%Fatal|ERROR:|FATAL:|TEST FAILED)", re.MULTILINE)


@dataclasses.dataclass(eq=False)
class Test:
    name: str
    top: str
    build: str
    files: str
    plusargs: list
    xfail: bool  # known to fail
    record_only: bool  # run in the simulator of record only

    @property
    def seed(self):
        return runner.seed(self.plusargs)

    @property
    def dut(self):
        # Unit testbenches are named tb_UNIT and test dmp_UNIT.
        if self.top.startswith("tb_"):
            return "dmp_" + self.top[3:]
        return "dmp_eoc" if self.build != "none" else self.top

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
        markers = set()
        while words and words[-1] in ("xfail", "record"):
            markers.add(words.pop())
        if not words and not markers:
            continue
        problem = ("expected name, top, build, file list and plusargs" if len(words) < 4
                   else f"build '{words[2]}' is not one of {', '.join(BUILDS)}" if words[2] not in BUILDS
                   else f"file list {words[3]} is missing" if not os.path.isfile(words[3])
                   else next((f"'{arg}' is not a plusarg" for arg in words[4:] if not arg.startswith("+")), None)
                   or (f"test {words[0]} is listed twice" if words[0] in {test.name for test in tests} else None))
        if problem:
            sys.exit(f"{path}:{number}: {problem}")
        tests.append(Test(*words[:4], words[4:], "xfail" in markers, "record" in markers))
    if not tests:
        sys.exit(f"{path}: no tests")
    return tests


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
        event = self.done[test.key][0]
        if owner:
            os.makedirs(folder, exist_ok=True)
            log_path = os.path.join(folder, "build.log")
            command = (["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--x-initial", "unique",
                        "--x-assign", "unique", "-f", test.files, "--top-module", test.top, "--Mdir", folder,
                        "-o", "sim", "--build-jobs", str(max(1, self.args.jobs // 2))]
                       + shlex.split(self.args.verilator_options) + test.defines)
            status, _ = runner.run(command, log_path, self.args.timeout)
            built = status == 0 and os.path.isfile(os.path.join(folder, "sim"))
            self.done[test.key][1] = None if built else f"build failed, see {log_path}"
            event.set()
        event.wait()
        return folder, self.done[test.key][1]


def run_one(test, simulator, args, builds):
    log_path = os.path.join(args.out, "logs", f"{test.name}.{simulator}.log")
    start = time.monotonic()
    failure = None
    if simulator == "poppy":
        status_path = log_path[:-4] + ".status"
        if os.path.exists(status_path):
            os.remove(status_path)
        command = (["poppy", "sim", "-f", test.files, "--top", test.top, "--seed", str(test.seed),
                    "--status", status_path, f"--two-state=random:{test.seed}", "--two-state-module", test.dut]
                   + test.defines + test.plusargs)
        status, _ = runner.run(command, log_path, args.timeout)
        if status is not None and os.path.isfile(status_path) and open(status_path).readline().strip() == "refused":
            failure = ("sources refused", "build")
    else:
        folder, failure = builds.get(test)
        if failure:
            open(log_path, "w", encoding="utf-8").write(failure + "\n")
            failure = (failure, "build")
        else:
            command = [os.path.join(folder, "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
            if args.coverage:
                command.append(f"+verilator+coverage+file+{os.path.join(args.coverage, test.name + '.dat')}")
            status, _ = runner.run(command + test.plusargs, log_path, args.timeout)
    if not failure:
        failure = runner.judge(status, runner.read_log(log_path), args.timeout, ERROR_LINE)
    verdict = ("XPASS" if not failure else "XFAIL") if test.xfail else ("PASS" if not failure else "FAIL")
    reason, cause = failure or ("", "pass")
    return test, simulator, verdict, time.monotonic() - start, reason, log_path, cause


def main():
    parser = runner.arguments(__doc__, os.cpu_count() or 1, 600, "seconds per build or run")
    parser.add_argument("--simulators", default=" ".join(SIMULATORS),
                        help="simulators to run, separated by blanks or commas")
    parser.add_argument("--results", help="also write one tab-separated line per run here")
    parser.add_argument("--verilator-options", default="", help="further options of every Verilator build")
    parser.add_argument("--coverage", help="Verilator runs write their coverage data here")
    args = parser.parse_args()

    simulators = [name for name in re.split(r"[\s,]+", args.simulators) if name]
    if not simulators or set(simulators) - set(SIMULATORS):
        sys.exit(f"simulators must be among {', '.join(SIMULATORS)}, not '{args.simulators}'")
    if args.coverage and simulators != ["verilator"]:
        sys.exit("coverage is counted in Verilator only: run with --simulators verilator")
    tests = runner.select(read_list(args.test_list), args.only)
    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)
    if args.coverage:
        os.makedirs(args.coverage, exist_ok=True)

    # Verilator builds go first, so that no worker waits on one while others idle.
    both = [test for test in tests if not test.record_only and "verilator" in simulators]
    first = {}
    for test in both:
        first.setdefault(test.key, test)
    leading = list(first.values())
    queue = ([(test, "verilator") for test in leading] + [(test, "poppy") for test in tests if "poppy" in simulators]
             + [(test, "verilator") for test in both if test not in leading])
    builds = Builds(args)
    results = runner.run_all(args.jobs, [(run_one, test, simulator, args, builds) for test, simulator in queue],
                             lambda result: f"{result[2]:<6} {result[0].name} ({result[1]}, {result[3]:.0f} s)")

    pairs = [(test.name, simulator) for test in tests for simulator in simulators]
    order = {pair: index for index, pair in enumerate(pairs)}
    results.sort(key=lambda result: order[(result[0].name, result[1])])
    width = max(len(test.name) for test in tests)
    print(f"\n{'test':<{width}}  {'simulator':<10} {'result':<6} {'time':>6}  note\n" + "-" * (width + 40))
    for test, simulator, verdict, seconds, reason, log_path, _ in results:
        note = {"FAIL": f"{reason} ({log_path})", "XFAIL": reason,
                "XPASS": "expected to fail: take xfail off the list"}.get(verdict, "")
        print(f"{test.name:<{width}}  {simulator:<10} {verdict:<6} {seconds:>5.0f}s  {note}")
    counts = {verdict: sum(result[2] == verdict for result in results) for verdict in ("PASS", "FAIL", "XFAIL", "XPASS")}
    print("-" * (width + 40) + "\n" + "  ".join(f"{verdict} {count}" for verdict, count in counts.items()))
    if args.results:
        with open(args.results, "w", encoding="utf-8") as handle:
            handle.write("test\tsimulator\tverdict\tcause\tseconds\tlog\n")
            for test, simulator, verdict, seconds, _, log_path, cause in results:
                handle.write(f"{test.name}\t{simulator}\t{verdict}\t{cause}\t{seconds:.0f}\t{log_path}\n")
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
