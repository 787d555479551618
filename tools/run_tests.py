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
# xfail: known to fail; record: run in the simulator of record only
MARKERS = ("xfail", "record")
ERROR_LINE = re.compile(r"^(%Error|%Fatal|ERROR:|FATAL:|TEST FAILED)", re.MULTILINE)
POPPY_REFUSED = "refused"
SMALL_DEFINE = "DMP_SMALL_BUILD"
TOP_DUT = "dmp_eoc"


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
@dataclasses.dataclass(eq=False)
class Test(runner.Test):
    top: str
    build: str
    files: str
    xfail: bool
    record_only: bool

    @property
    def dut(self):
        # Unit testbenches are named tb_UNIT and test dmp_UNIT.
        if self.top.startswith("tb_"):
            return "dmp_" + self.top[3:]
        return TOP_DUT if self.build != "none" else self.top

    @property
    def defines(self):
        return [SMALL_DEFINE] if self.build == "small" else []


def read_list(path):
    tests = []
    names = set()
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = shlex.split(line, comments=True)
            if not words:
                continue
            where = f"{path}:{number}"
            markers = set()
            while words and words[-1] in MARKERS:
                markers.add(words.pop())
            if len(words) < 4:
                sys.exit(f"{where}: expected name, top, build, file list and plusargs")
            name, top, build, files = words[:4]
            plusargs = words[4:]
            if build not in BUILDS:
                sys.exit(f"{where}: build '{build}' is not one of {', '.join(BUILDS)}")
            if not os.path.isfile(files):
                sys.exit(f"{where}: file list {files} is missing")
            bad = [arg for arg in plusargs if not arg.startswith("+")]
            if bad:
                sys.exit(f"{where}: '{bad[0]}' is not a plusarg")
            if name in names:
                sys.exit(f"{where}: test {name} is listed twice")
            names.add(name)
            tests.append(Test(name, plusargs, top, build, files, "xfail" in markers,
                              "record" in markers))
    if not tests:
        sys.exit(f"{path}: no tests")
    return tests


# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------
def poppy_command(test, status_path):
    command = ["poppy", "sim", "-f", test.files, "--top", test.top, "--seed", str(test.seed),
               "--status", status_path,
               f"--two-state=random:{test.seed}", "--two-state-module", test.dut]
    command += [f"+define+{name}" for name in test.defines]
    return command + test.plusargs


def verilator_key(test):
    return f"{test.top}_{test.build}_" + re.sub(r"[^A-Za-z0-9]+", "_", test.files).strip("_")


def verilator_build_command(test, folder, jobs, options=()):
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
               "--x-initial", "unique", "--x-assign", "unique",
               "-f", test.files, "--top-module", test.top,
               "--Mdir", folder, "-o", "sim", "--build-jobs", str(jobs)]
    command += list(options)
    return command + [f"+define+{name}" for name in test.defines]


def verilator_run_command(test, folder, coverage_dir=None):
    command = [os.path.join(folder, "sim"), "+verilator+rand+reset+2",
               f"+verilator+seed+{test.seed}"]
    if coverage_dir:
        data = os.path.join(coverage_dir, f"{test.name}.dat")
        command.append(f"+verilator+coverage+file+{data}")
    return command + test.plusargs


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------
# Causes: pass, fail (the test or an assertion failed), build, timeout, crash
# and nopass (ended without a verdict).
def judge(status, log_path, timeout):
    text = runner.read_log(log_path)
    early = runner.ended_early(status, timeout)
    if early:
        return (False,) + early
    error = ERROR_LINE.search(text)
    if error:
        return False, "error line: " + text[error.start():].splitlines()[0][:60], "fail"
    if status != 0:
        return False, f"exit status {status}", "nopass"
    if not runner.PASS_LINE.search(text):
        return False, "no TEST PASSED line", "nopass"
    return True, "", "pass"


def poppy_refused(status_path):
    try:
        with open(status_path, encoding="utf-8") as handle:
            return handle.readline().strip() == POPPY_REFUSED
    except OSError:
        return False


class Builds:
    """Compiles each Verilator model once, on first use."""

    def __init__(self, out_dir, timeout, jobs, options=()):
        self.out_dir = out_dir
        self.timeout = timeout
        self.jobs = jobs
        self.options = options
        self.lock = threading.Lock()
        self.events = {}
        self.results = {}

    def get(self, test):
        key = verilator_key(test)
        with self.lock:
            owner = key not in self.events
            if owner:
                self.events[key] = threading.Event()
            event = self.events[key]
        folder = os.path.join(self.out_dir, "verilator", key)
        if owner:
            os.makedirs(folder, exist_ok=True)
            log_path = os.path.join(folder, "build.log")
            command = verilator_build_command(test, folder, self.jobs, self.options)
            status, _ = runner.run(command, log_path, self.timeout)
            ok = status == 0 and os.path.isfile(os.path.join(folder, "sim"))
            reason = "" if ok else f"build failed, see {log_path}"
            self.results[key] = (ok, reason)
            event.set()
        event.wait()
        return folder, self.results[key]


