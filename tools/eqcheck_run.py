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

REFUSED_FINDINGS = {"stop", "z", "latch", "async"}  # need settings that the job does not give
SUPPLY_PORTS = {"VDD", "VSS", "VPWR", "VGND"}  # top ports that a layout may add

# Every buffer or inverter that drives an output port becomes its complement.
# One such port alone can take long to show a difference, where its register
# has no reset and the checker may pick the power-up value that hides it.
DRIVER = re.compile(r"\b(BUF|INV)x\w+?(_ASAP7_75t_[RLS])(\s+\S+\s*\(\s*\.A\([^)]*\),\s*\.Y\(\s*(\w+))")
COMPLEMENT = {"BUF": "INVx2", "INV": "BUFx2"}

class RunError(Exception):
    pass

def logged_run(command, log, **options):
    log.write("$ " + " ".join(command) + "\n")
    log.flush()
    return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                          env=dict(os.environ, TMPDIR="/tmp"), **options).returncode

def write_reference(args, run, in_dir, log):
    command = [args.gatesyn, "ref", "--top", run["top"]] + [word for lib in args.lib for word in ("--lib", lib)]
    if run["build"] != "-":
        command += ["-G", "BUILD=dmp_pkg::" + run["build"]]
    command += ["-o", f"{in_dir}/ref.v", "--findings", f"{in_dir}/findings.txt", "-f", run["list"]]
    status = logged_run(command, log)
    if status != 0:
        raise RunError(f"reference not written (exit {status})")
    kinds = {line.split()[0] for line in Path(in_dir, "findings.txt").read_text().splitlines() if line.strip()}
    if kinds & REFUSED_FINDINGS:
        raise RunError("reference findings not handled: " + ", ".join(sorted(kinds & REFUSED_FINDINGS)))

# The checker refuses top ports that the reference lacks, so supply ports that
# the layout adds are taken out of a copy, and one still connected stops the
# run. Tap and fill cells stay, and the checker drops those without pins.
def copy_netlist(source, target, top):
    text = Path(source).read_text()
    header = re.search(r"\bmodule\s+" + re.escape(top) + r"\s*\((.*?)\);", text, re.S)
    if not header:
        raise RunError(f"no module {top} in {source}")
    ports = [port.strip() for port in header.group(1).split(",")]
    supply = [port for port in ports if port in SUPPLY_PORTS]
    if supply:
        text = text[:header.start(1)] + ", ".join(p for p in ports if p not in SUPPLY_PORTS) + text[header.end(1):]
    for port in supply:
        text = re.sub(r"^\s*(input|output|inout|wire|supply0|supply1)\s+" + port + r"\s*;\s*\n", "", text,
                      flags=re.M)
        if re.search(r"\b" + port + r"\b", text):
            raise RunError(f"supply port {port} is connected in the netlist")
    Path(target).write_text(text)
    return supply

def plant_fault(source, target):
    text = Path(source).read_text()
    outputs = set(re.findall(r"^\s*output\s+(?:\[[^]]*\]\s*)?(\w+)\s*;", text, re.M))
    planted = sum(match.group(4) in outputs for match in DRIVER.finditer(text))
    if not planted:
        raise RunError("no buffer or inverter drives an output port")
    Path(target).write_text(DRIVER.sub(lambda m: COMPLEMENT[m.group(1)] + m.group(2) + m.group(3)
                                       if m.group(4) in outputs else m.group(0), text))
    return f"{planted} output drivers complemented"

def write_job(args, run, work_dir, name, netlist):
    quoted = lambda items: "[" + ", ".join(f"'{item}'" for item in items) + "]"
    lines = ["input_paths:", "  - ['in/ref.v', 'in/ref.v.boxes']", f"  - ['{netlist}', 'in/ref.v.boxes']",
             f"verilog_design1_top: '{run['top']}'", f"verilog_design2_top: '{run['top']}'",
             "liberty_files: " + quoted(args.lib), "mode: replace", "golden_x: " + args.golden_x,
             "coarse_cells: true", "clock: " + quoted([args.clock]), f"report_json: '{name}.json'",
             f"log_file: '{name}.log'", f"budget_wall_s: {args.budget}", f"threads: {args.threads}"]
    Path(work_dir, name + ".yaml").write_text("\n".join(lines + ["hints: ['in/stages']"] * bool(run["stages"])) + "\n")

