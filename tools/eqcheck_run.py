#!/usr/bin/env python3
# =============================================================================
# eqcheck_run.py : prove netlists equal to their RTL with eqcheck
# =============================================================================

import argparse
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Findings of the reference that leave values of the RTL open
X_FINDINGS = {"x", "undriven", "full_case", "parallel_case"}

# Findings that make the reference unusable or need settings not given here
REFUSED_FINDINGS = {"stop", "z", "latch", "async"}

# Top-level supply ports that a layout may add
SUPPLY_PORTS = {"VDD", "VSS", "VPWR", "VGND"}


def parse_args():
    parser = argparse.ArgumentParser(description="Prove netlists equal to their RTL.")
    parser.add_argument("--out", required=True, help="work folder of all runs")
    parser.add_argument("--run", action="append", default=[],
                        help="name:top:build_enum:file_list:netlist:stages (build_enum - for defaults)")
    parser.add_argument("--lib", action="append", default=[], help="Liberty file")
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--golden-x", choices=("free", "dont_care"), default="free",
                        help="free: the netlist must agree whatever an x of the RTL holds")
    parser.add_argument("--budget", type=int, default=1800, help="seconds per run")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    parser.add_argument("--summary", help="table of results")
    parser.add_argument("--fault", action="store_true",
                        help="also check a copy with every output driver complemented, which must differ")
    return parser.parse_args()


# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------
def write_reference(args, run, in_dir, log):
    command = [args.gatesyn, "ref", "--top", run["top"]]
    for library in args.lib:
        command += ["--lib", library]
    if run["build"] != "-":
        command += ["-G", "BUILD=dmp_pkg::" + run["build"]]
    command += ["-o", os.path.join(in_dir, "ref.v"),
                "--findings", os.path.join(in_dir, "findings.txt"), "-f", run["list"]]
    status = logged_run(command, log)
    if status != 0:
        raise RunError(f"reference not written (exit {status})")

    kinds = set()
    with open(os.path.join(in_dir, "findings.txt")) as findings:
        for line in findings:
            if line.strip():
                kinds.add(line.split()[0])
    refused = sorted(kinds & REFUSED_FINDINGS)
    if refused:
        raise RunError("reference findings not handled: " + ", ".join(refused))
    return sorted(kinds & X_FINDINGS)


def logged_run(command, log, **options):
    log.write("$ " + " ".join(command) + "\n")
    log.flush()
    return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                          env=dict(os.environ, TMPDIR="/tmp"), **options).returncode


# -----------------------------------------------------------------------------
# Netlist copy
# -----------------------------------------------------------------------------
# The checker refuses top ports that the reference lacks, so supply ports that
# the layout adds are taken out of a copy. A supply port that is still
# connected stops the run. Tap and fill cells stay, and the checker drops and
# counts those without pins.
def copy_netlist(source, target, top):
    text = Path(source).read_text()

    header = re.search(r"\bmodule\s+" + re.escape(top) + r"\s*\((.*?)\);", text, re.S)
    if not header:
        raise RunError(f"no module {top} in {source}")
    ports = [port.strip() for port in header.group(1).split(",")]
    supply = [port for port in ports if port in SUPPLY_PORTS]
    if supply:
        kept = ", ".join(port for port in ports if port not in SUPPLY_PORTS)
        text = text[:header.start(1)] + kept + text[header.end(1):]
        for port in supply:
            text = re.sub(r"^\s*(input|output|inout|wire|supply0|supply1)\s+" + port
                          + r"\s*;\s*\n", "", text, flags=re.M)
            if re.search(r"\b" + port + r"\b", text):
                raise RunError(f"supply port {port} is connected in the netlist")
    Path(target).write_text(text)
    return supply


# -----------------------------------------------------------------------------
# Planted fault
# -----------------------------------------------------------------------------
# Every buffer or inverter that drives an output port becomes its complement.
# One such port alone can take long to show a difference, where its register
# has no reset and the checker may pick the power-up value that hides it.
DRIVER = re.compile(r"\b(BUF|INV)x\w+?(_ASAP7_75t_[RLS])(\s+\S+\s*\(\s*\.A\([^)]*\),\s*\.Y\(\s*(\w+))")
COMPLEMENT = {"BUF": "INVx2", "INV": "BUFx2"}


def plant_fault(source, target):
    text = Path(source).read_text()
    outputs = set()
    for declaration in re.finditer(r"^\s*output\s+(?:\[[^]]*\]\s*)?(\w+)\s*;", text, re.M):
        outputs.add(declaration.group(1))

    planted = 0

    def complement(match):
        nonlocal planted
        if match.group(4) not in outputs:
            return match.group(0)
        planted += 1
        return COMPLEMENT[match.group(1)] + match.group(2) + match.group(3)

    text = DRIVER.sub(complement, text)
    if not planted:
        raise RunError("no buffer or inverter drives an output port")
    Path(target).write_text(text)
    return f"{planted} output drivers complemented"


# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
def quoted(items):
    return "[" + ", ".join("'" + item + "'" for item in items) + "]"


def write_job(args, run, work_dir, name="job", netlist="in/net.v"):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        f"  - ['{netlist}', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{run['top']}'",
        f"verilog_design2_top: '{run['top']}'",
        "liberty_files: " + quoted(args.lib),
        "mode: replace",
        "golden_x: " + args.golden_x,
        "coarse_cells: true",
        "clock: " + quoted([args.clock]),
        f"report_json: '{name}.json'",
        f"log_file: '{name}.log'",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
    ]
    if run["stages"]:
        lines.append("hints: ['in/stages']")
    Path(work_dir, name + ".yaml").write_text("\n".join(lines) + "\n")