def run_one(test, simulator, args, builds):
    log_dir = os.path.join(args.out, "logs")
    log_path = os.path.join(log_dir, f"{test.name}.{simulator}.log")
    if simulator == "poppy":
        status_path = log_path[:-len(".log")] + ".status"
        if os.path.exists(status_path):
            os.remove(status_path)
        status, seconds = runner.run(poppy_command(test, status_path), log_path, args.timeout)
        passed, reason, cause = judge(status, log_path, args.timeout)
        if status is not None and poppy_refused(status_path):
            passed, reason, cause = False, "sources refused", "build"
    else:
        start = time.monotonic()
        folder, (built, reason) = builds.get(test)
        if built:
            status, _ = runner.run(verilator_run_command(test, folder, args.coverage), log_path,
                                   args.timeout)
            passed, reason, cause = judge(status, log_path, args.timeout)
        else:
            passed, cause = False, "build"
            with open(log_path, "w", encoding="utf-8") as log:
                log.write(reason + "\n")
        seconds = time.monotonic() - start
    if test.xfail:
        verdict = "XPASS" if passed else "XFAIL"
    else:
        verdict = "PASS" if passed else "FAIL"
    return test, simulator, verdict, seconds, reason, log_path, cause


def main():
    parser = runner.arguments(__doc__, os.cpu_count() or 1, 600, "seconds per build or run")
    parser.add_argument("--simulators", default=" ".join(SIMULATORS),
                        help="simulators to run, separated by blanks or commas")
    parser.add_argument("--results", help="also write one tab-separated line per run here")
    parser.add_argument("--verilator-options", default="",
                        help="further options of every Verilator build, separated by blanks")
    parser.add_argument("--coverage", help="Verilator runs write their coverage data here")
    args = parser.parse_args()

    simulators = [name for name in re.split(r"[\s,]+", args.simulators) if name]
    unknown = [name for name in simulators if name not in SIMULATORS]
    if unknown or not simulators:
        sys.exit(f"simulators must be among {', '.join(SIMULATORS)}, not '{args.simulators}'")
    if args.coverage and simulators != ["verilator"]:
        sys.exit("coverage is counted in Verilator only: run with --simulators verilator")

    tests = runner.select(read_list(args.test_list), args.only)
    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)
    if args.coverage:
        os.makedirs(args.coverage, exist_ok=True)

    builds = Builds(args.out, args.timeout, max(1, args.jobs // 2),
                    shlex.split(args.verilator_options))
    pairs = [(test, simulator) for test in tests for simulator in simulators]

    # Verilator builds go first, so that no worker waits on one while others idle.
    both = [test for test in tests if not test.record_only and "verilator" in simulators]
    first_of_build = {}
    for test in both:
        first_of_build.setdefault(verilator_key(test), test)
    leading = list(first_of_build.values())
    queue = ([(test, "verilator") for test in leading]
             + [(test, "poppy") for test in tests if "poppy" in simulators]
             + [(test, "verilator") for test in both if test not in leading])

    results = runner.run_all(
        args.jobs, [(run_one, test, simulator, args, builds) for test, simulator in queue],
        lambda result: f"{result[2]:<6} {result[0].name} ({result[1]}, {result[3]:.0f} s)")

    # -------------------------------------------------------------------------
    # Summary
    # -------------------------------------------------------------------------
    order = {(test.name, simulator): index for index, (test, simulator) in enumerate(pairs)}
    results.sort(key=lambda result: order[(result[0].name, result[1])])
    width = max(len(test.name) for test in tests)
    print()
    print(f"{'test':<{width}}  {'simulator':<10} {'result':<6} {'time':>6}  note")
    print("-" * (width + 40))
    for test, simulator, verdict, seconds, reason, log_path, _ in results:
        note = reason if verdict in ("FAIL", "XFAIL") else ""
        if verdict == "FAIL":
            note = f"{note} ({log_path})"
        if verdict == "XPASS":
            note = "expected to fail: take xfail off the list"
        print(f"{test.name:<{width}}  {simulator:<10} {verdict:<6} {seconds:>5.0f}s  {note}")
    counts = {verdict: sum(1 for result in results if result[2] == verdict)
              for verdict in ("PASS", "FAIL", "XFAIL", "XPASS")}
    print("-" * (width + 40))
    print("  ".join(f"{verdict} {count}" for verdict, count in counts.items()))

    # Machine-readable results
    if args.results:
        with open(args.results, "w", encoding="utf-8") as handle:
            handle.write("test\tsimulator\tverdict\tcause\tseconds\tlog\n")
            for test, simulator, verdict, seconds, _, log_path, cause in results:
                handle.write(f"{test.name}\t{simulator}\t{verdict}\t{cause}\t{seconds:.0f}\t{log_path}\n")
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
