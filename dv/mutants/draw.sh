#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines and their faults
# =============================================================================
#
# Usage: dv/mutants/draw.sh [-s SEED] [-o TABLE] [-a COUNT] [-b BLOCK]
#
#   -s SEED    key of the draw (first draw: dampier-eoc-mutants-1)
#   -o TABLE   table to write (default: dv/mutants/mutants.tsv)
#   -a COUNT   add COUNT rows to an existing table, with a seed of its own
#   -b BLOCK   units to draw from: eoc (default), cluster_finder or concentrator
#
# The draw depends only on the seed and the RTL, so running it again on the
# same commit gives the same rows. An existing table is never overwritten,
# because rows leave it only when they no longer build or their line is gone.
# A later draw adds rows after the live ones, skips lines that a row already
# holds, and tops up the units and classes that fell short of their share.
# The draws of a companion block add its own rows in the same way, with
# shares taken over that block's units alone.
set -euo pipefail

cd "$(dirname "$0")/../.."

seed=dampier-eoc-mutants-1
table=dv/mutants/mutants.tsv
per_class=15
total=$((2 * per_class))
append=0
seed_given=0
block=eoc

while getopts "s:o:a:b:" option; do
  case $option in
    s) seed=$OPTARG; seed_given=1 ;;
    o) table=$OPTARG ;;
    a) append=$OPTARG ;;
    b) block=$OPTARG ;;
    *) echo "usage: $0 [-s SEED] [-o TABLE] [-a COUNT] [-b BLOCK]" >&2; exit 2 ;;
  esac
done

fail() {
  echo "error: $*" >&2
  exit 1
}

if ((append == 0)) && [[ -e $table ]]; then
  fail "$table exists, later draws only add rows to it (-a)"
fi
if ((append > 0)); then
  [[ -f $table ]] || fail "no table $table to add rows to"
  # a repeated seed would draw the same lines again
  if ((!seed_given)) || grep -qF "seed $seed:" "$table"; then
    fail "a later draw needs a seed that no earlier draw of $table used"
  fi
fi

case $block in
  eoc)
    units=(edge_extractor deskew word_assembler asm_lost latency_buffer lb_request
           slot_store event_builder regfile timebase fifo ram_sp) ;;
  cluster_finder)
    units=(cf_input cf_table cf_walk cf_encode cf_output cf_regfile) ;;
  concentrator)
    units=(mc_rx mc_chip_buffer mc_trigger mc_merge mc_framer mc_link mc_regfile) ;;
  *) echo "error: no block $block" >&2; exit 2 ;;
esac

if [[ $block != eoc ]] && ((append == 0)); then
  echo "error: the rows of the $block block are added to the table (-a COUNT)" >&2
  exit 1
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Key stream for shuf, one per purpose, so that each draw stands on its own
random_source() {
  openssl enc -aes-256-ctr -md sha256 -nosalt -pass "pass:$seed:$1" < /dev/zero 2> /dev/null
}

# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
# list: candidate lines in, "unit file line class operators text" out, kept
#       only where an operator applies
# quota: per unit counts in, "unit class count" out
# apply OPERATOR: line in, mutated line out
cat > "$work/operators.py" << 'EOF'
import re, sys

OPERATORS = ["eq", "ne", "lt", "le", "gt", "ge", "and", "or", "not", "add", "sub",
             "one", "zero", "const", "if", "bor", "xor"]
CONTROL_NAMES = re.compile(r"valid|ready|pop|push|ptr|count|state|pending|full|empty|"
                           r"first|evict|drop|mode|free|live|wm", re.I)

def split(line):
    """Code and trailing comment of a line."""
    at = line.find("//")
    return (line, "") if at < 0 else (line[:at], line[at:])

def scan(code):
    """Yield (position, paren depth) for every character outside brackets."""
    paren = bracket = 0
    for i, c in enumerate(code):
        if c == "[":
            bracket += 1
        elif c == "]":
            bracket -= 1
        elif c == "(":
            paren += 1
        elif c == ")":
            paren -= 1
        if bracket <= 0 and c not in "[]":
            yield i, paren

