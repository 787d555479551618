#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and their faults
# =============================================================================
"""Draws mutant rows into the table. The draw depends only on the seed and the
RTL. A table is never overwritten: a later draw (-a) adds rows after the live
ones, skips lines that a row already holds, and tops up the units and classes
that fell short of their share, of its own block's units alone."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

UNITS = {"eoc": "edge_extractor deskew word_assembler asm_lost latency_buffer lb_request slot_store event_builder "
                "regfile timebase fifo ram_sp",
         "cluster_finder": "cf_input cf_table cf_walk cf_encode cf_output cf_regfile",
         "concentrator": "mc_rx mc_chip_buffer mc_trigger mc_merge mc_framer mc_link mc_regfile",
         "track_trigger": "tt_rx tt_map tt_coinc tt_issue tt_regfile"}
OPERATORS = ["eq", "ne", "lt", "le", "gt", "ge", "and", "or", "not", "add", "sub",
             "one", "zero", "const", "if", "bor", "xor"]
NEW = {"eq": "!=", "ne": "==", "lt": "<=", "le": "<", "gt": ">=", "ge": ">", "and": "||", "or": "&&",
       "not": "", "add": "-", "sub": "+", "one": "1'b0", "zero": "1'b1", "bor": "&", "xor": "~^"}
CONTROL_NAMES = re.compile(r"valid|ready|pop|push|ptr|count|state|pending|full|empty|"
                           r"first|evict|drop|mode|free|live|wm", re.I)
# Logic lines only: no port lists, declarations, parameter overrides, generate
# conditions, elaboration messages, assertion blocks or the XOR sinks that keep
# lint quiet about unused bits.
SKIPPED = re.compile(r"(import|parameter|localparam|input|output|inout|logic|wire|reg|bit|int|integer|typedef|"
                     r"function|endfunction|task|endtask|genvar|`)([ \t;]|$)|\.[A-Z][A-Z0-9_]*[ \t]*\(")
MESSAGE = re.compile(r"begin[ \t]*:[ \t]*g_|\"|\$(error|fatal|warning|info|display)")
# Catching test by unit and line text, first match. Concentrator units are
# caught by the random runs of their unit testbench, and the register file by
# the top-level register test. Cluster finder units without a testbench of
# their own are caught by the top-level test aimed at their function, else by
# the random stream. The EOC's flop array is used by the small build only, and
# reset values and reloaded offsets are seen only by the test that resets
# under traffic. Track trigger units are caught by the random runs of their
# unit testbenches, the record FIFO by the run that fills it.
CATCHING = [("tt_rx:*|tt_map:*", "test:tt_plane_random_s1"), ("tt_coinc:*", "test:tt_coinc_random_s1"),
            ("|".join(f"tt_issue:*{word}*" for word in ("push", "drop", "lost", "full", "pop", "word_r", "level")),
             "test:tt_issue_full"),
            ("tt_issue:*", "test:tt_issue_random_s1"), ("tt_regfile:*", "test:tt_regfile_random_s1"),
            ("mc_rx:*|mc_chip_buffer:*", "test:mc_rx_random_s1"), ("mc_trigger:*|mc_merge:*", "test:mc_merge_random_s1"),
            ("mc_framer:*|mc_link:*", "test:mc_link_random_s1"), ("mc_*", "test:mc_registers"),
            ("*:need_r  <= MAX_WIDTH'(1);", "top:large:reset"), ("cf_table:*|cf_walk:*", "unit:cf_table"),
            ("cf_encode:*", "unit:cf_encode"),
            ("|".join(f"{unit}:*{word}*" for unit in ("cf_input", "cf_output", "cf_regfile")
                      for word in ("cfg", "ctrl", "CTRL")), "test:cf_ctrl"),
            ("cf_regfile:*err*|cf_regfile:*refuse*|cf_regfile:*addr*|cf_regfile:*ready*", "test:cf_registers"),
            ("cf_output:*hdr*|cf_output:*tag*|cf_output:*due*", "test:cf_headers"),
            ("cf_input:*|cf_output:*|cf_regfile:*", "test:cf_random_s1"),
            ("word_assembler:*|asm_lost:*", "unit:word_assembler"),
            ("latency_buffer:*|lb_request:*|slot_store:*|fifo:*", "unit:latency_buffer"), ("ram_sp:*", "top:small:random"),
            ("timebase:*offsets*|timebase:*apply*|deskew:guard_count*", "top:large:reset"),
            ("deskew:*guard*|edge_extractor:*limit*", "top:large:random"), ("*bc_rst*", "top:large:bc_reset"),
            ("*mode*", "top:large:mode"), ("*evict*|*drop*|*overflow*", "top:large:stall"),
            ("*offset*|*skew*|deskew:*", "top:large:straddle"), ("edge_extractor:*", "top:large:fine_time"),
            ("*", "top:large:random")]

# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def split(line):
    at = line.find("//")
    return (line, "") if at < 0 else (line[:at], line[at:])

def scan(code):
    """(position, paren depth) of every character outside brackets"""
    paren = bracket = 0
    for i, c in enumerate(code):
        bracket += {"[": 1, "]": -1}.get(c, 0)
        paren += {"(": 1, ")": -1}.get(c, 0)
        if bracket <= 0 and c not in "[]":
            yield i, paren

def assignment_at(code):
    for i, depth in scan(code):
        prev, nxt = code[i - 1] if i else " ", code[i + 1] if i + 1 < len(code) else " "
        if depth == 0 and code[i] == "=" and prev not in "=!<>" and nxt != "=":
            return i - 1 if prev in "|&^+-*/" else i
        if depth == 0 and code[i] == "<" and nxt == "=" and prev != "<":
            return i
    return -1

def find(code, op):
    """start and end of the first match of an operator, or None"""
    assign = assignment_at(code)
    for i, _ in scan(code):
        c, prev = code[i], code[i - 1] if i else " "
        nxt, nxt2 = code[i + 1:i + 2] or " ", code[i + 2:i + 3] or " "
        at = code.startswith
        match = {"eq": at("==", i) and prev not in "=!<>" and nxt2 != "=" and 2,
                 "ne": at("!=", i) and nxt2 != "=" and 2,
                 "lt": c == "<" and prev != "<" and nxt not in "<=" and 1,
                 "le": at("<=", i) and prev != "<" and i != assign and 2,
                 "gt": c == ">" and prev not in "-=>" and nxt not in ">=" and 1,
                 "ge": at(">=", i) and prev != ">" and 2,
                 "and": at("&&", i) and 2, "or": at("||", i) and 2,
                 "not": c == "!" and nxt != "=" and 1,
                 "add": c == "+" and prev != "+" and nxt not in "+:=" and 1,
                 "sub": c == "-" and prev != "-" and nxt not in "-:=>" and 1,
                 "one": at("1'b1", i) and not re.match(r"[\w']", prev) and 4,
                 "zero": at("1'b0", i) and not re.match(r"[\w']", prev) and 4,
                 "bor": c == "|" and prev != "|" and nxt not in "|=-" and 1,
                 "xor": c == "^" and prev != "~" and nxt not in "~=" and 1}.get(op)
        if match:
            return i, i + match
        if op == "const" and c.isdigit() and not re.match(r"[\w'.$]", prev):
            number = re.match(r"\d+(?![\w'{.])", code[i:])
            if number:
                return i, i + number.end()
        if op == "if" and re.match(r"if\s*\(", code[i:]) and not re.match(r"\w", prev):
            level = 0
            for j in range(code.index("(", i), len(code)):
                level += {"(": 1, ")": -1}.get(code[j], 0)
                if level == 0:
                    return i, j + 1
            return None
    return None

def apply(line, op):
    code, comment = split(line)
    start, end = find(code, op)
    old = code[start:end]
    if op == "if":
        new = old[:old.index("(")] + "(!(" + old[old.index("(") + 1:-1] + "))"
    else:
        new = str(int(old) + 1) if op == "const" else NEW[op]
    return code[:start] + new + code[end:] + comment

# -----------------------------------------------------------------------------
# Candidate lines and shares
# -----------------------------------------------------------------------------
def candidates(unit):
    """unit, file, line, class, operators and text of each line that an operator applies to"""
    path = f"rtl/dmp_{unit}.sv"
    header = skip = sink = False
    in_case = 0
    lines = open(path, encoding="utf-8").read().split("\n")
    for number, line in enumerate(lines[:-1] if lines[-1] == "" else lines, 1):
        code, text = split(line)[0].strip(" \t"), line.strip(" \t")
        if line.startswith("`ifndef SYNTHESIS") or skip and line.startswith("`endif"):
            skip = line.startswith("`ifndef")
            continue
        if skip or not code:
            continue
        header = header or bool(re.match(r"module[ \t]", code))
        if header:
            header = not re.match(r"\)[ \t]*;", code)
            continue
        in_case += bool(re.search(r"(^|[^a-z_])case[xz]?[ \t]*\(", code))
        if code.startswith("endcase"):
            in_case -= 1
            continue
        if SKIPPED.match(code) or MESSAGE.search(code):
            continue
        if sink or code.startswith("assign unused_"):
            sink = ";" not in code
            continue
        ops = [op for op in OPERATORS if find(code, op)]
        if ops:
            assign = assignment_at(code)
            control = (in_case > 0 and re.match(r"(default|[A-Za-z0-9_'., ]+)[ \t]*:[^:]", code)
                       or re.search(r"(^|\W)(if|else)(\W|$)", code)
                       or assign >= 0 and CONTROL_NAMES.search(code[:assign]))
            yield [unit, path, str(number), "control" if control else "datapath", ",".join(ops), text]

def balance(count, total, ideal, low, high):
    """steps the counts furthest from their ideal, within low and high, to the total"""
    while sum(count.values()) < total:
        count[max((u for u in count if count[u] < high[u]), key=lambda u: ideal[u] - count[u])] += 1
    while sum(count.values()) > total:
        count[min((u for u in count if count[u] > low[u]), key=lambda u: ideal[u] - count[u])] -= 1

def quota(units, free, total, per_class):
    size = {u: free[(u, "control")] + free[(u, "datapath")] for u in units}
    # share of the total per unit, at least one each, then the control part of each share
    ideal = {u: total * size[u] / sum(size.values()) for u in units}
    share = {u: max(1, int(ideal[u])) for u in units}
    balance(share, total, ideal, {u: 1 for u in units}, {u: total for u in units})
    ideal_control = {u: share[u] * free[(u, "control")] / size[u] for u in units}
    low = {u: max(0, share[u] - free[(u, "datapath")]) for u in units}
    high = {u: min(share[u], free[(u, "control")]) for u in units}
    part = {u: min(high[u], max(low[u], int(ideal_control[u]))) for u in units}
    balance(part, per_class, ideal_control, low, high)
    return [(u, cls, n) for u in units for cls, n in (("control", part[u]), ("datapath", share[u] - part[u]))]

def refill(units, free, count, live, target):
    """new rows per unit and class after the live rows"""
    new = {}
    control = sum(n for (u, c), n in live.items() if c == "control")
    want = min(count, max(0, (sum(live.values()) + count) // 2 - control))
    for cls, n in (("control", want), ("datapath", count - want)):
        for _ in range(n):
            held = lambda u: live.get((u, cls), 0) + new.get((u, cls), 0)
            open_units = [u for u in units if free[(u, cls)] > held(u)]
            if not open_units:
                sys.exit("error: too few %s lines left" % cls)
            pick = max(open_units, key=lambda u: target.get((u, cls), 0) - held(u))
            new[(pick, cls)] = new.get((pick, cls), 0) + 1
    return [(u, cls, new[(u, cls)]) for u in units for cls in ("control", "datapath") if new.get((u, cls))]

def shuffle(seed, key, lines, count=None):
    """shuf with a key stream of its own for each purpose, so that each draw stands on its own"""
    source = subprocess.Popen(["openssl", "enc", "-aes-256-ctr", "-md", "sha256", "-nosalt", "-pass",
                               f"pass:{seed}:{key}"], stdin=open("/dev/zero", "rb"),
                              stdout=subprocess.PIPE, stderr=subprocess.DEVNULL)
    fd = source.stdout.fileno()
    out = subprocess.run(["shuf", f"--random-source=/dev/fd/{fd}"] + (["-n", str(count)] if count else []),
                         input="".join(line + "\n" for line in lines), capture_output=True, text=True,
                         pass_fds=(fd,), check=True).stdout
    source.kill()
    source.wait()
    return out.splitlines()

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-s", dest="seed", help="key of the draw (first draw: dampier-eoc-mutants-1)")
    parser.add_argument("-o", dest="table", default="dv/mutants/mutants.tsv")
    parser.add_argument("-a", dest="append", type=int, default=0, help="add COUNT rows to an existing table")
    parser.add_argument("-b", dest="block", default="eoc", choices=UNITS)
    args = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
    seed, table, units = args.seed or "dampier-eoc-mutants-1", args.table, UNITS[args.block].split()
    rows = open(table, encoding="utf-8").read().splitlines() if os.path.isfile(table) else []
    if not args.append and os.path.exists(table):
        sys.exit(f"error: {table} exists, later draws only add rows to it (-a)")
    if not args.append and args.block != "eoc":
        sys.exit(f"error: the rows of the {args.block} block are added to the table (-a COUNT)")
    if args.append and not os.path.isfile(table):
        sys.exit(f"error: no table {table} to add rows to")
    # a repeated seed would draw the same lines again
    if args.append and (not args.seed or any(f"seed {seed}:" in row for row in rows)):
        sys.exit(f"error: a later draw needs a seed that no earlier draw of {table} used")

    pool = [row for unit in units for row in candidates(unit)]
    free = {(unit, cls): sum(row[0] == unit and row[3] == cls for row in pool)
            for unit in units for cls in ("control", "datapath")}
    live = {}
    for fields in (row.split("\t") for row in rows if re.match(r"M\d+\t", row)):
        if fields[3] in units:
            live[(fields[3], fields[4])] = live.get((fields[3], fields[4]), 0) + 1
    count = sum(live.values())
    if args.block != "eoc" and not count:
        shares = quota(units, free, args.append, args.append // 2)
    elif args.append:
        target = {(u, c): n for u, c, n in quota(units, free, count + args.append, (count + args.append) // 2)}
        shares = refill(units, free, args.append, live, target)
    else:
        shares = quota(units, free, 30, 15)
    print("candidate lines (unit control datapath):")
    for unit in units:
        print(f"  {unit} {free[(unit, 'control')]} {free[(unit, 'datapath')]}")

    # Lines come in shuffled order per unit and class. A line held by a row,
    # live or left, a line whose text is not unique in its file, or whose
    # fault leaves it unchanged, is skipped and the next one is taken.
    held = {(m.group(2), m.group(3)) for m in (re.match(r"(# )?M\d+\t([^\t]*)\t(?:[^\t]*\t){4}([^\t]*)\t", row)
                                                for row in rows) if m}
    ids = [int(m.group(2)) for m in (re.match(r"(# )?M(\d+)\t", row) for row in rows) if m]
    first = last = max(ids) + 1 if args.append and ids else 1
    drawn, redraws = [], 0
    for unit, cls, n in shares:
        taken = 0
        lines = shuffle(seed, f"lines:{unit}:{cls}", ["\t".join(row) for row in pool if row[0] == unit and row[3] == cls])
        for _, path, number, _, ops, old in (line.split("\t", 5) for line in lines):
            if taken >= n:
                break
            occurrences = open(path, encoding="utf-8").read().count(old)
            op = shuffle(seed, f"operator:{path}:{number}", ops.split(","), 1)[0]
            if (path, old) in held:
                print(f"redraw: {path}:{number} is held by a row")
            elif occurrences != 1:
                print(f"redraw: {path}:{number} occurs {occurrences} times in its file")
            elif apply(old, op) == old:
                print(f"redraw: {path}:{number} is unchanged by {op}")
            else:
                test = next(test for patterns, test in CATCHING
                            if any(fnmatch.fnmatchcase(f"{unit}:{old}", p) for p in patterns.split("|")))
                drawn.append(f"M{last:02d}\t{path}\t{number}\t{unit}\t{cls}\t{op}\t{old}\t{apply(old, op)}\t{test}")
                last, taken = last + 1, taken + 1
                continue
            redraws += 1
        if taken < n:
            sys.exit(f"error: {unit} has too few {cls} lines")

    # A later draw goes after the live rows and ahead of the rows that left.
    label = f"# draw with seed {seed}: M{first:02d} to M{last - 1:02d}"
    if args.append:
        end = max(i for i, row in enumerate(rows) if row[:1] == "M") + 1
        rows[end:end] = [label] + drawn
    else:
        rows = ["# Deliberate test bugs, each applied only to a copy of the RTL and never to the design", label,
                "id\tfile\tline\tunit\tclass\toperator\told\tnew\ttest"] + drawn
    open(table, "w", encoding="utf-8").write("\n".join(rows) + "\n")
    print(f"drew M{first:02d} to M{last - 1:02d} with seed {seed}, {redraws} lines redrawn, into {table}")

if __name__ == "__main__":
    main()
