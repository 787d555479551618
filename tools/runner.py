# =============================================================================
# runner.py : processes and parallel runs of the test runners
# =============================================================================

import argparse
import concurrent.futures
import dataclasses
import os
import re
import shlex
import signal
import subprocess
import sys
import time

PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
def arguments(description, jobs, timeout, timeout_help, test_list=True):
    parser = argparse.ArgumentParser(description=description)
    if test_list:
        parser.add_argument("test_list")
    parser.add_argument("--out", required=True, help="build folder")
    parser.add_argument("--jobs", type=int, default=jobs)
    parser.add_argument("--timeout", type=int, default=timeout, help=timeout_help)
    parser.add_argument("--only", default="", help="regular expression on test names")
    return parser


@dataclasses.dataclass(eq=False)
class Test:
    name: str
    plusargs: list

    @property
    def seed(self):
        for arg in self.plusargs:
            if arg.startswith("+seed="):
                return int(arg.split("=", 1)[1])
        return 1


def select(tests, only):
    if not only:
        return tests
    tests = [test for test in tests if re.search(only, test.name)]
    if not tests:
        sys.exit(f"no test matches {only}")
    return tests


# -----------------------------------------------------------------------------
# Processes
# -----------------------------------------------------------------------------
# The status is the exit status, None after a time-out, -1 where the command
# could not start, or minus the signal that ended it.
def run(command, log_path, timeout):
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            # A group of its own, so that a time-out also ends its children.
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                status = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                status = None
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            status = -1
    return status, time.monotonic() - start


def ended_early(status, timeout):
    """Reason and cause where the run gave no exit status, else None."""
    if status is None:
        return f"time-out after {timeout} s", "timeout"
    if status == -1:
        return "could not start", "crash"
    if status < 0:
        return f"crash (signal {-status})", "crash"
    return None


def read_log(log_path):
    with open(log_path, encoding="utf-8", errors="replace") as log:
        return log.read()


# -----------------------------------------------------------------------------
# Parallel runs
# -----------------------------------------------------------------------------
def run_all(jobs, calls, progress):
    """Runs each (function, argument..) on a pool and prints progress(result)
    as each one ends."""
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(*call) for call in calls]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())
            print(progress(results[-1]), flush=True)
    return results