def assignment_at(code):
    """Position of the assignment operator at depth 0, or -1."""
    for i, depth in scan(code):
        if depth != 0:
            continue
        prev = code[i - 1] if i else " "
        nxt = code[i + 1] if i + 1 < len(code) else " "
        if code[i] == "=" and prev not in "=!<>" and nxt != "=":
            return i - 1 if prev in "|&^+-*/" else i
        if code[i] == "<" and nxt == "=" and prev != "<":
            return i
    return -1

def find(code, op):
    """Start and end of the first match of an operator, or None."""
    assign = assignment_at(code)
    for i, depth in scan(code):
        c = code[i]
        prev = code[i - 1] if i else " "
        nxt = code[i + 1:i + 2] or " "
        nxt2 = code[i + 2:i + 3] or " "
        if op == "eq" and code.startswith("==", i) and prev not in "=!<>" and nxt2 != "=":
            return i, i + 2
        if op == "ne" and code.startswith("!=", i) and nxt2 != "=":
            return i, i + 2
        if op == "lt" and c == "<" and prev != "<" and nxt not in "<=":
            return i, i + 1
        if op == "le" and code.startswith("<=", i) and prev != "<" and i != assign:
            return i, i + 2
        if op == "gt" and c == ">" and prev not in "-=>" and nxt not in ">=":
            return i, i + 1
        if op == "ge" and code.startswith(">=", i) and prev != ">":
            return i, i + 2
        if op == "and" and code.startswith("&&", i):
            return i, i + 2
        if op == "or" and code.startswith("||", i):
            return i, i + 2
        if op == "not" and c == "!" and nxt != "=":
            return i, i + 1
        if op == "add" and c == "+" and prev != "+" and nxt not in "+:=":
            return i, i + 1
        if op == "sub" and c == "-" and prev != "-" and nxt not in "-:=>":
            return i, i + 1
        if op in ("one", "zero"):
            literal = "1'b1" if op == "one" else "1'b0"
            if code.startswith(literal, i) and not re.match(r"[\w']", prev):
                return i, i + 4
        if op == "const" and c.isdigit() and not re.match(r"[\w'.$]", prev):
            match = re.match(r"\d+(?![\w'{.])", code[i:])
            if match:
                return i, i + match.end()
        if op == "if" and re.match(r"if\s*\(", code[i:]) and not re.match(r"\w", prev):
            open_at = code.index("(", i)
            level = 0
            for j in range(open_at, len(code)):
                level += {"(": 1, ")": -1}.get(code[j], 0)
                if level == 0:
                    return i, j + 1
            return None
        if op == "bor" and c == "|" and prev != "|" and nxt not in "|=-":
            return i, i + 1
        if op == "xor" and c == "^" and prev != "~" and nxt not in "~=":
            return i, i + 1
    return None

def apply(line, op):
    code, comment = split(line)
    start, end = find(code, op)
    old = code[start:end]
    if op == "if":
        cond = old[old.index("(") + 1:-1]
        new = old[:old.index("(")] + "(!(" + cond + "))"
    elif op == "const":
        new = str(int(old) + 1)
    else:
        new = {"eq": "!=", "ne": "==", "lt": "<=", "le": "<", "gt": ">=", "ge": ">",
               "and": "||", "or": "&&", "not": "", "add": "-", "sub": "+",
               "one": "1'b0", "zero": "1'b1", "bor": "&", "xor": "~^"}[op]
    return code[:start] + new + code[end:] + comment

def classify(code, case_item):
    if case_item or re.search(r"(^|\W)(if|else)(\W|$)", code):
        return "control"
    assign = assignment_at(code)
    if assign >= 0 and CONTROL_NAMES.search(code[:assign]):
        return "control"
    return "datapath"

def list_candidates():
    for row in sys.stdin:
        path, number, case_item, text = row.rstrip("\n").split("\t", 3)
        code, _ = split(text)
        ops = [op for op in OPERATORS if find(code, op)]
        if ops:
            unit = re.sub(r"^dmp_|\.sv$", "", path.split("/")[-1])
            print("\t".join([unit, path, number, classify(code, case_item == "1"),
                             ",".join(ops), text]))

