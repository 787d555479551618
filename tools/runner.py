# =============================================================================
# runner.py : processes and parallel runs of the test runners
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time

PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)


def arguments(description, jobs, timeout, timeout_help, test_list=True):
    parser = argparse.ArgumentParser(description=description)
    if test_list:
        parser.add_argument("test_list")
    parser.add_argument("--out", required=True, help="build folder")
    parser.add_argument("--jobs", type=int, default=jobs)
    parser.add_argument("--timeout", type=int, default=timeout, help=timeout_help)
    parser.add_argument("--only", default="", help="regular expression on test names")
    return parser


def seed(plusargs):
    return next((int(arg.split("=", 1)[1]) for arg in plusargs if arg.startswith("+seed=")), 1)


def select(tests, only):
    tests = [test for test in tests if re.search(only, test.name)]
    if not tests:
        sys.exit(f"no test matches {only}")
    return tests


# The status is the exit status, None after a time-out, -1 where the command
# could not start, or minus the signal that ended it. Each command runs in a
# process group of its own, so that a time-out also ends its children.
def run(command, log_path, timeout, cwd=None):
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                       cwd=cwd)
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
    if not PASS_LINE.search(text):
        return "no TEST PASSED line", "nopass"
    return None


def read_log(log_path):
    with open(log_path, encoding="utf-8", errors="replace") as log:
        return log.read()


def run_all(jobs, calls, progress):
    """Runs each (function, argument..) on a pool and prints progress(result)
    as each one ends."""
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for future in concurrent.futures.as_completed([pool.submit(*call) for call in calls]):
            results.append(future.result())
            print(progress(results[-1]), flush=True)
    return results
