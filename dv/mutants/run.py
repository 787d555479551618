#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and judge it
# =============================================================================
"""Applies each mutant row to a copy of the repository and runs its tests
there in the simulator of record, through make. Without IDs the rows of the
units in ci_units.txt are run. A kill or a survivor counts only where the
test passes without the mutant, and a survivor with a proof under equiv/ is
checked formally against the design."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

DIR = "dv/mutants"
PROOF_TIMEOUT = 900  # the cluster finder's table proof runs for about three minutes alone

def read(name, columns=2):
    """rows of a tab-separated list without comments, by their first column"""
    rows = {}
    for line in open(f"{DIR}/{name}", encoding="utf-8") if os.path.isfile(f"{DIR}/{name}") else []:
        fields = line.split("#")[0].rstrip().split("\t") if columns == 2 else line.rstrip("\n").split("\t")
        if fields[0] and not line.startswith("#") and fields[0] != "id":
            rows.setdefault(fields[0], []).append((fields + [""])[1] if columns == 2 else fields)
    return rows

def row_tests(row, added):
    """catching test of a row as its test-list name, and the tests added for it"""
    kind, _, rest = row[8].partition(":")
    build, _, name = rest.partition(":")
    test = {"unit": "latency_buffer_large_s1" if rest == "latency_buffer" else f"{rest}_s1",
            "top": f"top_random_{build}_s1" if name == "random" else f"top_{name}_{build}",
            "test": rest}.get(kind)
    return ([test] if test else []) + added.get(row[0], [])

def cause(folder, test, timeout):
    """runs a test in folder/src and tells how it ended"""
    if not re.search(rf"^{test}\s", open(f"{folder}/src/dv/tests/tests.list").read(), re.M):
        return "missing"
    with open(f"{folder}/{test}.log", "w") as log:
        subprocess.run(["make", "-C", f"{folder}/src", "--no-print-directory", "test", f"ONLY=^{test}$",
                        "SIMULATORS=record", "JOBS=1", f"TIMEOUT={timeout}", f"BUILD_DIR={folder}/{test}"],
                       stdout=log, stderr=subprocess.STDOUT)
    try:
        return open(f"{folder}/{test}/test/results.tsv").read().splitlines()[1].split("\t")[3]
    except (OSError, IndexError):
        return "error"

def mutant(row, tests, args, proofs):
    """result and note of one row"""
    folder = f"{args.out}/{row[0]}"
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(f"{args.out}/pristine", f"{folder}/src", symlinks=True)
    path = f"{folder}/src/{row[1]}"
    if not os.path.isfile(path):
        return "GONE", f"{row[1]} is gone"
    text = open(path, encoding="utf-8").read()
    if text.count(row[6]) != 1:
        return "GONE", f"old text found {text.count(row[6])} times"
    open(path, "w", encoding="utf-8").write(text.replace(row[6], row[7]))
    if not tests:
        return "ERROR", f"no test-list entry for {row[8]}"
    ended = {}
    for test in tests:
        ended[test] = cause(folder, test, args.timeout)
        if ended[test] == "build":
            return "NOBUILD", f"see {folder}/{test}.log"
    killed = [test for test in tests if ended[test] == "fail"]
    other = [f"{test}:{ended[test]}" for test in tests if ended[test] not in ("fail", "pass")]
    if not killed and not other and row[0] in proofs:
        proof = proofs[row[0]][0]
        shutil.copytree(f"{args.out}/pristine", f"{folder}/gold", symlinks=True)
        shutil.copy(f"{DIR}/{proof}", f"{folder}/proof.ys")
        if os.path.isfile(f"{DIR}/{proof[:-3]}.blacklist"):
            shutil.copy(f"{DIR}/{proof[:-3]}.blacklist", folder)
        with open(f"{folder}/proof.log", "w") as log:
            try:
                status = subprocess.run(["yosys", "-q", "-s", "../proof.ys"], cwd=f"{folder}/src", stdout=log,
                                        stderr=subprocess.STDOUT, env=dict(os.environ, TMPDIR="/tmp"),
                                        timeout=PROOF_TIMEOUT).returncode
            except subprocess.TimeoutExpired:
                status = None
        return ("EQUIVALENT", proof) if status == 0 else ("SURVIVED", f"proof {proof} failed, see {folder}/proof.log")
    if killed:
        return "KILLED", " ".join(killed)
    if other:
        return ("TIMEOUT" if any(":timeout" in entry for entry in other) else "ERROR"), " ".join(other)
    return "SURVIVED", " ".join(tests)

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", metavar="ID", help="these rows only")
    parser.add_argument("-a", dest="all", action="store_true", help="all rows, the uncounted ones for information")
    parser.add_argument("-j", dest="jobs", type=int, default=os.cpu_count(), help="mutants run at once")
    parser.add_argument("-o", dest="out", default="build/mutants", help="build folder")
    parser.add_argument("-r", dest="revision", help="copy a committed revision instead of the working tree")
    parser.add_argument("-t", dest="timeout", type=int, default=300, help="seconds per test run")
    args = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
    root, args.out = os.getcwd(), os.path.abspath(args.out)

    table = read("mutants.tsv", 0)
    table_ids = [line.split("\t")[0] for line in open(f"{DIR}/mutants.tsv", encoding="utf-8")
                 if not line.startswith("#") and line.strip() and not line.startswith("id\t")]
    rows = {id: fields[0] for id, fields in table.items()}
    units = {line.split("#")[0].strip() for line in open(f"{DIR}/ci_units.txt")} - {""}
    added, waivers, proofs = read("tests.tsv"), read("waivers.tsv"), read("equivalent.tsv")
    for id in args.ids:
        if id not in rows:
            sys.exit(f"error: no row {id} in {DIR}/mutants.tsv")
    ids = args.ids or [id for id in table_ids if args.all or rows[id][3] in units]
    if not ids:
        sys.exit("error: no rows to run")
    if sum(map(len, waivers.values())) > 2 or not all(reason for reasons in waivers.values() for reason in reasons):
        sys.exit(f"error: at most two waivers in {DIR}/waivers.tsv, each with a reason")

    # Tracked and new files of the working tree, or one revision, with no
    # build outputs. Each mutant and the baseline get a copy of their own.
    shutil.rmtree(f"{args.out}/pristine", ignore_errors=True)
    shutil.rmtree(f"{args.out}/baseline", ignore_errors=True)
    os.makedirs(f"{args.out}/pristine")
    if args.revision:
        archive = subprocess.run(["git", "archive", args.revision], capture_output=True, check=True).stdout
        subprocess.run(["tar", "-x", "-C", f"{args.out}/pristine"], input=archive, check=True)
    else:
        files = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                               capture_output=True, text=True, check=True).stdout.split("\0")
        for name in (name for name in files if os.path.lexists(name)):
            os.makedirs(os.path.dirname(f"{args.out}/pristine/{name}"), exist_ok=True)
            shutil.copy2(name, f"{args.out}/pristine/{name}", follow_symlinks=False)
    shutil.copytree(f"{args.out}/pristine", f"{args.out}/baseline/src", symlinks=True)

    # The baseline runs every catching test once without a mutant.
    tests = {id: row_tests(rows[id], added) for id in ids}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        base = {test: pool.submit(cause, f"{args.out}/baseline", test, args.timeout)
                for test in sorted({test for row in tests.values() for test in row})}
        runs = {id: pool.submit(mutant, rows[id], tests[id], args, proofs) for id in ids}
        base = {test: future.result() for test, future in base.items()}
        results = {id: future.result() for id, future in runs.items()}

    totals, lines, failures = {}, {}, 0
    print(f"{'id':<4} {'unit':<15} {'result':<10} {'test':<28} note")
    for id in ids:
        result, note = results[id]
        failing = [test for test in tests[id] if base[test] != "pass"]
        if result in ("KILLED", "SURVIVED", "EQUIVALENT") and failing:
            result, note = "ERROR", f"{failing[-1]} fails without the mutant"
        if result == "SURVIVED" and id in waivers:
            result = "WAIVED"
        totals[result] = totals.get(result, 0) + 1
        counted = rows[id][3] in units
        failures += counted and result in ("SURVIVED", "TIMEOUT", "ERROR")
        print(f"{id:<4} {rows[id][3]:<15} {result:<10} {rows[id][8]:<28} {note}" + ("" if counted else " (not counted)"))
        lines[id] = f"{id}\t{result}\t" + (note if counted else f"not counted, {note}".rstrip(", "))

    # Rows not run keep their last result. Notes name no build folder.
    last = read("results.tsv", 0)
    text = "# Generated by dv/mutants/run.py from mutants.tsv, do not edit\nid\tresult\tnote\n" + "".join(
        (lines.get(id) or "\t".join(last[id][0])) + "\n" for id in table_ids if id in lines or id in last)
    open(f"{args.out}/results.tsv", "w").write(text)
    open(f"{DIR}/results.tsv", "w").write(text.replace(args.out + "/", "").replace(root + "/", ""))
    print("\n" + "  ".join(f"{result} {totals[result]}" for result in
                           ("KILLED", "EQUIVALENT", "SURVIVED", "WAIVED", "NOBUILD", "GONE", "TIMEOUT", "ERROR")
                           if result in totals))
    for id in ids:
        if results[id][0] in ("NOBUILD", "GONE"):
            print(f"{id} leaves the table: its mutant does not build or its line is gone")
    if failures:
        sys.exit(f"{failures} counted rows survived or could not be judged")

if __name__ == "__main__":
    main()