def check(args, work_dir, name, log):
    try:
        status = logged_run([args.eqcheck, "--config", name + ".yaml"], log, cwd=work_dir,
                            timeout=args.budget + 300)
    except subprocess.TimeoutExpired:
        raise RunError(f"{name}: killed past the budget")
    try:
        report = json.loads(Path(work_dir, name + ".json").read_text())
    except (OSError, ValueError):
        return status, "no report"
    if report.get("exit_code") != status:
        return status, f"report exit {report.get('exit_code')} differs from {status}"
    return status, f"{report.get('verdict')}: {report.get('why') or report.get('claim') or ''}".strip()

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
    result = dict(run=run["name"], top=run["top"], result="FAIL", exit="-", fault="-", seconds=0, detail="")
    with open(os.path.join(work_dir, "run.log"), "w") as log:
        try:
            netlists = sorted(glob.glob(run["netlist"]))
            if not run["top"]:
                raise RunError("run not in the layout table")
            if len(netlists) != 1:
                raise RunError(f"{len(netlists)} netlists match {run['netlist']}")
            if run["stages"] and not os.path.isdir(run["stages"]):
                raise RunError(f"no stages folder {run['stages']}")
            write_reference(args, run, in_dir, log)
            copy_netlist(netlists[0], os.path.join(in_dir, "net.v"), run["top"])
            if run["stages"]:
                shutil.copytree(run["stages"], os.path.join(in_dir, "stages"), symlinks=False)
            write_job(args, run, work_dir, "job", "in/net.v")
            began = time.monotonic()
            result["exit"], result["detail"] = check(args, work_dir, "job", log)
            result["seconds"] = round(time.monotonic() - began)
            passed = result["exit"] == 0 and result["detail"].startswith("EQUIVALENT")

            # A planted fault has to be found, or the pass above is not taken.
            if args.fault and passed:
                planted = plant_fault(os.path.join(in_dir, "net.v"), os.path.join(in_dir, "fault.v"))
                write_job(args, run, work_dir, "fault", "in/fault.v")
                status, detail = check(args, work_dir, "fault", log)
                result["fault"] = f"exit {status}"
                if status != 1 or not detail.startswith("NOT-EQUIVALENT"):
                    passed, result["detail"] = False, f"planted fault ({planted}) not found: {detail}"
            result["result"] = "PASS" if passed else "FAIL"
        except RunError as error:
            result["detail"] = str(error)
            log.write(f"error: {error}\n")

    return result

def main():
    parser = argparse.ArgumentParser(description="Prove netlists equal to their RTL.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--summary")
    parser.add_argument("--run", action="append", default=[], help="name:top:build_enum:file_list:netlist:stages")
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--golden-x", choices=("free", "dont_care"), default="free")
    parser.add_argument("--fault", action="store_true", help="a copy with complemented output drivers must differ")
    for name, default in (("clock", "i_clk"), ("budget", 1800), ("threads", 2), ("gatesyn", "gatesyn"),
                          ("eqcheck", "eqcheck")):
        parser.add_argument("--" + name, type=type(default), default=default)
    args = parser.parse_args()
    if not args.run:
        print("eqcheck: no runs")
        return 1
    os.makedirs(args.out, exist_ok=True)

    results = []
    for spec in args.run:
        print(f"eqcheck {spec.split(':')[0]}", flush=True)
        results.append(prove(args, spec))
        print("  {result} exit {exit} in {seconds} s: ".format(**results[-1]) + results[-1]["detail"][:200], flush=True)
    passed = sum(row["result"] == "PASS" for row in results)
    lines = [f"{'run':<16} {'top':<22} {'result':<6} {'exit':>4} {'fault':>6} {'seconds':>7}"]
    lines += ["{run:<16} {top:<22} {result:<6} {exit!s:>4} {fault:>6} {seconds:>7}".format(**row) for row in results]
    lines.append(f"{passed} passed, {len(results) - passed} failed")
    print("\n".join(lines))
    if args.summary:
        Path(args.summary).write_text("\n".join(lines + [f"{row['run']}: {row['detail']}" for row in results]) + "\n")
    return 0 if passed == len(results) else 1

if __name__ == "__main__":
    sys.exit(main())
