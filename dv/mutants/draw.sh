#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines and their faults
# =============================================================================
# Usage: dv/mutants/draw.sh [-s SEED] [-o TABLE] [-a COUNT] [-b BLOCK]
#
#   -s SEED    key of the draw (first draw: dampier-eoc-mutants-1)
#   -o TABLE   table to write (default: dv/mutants/mutants.tsv)
#   -a COUNT   add COUNT rows to an existing table, with a seed of its own
#   -b BLOCK   units to draw from: eoc (default), cluster_finder, concentrator or
#              track_trigger
#
# The draw depends only on the seed and the RTL. A table is never overwritten:
# a later draw adds rows after the live ones, skips lines that a row already
# holds, and tops up the units and classes that fell short of their share, of
# its own block's units alone.
set -euo pipefail
cd "$(dirname "$0")/../.."

seed=dampier-eoc-mutants-1
table=dv/mutants/mutants.tsv
append=0
seed_given=0
block=eoc
while getopts "s:o:a:b:" option; do
  case $option in
    s) seed=$OPTARG; seed_given=1 ;;
    o) table=$OPTARG ;;
    a) append=$OPTARG ;;
    b) block=$OPTARG ;;
    *) sed -n '5p' "$0" >&2; exit 2 ;;
  esac
done
fail() { echo "error: $*" >&2; exit 1; }

case $block in
  eoc) units=(edge_extractor deskew word_assembler asm_lost latency_buffer lb_request slot_store event_builder
              regfile timebase fifo ram_sp) ;;
  cluster_finder) units=(cf_input cf_table cf_walk cf_encode cf_output cf_regfile) ;;
  concentrator) units=(mc_rx mc_chip_buffer mc_trigger mc_merge mc_framer mc_link mc_regfile) ;;
  track_trigger) units=(tt_rx tt_map tt_coinc tt_issue tt_regfile) ;;
  *) echo "error: no block $block" >&2; exit 2 ;;
esac
if ((append == 0)); then
  [[ ! -e $table ]] || fail "$table exists, later draws only add rows to it (-a)"
  [[ $block == eoc ]] || fail "the rows of the $block block are added to the table (-a COUNT)"
else
  [[ -f $table ]] || fail "no table $table to add rows to"
  # a repeated seed would draw the same lines again
  if ((!seed_given)) || grep -qF "seed $seed:" "$table"; then
    fail "a later draw needs a seed that no earlier draw of $table used"
  fi
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
# key stream for shuf, one per purpose, so that each draw stands on its own
random_source() { openssl enc -aes-256-ctr -md sha256 -nosalt -pass "pass:$seed:$1" < /dev/zero 2> /dev/null; }

# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
# list: candidate lines in, "unit file line class operators text" out
# quota TOTAL CONTROL: counts per unit in, "unit class count" out
# refill COUNT TABLE SHARE: new rows per unit and class after the live rows
# apply OPERATOR: line in, mutated line out
cat > "$work/operators.py" << 'EOF'
import re, sys

OPERATORS = ["eq", "ne", "lt", "le", "gt", "ge", "and", "or", "not", "add", "sub",
             "one", "zero", "const", "if", "bor", "xor"]
NEW = {"eq": "!=", "ne": "==", "lt": "<=", "le": "<", "gt": ">=", "ge": ">", "and": "||", "or": "&&",
       "not": "", "add": "-", "sub": "+", "one": "1'b0", "zero": "1'b1", "bor": "&", "xor": "~^"}
CONTROL_NAMES = re.compile(r"valid|ready|pop|push|ptr|count|state|pending|full|empty|"
                           r"first|evict|drop|mode|free|live|wm", re.I)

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
    for i, depth in scan(code):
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