class RunError(Exception):
    pass


# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
def prove(args, spec):
    fields = spec.split(":")
    if len(fields) != 6:
        raise SystemExit(f"malformed run {spec}")
    run = dict(zip(("name", "top", "build", "list", "netlist", "stages"), fields))

    # The checker refuses a path through a link and inputs in its own folder.
    work_dir = os.path.realpath(os.path.join(args.out, run["name"]))
    in_dir = os.path.join(work_dir, "in")
    shutil.rmtree(work_dir, ignore_errors=True)
    os.makedirs(in_dir)

    result = {"run": run["name"], "top": run["top"], "result": "FAIL", "exit": "-",
              "fault": "-", "seconds": 0, "detail": ""}
    with open(os.path.join(work_dir, "run.log"), "w") as log:
        try:
            if not run["top"]:
                raise RunError("run not in the layout table")
            netlists = sorted(glob.glob(run["netlist"]))
            if len(netlists) != 1:
                raise RunError(f"{len(netlists)} netlists match {run['netlist']}")
            if run["stages"] and not os.path.isdir(run["stages"]):
                raise RunError(f"no stages folder {run['stages']}")

            x_findings = write_reference(args, run, in_dir, log)
            supply = copy_netlist(netlists[0], os.path.join(in_dir, "net.v"), run["top"])
            if run["stages"]:
                shutil.copytree(run["stages"], os.path.join(in_dir, "stages"), symlinks=False)
            write_job(args, run, work_dir)
            log.write(f"netlist {netlists[0]}\n")
            log.write(f"supply ports taken out {supply}\n")
            log.write(f"findings that leave values open {x_findings}\n")
            began = time.monotonic()
            status, result["detail"] = check(args, work_dir, "job", log)
            result["exit"] = status
            result["seconds"] = round(time.monotonic() - began)
            passed = status == 0 and result["detail"].startswith("EQUIVALENT")

            # A planted fault has to be found, or the pass above is not taken.
            if args.fault and passed:
                planted = plant_fault(os.path.join(in_dir, "net.v"), os.path.join(in_dir, "fault.v"))
                log.write(f"planted fault: {planted}\n")
                write_job(args, run, work_dir, "fault", "in/fault.v")
                fault_status, fault_detail = check(args, work_dir, "fault", log)
                result["fault"] = f"exit {fault_status}"
                if fault_status != 1 or not fault_detail.startswith("NOT-EQUIVALENT"):
                    passed = False
                    result["detail"] = f"planted fault ({planted}) not found: {fault_detail}"
            if passed:
                result["result"] = "PASS"
        except RunError as error:
            result["detail"] = str(error)
            log.write(f"error: {error}\n")

        # A difference after an edit of the RTL most likely means a stale layout.
        if result["result"] != "PASS" and run["stages"] and os.path.isdir(run["stages"]):
            newer = newer_sources(run["list"], os.path.getmtime(run["stages"]))
            if newer:
                result["detail"] += " (RTL edited after the synthesis: " + ", ".join(newer) + ")"
                log.write(result["detail"] + "\n")
    return result


def newer_sources(file_list, since):
    newer = []
    with open(file_list) as sources:
        for line in sources:
            source = line.split("//")[0].split("#")[0].strip()
            if source and os.path.isfile(source) and os.path.getmtime(source) > since:
                newer.append(os.path.basename(source))
    return newer


def check(args, work_dir, name, log):
    try:
        status = logged_run([args.eqcheck, "--config", name + ".yaml"], log, cwd=work_dir,
                            timeout=args.budget + 300)
    except subprocess.TimeoutExpired:
        raise RunError(f"{name}: killed past the budget")
    return status, verdict(work_dir, name, status)


def verdict(work_dir, name, status):
    try:
        with open(os.path.join(work_dir, name + ".json")) as report_file:
            report = json.load(report_file)
    except (OSError, ValueError):
        return "no report"
    if report.get("exit_code") != status:
        return f"report exit {report.get('exit_code')} differs from {status}"
    why = report.get("why") or report.get("claim") or ""
    return f"{report.get('verdict')}: {why}".strip()


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    args = parse_args()
    if not args.run:
        print("eqcheck: no runs")
        return 1
    os.makedirs(args.out, exist_ok=True)

    results = []
    for spec in args.run:
        print(f"eqcheck {spec.split(':')[0]}", flush=True)
        results.append(prove(args, spec))
        row = results[-1]
        print(f"  {row['result']} exit {row['exit']} in {row['seconds']} s: {row['detail'][:200]}",
              flush=True)

    header = f"{'run':<16} {'top':<22} {'result':<6} {'exit':>4} {'fault':>6} {'seconds':>7}"
    lines = [header]
    for row in results:
        lines.append(f"{row['run']:<16} {row['top']:<22} {row['result']:<6} "
                     f"{row['exit']!s:>4} {row['fault']:>6} {row['seconds']:>7}")
    passed = sum(row["result"] == "PASS" for row in results)
    lines.append(f"{passed} passed, {len(results) - passed} failed")
    print("\n".join(lines))
    if args.summary:
        with open(args.summary, "w") as summary:
            summary.write("\n".join(lines) + "\n")
            for row in results:
                summary.write(f"{row['run']}: {row['detail']}\n")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