def balance(count, total, ideal, low, high):
    """Steps the counts furthest from their ideal, within low and high, to the total."""
    while sum(count.values()) < total:
        count[max((u for u in count if count[u] < high[u]), key=lambda u: ideal[u] - count[u])] += 1
    while sum(count.values()) > total:
        count[min((u for u in count if count[u] > low[u]), key=lambda u: ideal[u] - count[u])] -= 1

def quota(total, per_class):
    rows = [line.split() for line in sys.stdin]
    units = [r[0] for r in rows]
    control = {r[0]: int(r[1]) for r in rows}
    datapath = {r[0]: int(r[2]) for r in rows}
    size = {u: control[u] + datapath[u] for u in units}
    whole = sum(size.values())

    # share of the total per unit, at least one each
    ideal = {u: total * size[u] / whole for u in units}
    share = {u: max(1, int(ideal[u])) for u in units}
    balance(share, total, ideal, {u: 1 for u in units}, {u: total for u in units})

    # control part of each share, per_class in all
    ideal_control = {u: share[u] * control[u] / size[u] for u in units}
    low = {u: max(0, share[u] - datapath[u]) for u in units}
    high = {u: min(share[u], control[u]) for u in units}
    part = {u: min(high[u], max(low[u], int(ideal_control[u]))) for u in units}
    balance(part, per_class, ideal_control, low, high)
    for u in units:
        print(u, "control", part[u])
        print(u, "datapath", share[u] - part[u])