def list_candidates():
    for row in sys.stdin:
        path, number, case_item, text = row.rstrip("\n").split("\t", 3)
        code = split(text)[0]
        ops = [op for op in OPERATORS if find(code, op)]
        if ops:
            assign = assignment_at(code)
            control = (case_item == "1" or re.search(r"(^|\W)(if|else)(\W|$)", code)
                       or assign >= 0 and CONTROL_NAMES.search(code[:assign]))
            unit = re.sub(r"^dmp_|\.sv$", "", path.split("/")[-1])
            print("\t".join([unit, path, number, "control" if control else "datapath", ",".join(ops), text]))

def balance(count, total, ideal, low, high):
    """steps the counts furthest from their ideal, within low and high, to the total"""
    while sum(count.values()) < total:
        count[max((u for u in count if count[u] < high[u]), key=lambda u: ideal[u] - count[u])] += 1
    while sum(count.values()) > total:
        count[min((u for u in count if count[u] > low[u]), key=lambda u: ideal[u] - count[u])] -= 1

def read_counts():
    rows = [line.split() for line in sys.stdin]
    return [r[0] for r in rows], {(r[0], "control"): int(r[1]) for r in rows} | {(r[0], "datapath"): int(r[2]) for r in rows}

def quota(total, per_class):
    units, free = read_counts()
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
    for u in units:
        print(u, "control", part[u])
        print(u, "datapath", share[u] - part[u])

def refill(count, table, quota_file):
    units, free = read_counts()
    live, new = {}, {}
    for line in open(table, encoding="utf-8"):
        fields = line.rstrip("\n").split("\t")
        if re.match(r"M\d+$", fields[0]) and fields[3] in units:
            live[(fields[3], fields[4])] = live.get((fields[3], fields[4]), 0) + 1
    target = {(unit, cls): int(n) for unit, cls, n in (line.split() for line in open(quota_file))}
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
    for unit in units:
        for cls in ("control", "datapath"):
            if new.get((unit, cls)):
                print(unit, cls, new[(unit, cls)])

if sys.argv[1] == "list":
    list_candidates()
elif sys.argv[1] == "refill":
    refill(int(sys.argv[2]), sys.argv[3], sys.argv[4])
elif sys.argv[1] == "quota":
    quota(int(sys.argv[2]), int(sys.argv[3]))
else:
    sys.stdout.write(apply(sys.stdin.read().rstrip("\n"), sys.argv[2]) + "\n")
EOF
operators() { python3 "$work/operators.py" "$@"; }

# -----------------------------------------------------------------------------
# Candidate lines and shares
# -----------------------------------------------------------------------------
# Logic lines only: no comments, port lists, declarations, parameter
# overrides, generate conditions, elaboration messages, assertion blocks or
# the XOR sinks that keep lint quiet about unused bits.
for unit in "${units[@]}"; do
  awk -v OFS='\t' '
    FNR == 1 { header = 0; skip = 0; in_case = 0; sink = 0 }
    { code = $0; sub(/\/\/.*/, "", code); gsub(/^[ \t]+|[ \t]+$/, "", code)
      text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    /^`ifndef SYNTHESIS/          { skip = 1; next }
    skip && /^`endif/             { skip = 0; next }
    skip || code == ""            { next }
    code ~ /^module[ \t]/         { header = 1 }
    header                        { if (code ~ /^\)[ \t]*;/) header = 0; next }
    code ~ /(^|[^a-z_])case[xz]?[ \t]*\(/ { in_case++ }
    code ~ /^endcase/             { in_case--; next }
    code ~ /^(import|parameter|localparam|input|output|inout|logic|wire|reg|bit|int|integer|typedef|function|endfunction|task|endtask|genvar|`)([ \t;]|$)/ { next }
    code ~ /^\.[A-Z][A-Z0-9_]*[ \t]*\(/ || code ~ /begin[ \t]*:[ \t]*g_/ || code ~ /"|\$(error|fatal|warning|info|display)/ { next }
    code ~ /^assign unused_/      { sink = (code !~ /;/); next }
    sink                          { if (code ~ /;/) sink = 0; next }
    { print FILENAME, FNR, (in_case > 0 && code ~ /^(default|[A-Za-z0-9_'"'"'., ]+)[ \t]*:[^:]/) ? 1 : 0, text }
  ' "rtl/dmp_$unit.sv"
done | operators list > "$work/candidates.tsv"

for unit in "${units[@]}"; do
  awk -F'\t' -v u="$unit" '$1 == u { n[$4]++ } END { printf "%s %d %d\n", u, n["control"], n["datapath"] }' \
    "$work/candidates.tsv"
done > "$work/counts"
live=$(awk -F'\t' -v units=" ${units[*]} " '/^M[0-9]+\t/ && index(units, " " $4 " ") { n++ } END { print n + 0 }' \
  "$table" 2> /dev/null || echo 0)
if [[ $block != eoc ]] && ((live == 0)); then
  operators quota "$append" "$((append / 2))" < "$work/counts" > "$work/quota"
elif ((append > 0)); then
  operators quota "$((live + append))" "$(((live + append) / 2))" < "$work/counts" > "$work/share"
  operators refill "$append" "$table" "$work/share" < "$work/counts" > "$work/quota"
else
  operators quota 30 15 < "$work/counts" > "$work/quota"
fi
echo "candidate lines (unit control datapath):"
sed 's/^/  /' "$work/counts"

# -----------------------------------------------------------------------------
# Catching test
# -----------------------------------------------------------------------------
# Concentrator units are caught by the random runs of their unit testbench,
# and the register file by the top-level register test. Cluster finder units
# without a testbench of their own are caught by the top-level test aimed at
# their function, else by the random stream. The EOC's flop array is used by
# the small build only, and reset values and reloaded offsets are seen only by
# the test that resets under traffic. Track trigger units are caught by the
# random runs of their unit testbenches, the record FIFO by the run that
# fills it.
catching_test() {
  case $1:$2 in
    tt_rx:* | tt_map:*)                                 echo test:tt_plane_random_s1 ;;
    tt_coinc:*)                                         echo test:tt_coinc_random_s1 ;;
    tt_issue:*push* | tt_issue:*drop* | tt_issue:*lost* | tt_issue:*full* | tt_issue:*pop* | \
      tt_issue:*word_r* | tt_issue:*level*)             echo test:tt_issue_full ;;
    tt_issue:*)                                         echo test:tt_issue_random_s1 ;;
    tt_regfile:*)                                       echo test:tt_regfile_random_s1 ;;
    mc_rx:* | mc_chip_buffer:*)                         echo test:mc_rx_random_s1 ;;
    mc_trigger:* | mc_merge:*)                          echo test:mc_merge_random_s1 ;;
    mc_framer:* | mc_link:*)                            echo test:mc_link_random_s1 ;;
    mc_*)                                               echo test:mc_registers ;;
    *:"need_r  <= MAX_WIDTH'(1);")                      echo top:large:reset ;;
    cf_table:* | cf_walk:*)                             echo unit:cf_table ;;
    cf_encode:*)                                        echo unit:cf_encode ;;
    cf_input:*cfg* | cf_output:*cfg* | cf_regfile:*cfg* | cf_input:*ctrl* | cf_output:*ctrl* | \
      cf_regfile:*ctrl* | cf_input:*CTRL* | cf_output:*CTRL* | cf_regfile:*CTRL*) echo test:cf_ctrl ;;
    cf_regfile:*err* | cf_regfile:*refuse* | cf_regfile:*addr* | cf_regfile:*ready*) echo test:cf_registers ;;
    cf_output:*hdr* | cf_output:*tag* | cf_output:*due*) echo test:cf_headers ;;
    cf_input:* | cf_output:* | cf_regfile:*)            echo test:cf_random_s1 ;;
    word_assembler:* | asm_lost:*)                      echo unit:word_assembler ;;
    latency_buffer:* | lb_request:* | slot_store:* | fifo:*) echo unit:latency_buffer ;;
    ram_sp:*)                                           echo top:small:random ;;
    timebase:*offsets* | timebase:*apply* | deskew:guard_count*) echo top:large:reset ;;
    deskew:*guard* | edge_extractor:*limit*)            echo top:large:random ;;
    *bc_rst*)                                           echo top:large:bc_reset ;;
    *mode*)                                             echo top:large:mode ;;
    *evict* | *drop* | *overflow*)                      echo top:large:stall ;;
    *offset* | *skew* | deskew:*)                       echo top:large:straddle ;;
    edge_extractor:*)                                   echo top:large:fine_time ;;
    *)                                                  echo top:large:random ;;
  esac
}

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
# Lines come in shuffled order per unit and class. A line held by a row, live
# or left, a line whose text is not unique in its file, or whose fault leaves
# it unchanged, is skipped and the next one is taken in its place.
if ((append > 0)); then
  sed -nE 's/^(# )?M[0-9]+\t([^\t]*)\t[^\t]*\t[^\t]*\t[^\t]*\t[^\t]*\t([^\t]*)\t.*/\2\t\3/p' "$table" > "$work/used"
  id=$(sed -nE 's/^(# )?M([0-9]+)\t.*/\2/p' "$table" | sort -n | tail -1)
  id=$((10#$id))
  : > "$work/table"
else
  : > "$work/used"
  id=0
  printf '%s\nid\tfile\tline\tunit\tclass\toperator\told\tnew\ttest\n' \
    "# Deliberate test bugs, each applied only to a copy of the RTL and never to the design" > "$work/table"
fi
first_id=$((id + 1))
redraws=0
while read -r unit class count; do
  taken=0
  while IFS=$'\t' read -r _ file number _ ops old && ((taken < count)); do
    occurrences=$(grep -oF -- "$old" "$file" | wc -l)
    op=$(tr ',' '\n' <<< "$ops" | shuf -n 1 --random-source=<(random_source "operator:$file:$number"))
    if grep -qxF -- "$file"$'\t'"$old" "$work/used"; then
      echo "redraw: $file:$number is held by a row"
    elif ((occurrences != 1)); then
      echo "redraw: $file:$number occurs $occurrences times in its file"
    elif [[ $(operators apply "$op" <<< "$old") == "$old" ]]; then
      echo "redraw: $file:$number is unchanged by $op"
    else
      id=$((id + 1))
      taken=$((taken + 1))
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$number" "$unit" "$class" "$op" "$old" \
        "$(operators apply "$op" <<< "$old")" "$(catching_test "$unit" "$old")" >> "$work/table"
      continue
    fi
    redraws=$((redraws + 1))
  done < <(awk -F'\t' -v u="$unit" -v c="$class" '$1 == u && $4 == c' "$work/candidates.tsv" |
             shuf --random-source=<(random_source "lines:$unit:$class"))
  ((taken >= count)) || fail "$unit has too few $class lines"
done < "$work/quota"

# A later draw goes after the live rows and ahead of the rows that left.
label=$(printf '# draw with seed %s: M%02d to M%02d' "$seed" "$first_id" "$id")
if ((append > 0)); then
  python3 - "$table" "$work/table" "$label" << 'EOF'
import sys
path, rows, label = sys.argv[1:]
lines = open(path, encoding="utf-8").read().splitlines()
last = max(i for i, line in enumerate(lines) if line[:1] == "M")
lines[last + 1:last + 1] = [label] + open(rows, encoding="utf-8").read().splitlines()
open(path, "w", encoding="utf-8").write("\n".join(lines) + "\n")
EOF
else
  sed -i "1a $label" "$work/table"
  cp "$work/table" "$table"
fi
echo "drew M$(printf %02d "$first_id") to M$(printf %02d "$id") with seed $seed, $redraws lines redrawn, into $table"