def refill(count, table, quota_file):
    """New rows per unit and class, from the live rows and the share of each."""
    live = {}
    for line in open(table, encoding="utf-8"):
        fields = line.rstrip("\n").split("\t")
        if re.match(r"M\d+$", fields[0]):
            key = (fields[3], fields[4])
            live[key] = live.get(key, 0) + 1
    rows = [line.split() for line in sys.stdin]
    units = [r[0] for r in rows]
    # rows of other blocks have shares of their own
    live = {key: n for key, n in live.items() if key[0] in units}
    free = {(r[0], "control"): int(r[1]) for r in rows}
    free.update({(r[0], "datapath"): int(r[2]) for r in rows})
    target = {}
    for line in open(quota_file):
        unit, cls, n = line.split()
        target[(unit, cls)] = int(n)
    size = sum(live.values()) + count
    control = sum(n for (u, c), n in live.items() if c == "control")
    want = {"control": min(count, max(0, size // 2 - control))}
    want["datapath"] = count - want["control"]
    new = {}
    for cls in ("control", "datapath"):
        for _ in range(want[cls]):
            open_units = [u for u in units if free[(u, cls)] > live.get((u, cls), 0) + new.get((u, cls), 0)]
            if not open_units:
                sys.exit("error: too few %s lines left" % cls)
            pick = max(open_units, key=lambda u: target.get((u, cls), 0) - live.get((u, cls), 0)
                       - new.get((u, cls), 0))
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

operators() {
  python3 "$work/operators.py" "$@"
}

# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
# Logic lines only: no comments, port lists, declarations, parameter
# overrides, generate conditions, elaboration messages, assertion blocks or
# the XOR sinks that keep lint quiet about unused bits.
for unit in "${units[@]}"; do
  awk -v OFS='\t' '
    FNR == 1 { header = 0; skip = 0; in_case = 0; sink = 0 }
    {
      code = $0
      sub(/\/\/.*/, "", code)
      gsub(/^[ \t]+|[ \t]+$/, "", code)
      text = $0
      gsub(/^[ \t]+|[ \t]+$/, "", text)
    }
    /^`ifndef SYNTHESIS/          { skip = 1; next }
    skip && /^`endif/             { skip = 0; next }
    skip || code == ""            { next }
    code ~ /^module[ \t]/         { header = 1 }
    header                        { if (code ~ /^\)[ \t]*;/) header = 0; next }
    code ~ /(^|[^a-z_])case[xz]?[ \t]*\(/ { in_case++ }
    code ~ /^endcase/             { in_case--; next }
    code ~ /^(import|parameter|localparam|input|output|inout|logic|wire|reg|bit|int|integer|typedef|function|endfunction|task|endtask|genvar|`)([ \t;]|$)/ { next }
    code ~ /^\.[A-Z][A-Z0-9_]*[ \t]*\(/ { next }
    code ~ /begin[ \t]*:[ \t]*g_/      { next }
    code ~ /"|\$(error|fatal|warning|info|display)/ { next }
    code ~ /^assign unused_/      { sink = (code !~ /;/); next }
    sink                          { if (code ~ /;/) sink = 0; next }
    {
      item = (in_case > 0 && code ~ /^(default|[A-Za-z0-9_'"'"'., ]+)[ \t]*:[^:]/) ? 1 : 0
      print FILENAME, FNR, item, text
    }
  ' "rtl/dmp_$unit.sv"
done | operators list > "$work/candidates.tsv"

# -----------------------------------------------------------------------------
# Shares per unit and class
# -----------------------------------------------------------------------------
for unit in "${units[@]}"; do
  awk -F'\t' -v u="$unit" '$1 == u { n[$4]++ }
    END { printf "%s %d %d\n", u, n["control"], n["datapath"] }' "$work/candidates.tsv"
done > "$work/counts"
# live rows of this block's units
live=0
if [[ -f $table ]]; then
  live=$(awk -F'\t' -v units=" ${units[*]} " '/^M[0-9]+\t/ && index(units, " " $4 " ") { n++ }
    END { print n + 0 }' "$table")
fi
if [[ $block != eoc ]] && ((live == 0)); then
  operators quota "$append" "$((append / 2))" < "$work/counts" > "$work/quota"
elif ((append > 0)); then
  operators quota "$((live + append))" "$(((live + append) / 2))" < "$work/counts" > "$work/share"
  operators refill "$append" "$table" "$work/share" < "$work/counts" > "$work/quota"
else
  operators quota "$total" "$per_class" < "$work/counts" > "$work/quota"
fi

echo "candidate lines (unit control datapath):"
sed 's/^/  /' "$work/counts"

# -----------------------------------------------------------------------------
# Catching test
# -----------------------------------------------------------------------------
# Cluster finder units without a testbench of their own are caught by the
# top-level test aimed at their function, else by the random stream.
cf_catching_test() {
  local unit=$1 text=$2
  case $unit:$text in
    *cfg* | *ctrl* | *CTRL*)                            echo test:cf_ctrl ;;
    cf_regfile:*err* | cf_regfile:*refuse* | cf_regfile:*addr* | cf_regfile:*ready*)
                                                        echo test:cf_registers ;;
    cf_output:*hdr* | cf_output:*tag* | cf_output:*due*) echo test:cf_headers ;;
    *)                                                  echo test:cf_random_s1 ;;
  esac
}

# Concentrator units are caught by the random runs of their unit testbench,
# and the register file, which has none, by the top-level register test.
mc_catching_test() {
  case $1 in
    mc_rx | mc_chip_buffer) echo test:mc_rx_random_s1 ;;
    mc_trigger | mc_merge)  echo test:mc_merge_random_s1 ;;
    mc_framer | mc_link)    echo test:mc_link_random_s1 ;;
    *)                      echo test:mc_registers ;;
  esac
}

catching_test() {
  local unit=$1 text=$2

  case $unit in
    mc_*) mc_catching_test "$unit"; return ;;
  esac

  # reset values, seen only by the test that resets under traffic
  case $text in
    "need_r  <= MAX_WIDTH'(1);") echo top:large:reset; return ;;
  esac

  # The flop array is used by the small build only, and the unit tests
  # build the large one.
  case $unit in
    cf_table | cf_walk)                 echo unit:cf_table; return ;;
    cf_encode)                          echo unit:cf_encode; return ;;
    cf_input | cf_output | cf_regfile)  cf_catching_test "$unit" "$text"; return ;;
    word_assembler | asm_lost)          echo unit:word_assembler; return ;;
    latency_buffer | lb_request | slot_store | fifo) echo unit:latency_buffer; return ;;
    ram_sp)                             echo top:small:random; return ;;
  esac

  # offsets reloaded while words arrive, and rules no directed test aims at
  case $unit:$text in
    timebase:*offsets* | timebase:*apply* | deskew:guard_count*) echo top:large:reset; return ;;
    deskew:*guard* | edge_extractor:*limit*)                     echo top:large:random; return ;;
  esac

  case $text in
    *bc_rst*)                      echo top:large:bc_reset ;;
    *mode*)                        echo top:large:mode ;;
    *evict* | *drop* | *overflow*) echo top:large:stall ;;
    *offset* | *skew*)             echo top:large:straddle ;;
    *)
      case $unit in
        edge_extractor) echo top:large:fine_time ;;
        deskew)         echo top:large:straddle ;;
        *)              echo top:large:random ;;
      esac
      ;;
  esac
}

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
# Lines come in shuffled order per unit and class. A line whose text is not
# unique in its file, or whose fault leaves it unchanged, is skipped and the
# next one is taken in its place.
# lines held by a row, live or left
: > "$work/used"
if ((append > 0)); then
  sed -nE 's/^(# )?M[0-9]+\t([^\t]*)\t[^\t]*\t[^\t]*\t[^\t]*\t[^\t]*\t([^\t]*)\t.*/\2\t\3/p' "$table" > "$work/used"
  id=$(sed -nE 's/^(# )?M([0-9]+)\t.*/\2/p' "$table" | sort -n | tail -1)
  id=$((10#$id))
  first_id=$((id + 1))
  : > "$work/table"
else
  printf '%s\n' "# Deliberate test bugs, each applied only to a copy of the RTL and never to the design" \
    > "$work/table"
  printf 'id\tfile\tline\tunit\tclass\toperator\told\tnew\ttest\n' >> "$work/table"
  id=0
  first_id=1
fi
redraws=0
redraw() {
  echo "redraw: $*"
  redraws=$((redraws + 1))
}

while read -r unit class count; do
  [[ $count -gt 0 ]] || continue
  awk -F'\t' -v u="$unit" -v c="$class" '$1 == u && $4 == c' "$work/candidates.tsv" \
    | shuf --random-source=<(random_source "lines:$unit:$class") > "$work/pool"
  taken=0
  while IFS=$'\t' read -r _ file number _ ops old; do
    [[ $taken -lt $count ]] || break
    if grep -qxF -- "$file"$'\t'"$old" "$work/used"; then
      redraw "$file:$number is held by a row"
      continue
    fi
    occurrences=$(grep -oF -- "$old" "$file" | wc -l)
    if [[ $occurrences -ne 1 ]]; then
      redraw "$file:$number occurs $occurrences times in its file"
      continue
    fi
    op=$(tr ',' '\n' <<< "$ops" | shuf -n 1 --random-source=<(random_source "operator:$file:$number"))
    new=$(operators apply "$op" <<< "$old")
    if [[ $new == "$old" ]]; then
      redraw "$file:$number is unchanged by $op"
      continue
    fi
    id=$((id + 1))
    taken=$((taken + 1))
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$number" "$unit" "$class" \
      "$op" "$old" "$new" "$(catching_test "$unit" "$old")" >> "$work/table"
  done < "$work/pool"
  [[ $taken -ge $count ]] || fail "$unit has too few $class lines"
done < "$work/quota"

# A later draw goes after the live rows and ahead of the rows that left.
label=$(printf '# draw with seed %s: M%02d to M%02d' "$seed" "$first_id" "$id")
if ((append > 0)); then
  python3 - "$table" "$work/table" "$label" << 'EOF'
import sys
path, rows, label = sys.argv[1:]
lines = open(path, encoding="utf-8").read().splitlines()
last = max(i for i, line in enumerate(lines) if line[:1] == "M")
new = [label] + open(rows, encoding="utf-8").read().splitlines()
open(path, "w", encoding="utf-8").write("\n".join(lines[:last + 1] + new + lines[last + 1:]) + "\n")
EOF
else
  sed -i "1a $label" "$work/table"
  cp "$work/table" "$table"
fi
echo "drew M$(printf %02d "$first_id") to M$(printf %02d "$id") with seed $seed, $redraws lines redrawn, into $table"
