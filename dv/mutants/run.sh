#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and judge it
# =============================================================================
# Usage: dv/mutants/run.sh [-a] [-j JOBS] [-o FOLDER] [-r REV] [-t SECONDS] [ID ..]
#
#   -a          all rows, with the units outside ci_units.txt for information
#   -j JOBS     mutants run at once (default: processors)
#   -o FOLDER   build folder (default: build/mutants)
#   -r REV      copy a committed revision instead of the working tree
#   -t SECONDS  wall-clock limit per test run (default: 300); a proof has 900
#   ID ..       these rows only (default: the rows of the units in ci_units.txt)
#
# Every test runs in the simulator of record only, through make, in a copy of
# the repository.
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
dir=dv/mutants
table=$dir/mutants.tsv
results=$dir/results.tsv
all_rows=0
jobs=$(nproc)
out=build/mutants
revision=
timeout=300
proof_timeout=900 # the cluster finder's table proof runs for about three minutes alone

while getopts "aj:o:r:t:" option; do
  case $option in
    a) all_rows=1 ;;
    j) jobs=$OPTARG ;;
    o) out=$OPTARG ;;
    r) revision=$OPTARG ;;
    t) timeout=$OPTARG ;;
    *) sed -n '4,11s/^# \{0,1\}//p' "$0" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
mkdir -p "$out"
out=$(cd "$out" && pwd)

# -----------------------------------------------------------------------------
# Table and lists
# -----------------------------------------------------------------------------
# field ID COLUMN [FILE]: a column of a row, 0 for the whole line
field() { awk -F'\t' -v id="$1" -v c="$2" '$1 == id { print $c; exit }' "${3:-$table}"; }
# listed LIST ID: second column of the lines of a list for an id
listed() { sed 's/#.*//' "$dir/$1" | awk -F'\t' -v id="$2" '$1 == id { print $2 }'; }
counted() { grep -qx "$(field "$1" 4)" <(sed -e 's/#.*//' -e 's/[[:space:]]*$//' "$dir/ci_units.txt"); }

mapfile -t table_ids < <(awk -F'\t' '!/^#/ && $1 != "id" && NF { print $1 }' "$table")
ids=("$@")
for id in "${ids[@]}"; do
  [[ -n $(field "$id" 1) ]] || { echo "error: no row $id in $table" >&2; exit 2; }
done
if ((!$#)); then
  for id in "${table_ids[@]}"; do
    if ((all_rows)) || counted "$id"; then ids+=("$id"); fi
  done
fi
((${#ids[@]})) || { echo "error: no rows to run" >&2; exit 2; }

waivers=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$dir/waivers.tsv")
(($(grep -c . <<< "$waivers") <= 2)) || { echo "error: more than two waivers in $dir/waivers.tsv" >&2; exit 1; }
if awk -F'\t' 'NF && (NF < 2 || $2 == "") { bad = 1 } END { exit !bad }' <<< "$waivers"; then
  echo "error: every waiver in $dir/waivers.tsv needs a reason" >&2
  exit 1
fi

# catching test of a row as its test-list name, and the tests added for it
row_tests() {
  local test
  test=$(field "$1" 9)
  case $test in
    unit:latency_buffer) echo latency_buffer_large_s1 ;;
    unit:*)              echo "${test#unit:}_s1" ;;
    top:*:random)        test=${test#top:}; echo "top_random_${test%%:*}_s1" ;;
    top:*:*)             test=${test#top:}; echo "top_${test#*:}_${test%%:*}" ;;
    test:*)              echo "${test#test:}" ;;
  esac
  [[ ! -f $dir/tests.tsv ]] || listed tests.tsv "$1"
}

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# Tracked and new files of the working tree, or one revision, with no build
# outputs. Each mutant and the baseline get a copy of their own.
pristine=$out/pristine
rm -rf "$pristine" "$out/baseline"
mkdir -p "$pristine" "$out/baseline"
if [[ -n $revision ]]; then
  git archive "$revision" | tar -x -C "$pristine"
else
  git ls-files -z --cached --others --exclude-standard \
    | while IFS= read -r -d '' file; do [[ -e $file ]] && printf '%s\0' "$file"; done \
    | tar -c --null -T - | tar -x -C "$pristine"
fi
cp -a "$pristine/." "$out/baseline/src"

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# cause FOLDER TEST: runs a test in FOLDER/src and prints how it ended
cause() {
  if ! grep -Eq "^$2[[:space:]]" "$1/src/dv/tests/tests.list"; then
    echo missing
    return
  fi
  make -C "$1/src" --no-print-directory test ONLY="^$2\$" SIMULATORS=record JOBS=1 TIMEOUT="$timeout" \
    BUILD_DIR="$1/$2" > "$1/$2.log" 2>&1 || true
  awk -F'\t' 'NR == 2 { print $4; found = 1 } END { if (!found) print "error" }' "$1/$2/test/results.tsv" \
    2> /dev/null || echo error
}

# mutant ID: writes "RESULT<TAB>NOTE" to ID/result
mutant() {
  local id=$1 folder=$out/$1 count test ended proof killed=() passed=() other=()
  rm -rf "$folder"
  mkdir -p "$folder"
  cp -a "$pristine/." "$folder/src"
  exec > "$folder/result"
  count=$(python3 -c '
import sys
path, old, new = sys.argv[1:]
try:
    text = open(path, encoding="utf-8").read()
except OSError:
    sys.exit(print(-1))
if text.count(old) == 1:
    open(path, "w", encoding="utf-8").write(text.replace(old, new))
print(text.count(old))' "$folder/src/$(field "$id" 2)" "$(field "$id" 7)" "$(field "$id" 8)")
  case $count in
    1) ;;
    -1) printf 'GONE\t%s is gone\n' "$(field "$id" 2)"; return ;;
    *) printf 'GONE\told text found %s times\n' "$count"; return ;;
  esac
  for test in $(row_tests "$id"); do
    ended=$(cause "$folder" "$test")
    case $ended in
      fail) killed+=("$test") ;;
      pass) passed+=("$test") ;;
      build) printf 'NOBUILD\tsee %s\n' "$folder/$test.log"; return ;;
      *) other+=("$test:$ended") ;;
    esac
  done
  if ((${#killed[@]} + ${#other[@]} + ${#passed[@]} == 0)); then
    printf 'ERROR\tno test-list entry for %s\n' "$(field "$id" 9)"
    return
  fi

  # a survivor with a proof is checked formally against the design
  proof=$(listed equivalent.tsv "$id")
  if ((${#killed[@]} + ${#other[@]} == 0)) && [[ -n $proof ]]; then
    cp -a "$pristine/." "$folder/gold"
    cp "$dir/$proof" "$folder/proof.ys"
    cp "$dir/${proof%.ys}.blacklist" "$folder/" 2> /dev/null || true
    if (cd "$folder/src" && TMPDIR=/tmp timeout "$proof_timeout" yosys -q -s ../proof.ys) > "$folder/proof.log" 2>&1; then
      printf 'EQUIVALENT\t%s\n' "$proof"
    else
      printf 'SURVIVED\tproof %s failed, see %s\n' "$proof" "$folder/proof.log"
    fi
  elif ((${#killed[@]})); then
    printf 'KILLED\t%s\n' "${killed[*]}"
  elif [[ ${other[*]:-} == *:timeout* ]]; then
    printf 'TIMEOUT\t%s\n' "${other[*]}"
  elif ((${#other[@]})); then
    printf 'ERROR\t%s\n' "${other[*]}"
  else
    printf 'SURVIVED\t%s\n' "${passed[*]}"
  fi
}

# -----------------------------------------------------------------------------
# Parallel runs
# -----------------------------------------------------------------------------
# The baseline runs every catching test once without a mutant.
mapfile -t base_tests < <(for id in "${ids[@]}"; do row_tests "$id"; done | sort -u)
running=0
for item in "${base_tests[@]/#/base:}" "${ids[@]}"; do
  if ((running >= jobs)); then
    wait -n || true
  else
    running=$((running + 1))
  fi
  case $item in
    base:*) (cause "$out/baseline" "${item#base:}" > "$out/baseline/${item#base:}.cause") & ;;
    *) (mutant "$item") & ;;
  esac
done
wait

# -----------------------------------------------------------------------------
# Judgement
# -----------------------------------------------------------------------------
declare -A totals=()
declare -A lines=()
failures=0
printf '%-4s %-15s %-10s %-28s %s\n' id unit result test note
for id in "${ids[@]}"; do
  IFS=$'\t' read -r result note < "$out/$id/result" 2> /dev/null || { result=ERROR; note="no result"; }
  # a kill or a survivor counts only where the test passes unchanged
  if [[ $result =~ ^(KILLED|SURVIVED|EQUIVALENT)$ ]]; then
    for test in $(row_tests "$id"); do
      if [[ $(cat "$out/baseline/$test.cause" 2> /dev/null) != pass ]]; then
        result=ERROR
        note="$test fails without the mutant"
      fi
    done
  fi
  [[ $result != SURVIVED || -z $(listed waivers.tsv "$id") ]] || result=WAIVED
  totals[$result]=$((${totals[$result]:-0} + 1))
  if counted "$id"; then
    [[ ! $result =~ ^(SURVIVED|TIMEOUT|ERROR)$ ]] || failures=$((failures + 1))
    printf '%-4s %-15s %-10s %-28s %s\n' "$id" "$(field "$id" 4)" "$result" "$(field "$id" 9)" "$note"
  else
    printf '%-4s %-15s %-10s %-28s %s\n' "$id" "$(field "$id" 4)" "$result" "$(field "$id" 9)" "$note (not counted)"
    note="not counted, $note"
  fi
  lines[$id]=$id$'\t'$result$'\t'${note%, }
done

# Rows not run keep their last result. Notes name no build folder.
{
  echo "# Generated by dv/mutants/run.sh from mutants.tsv, do not edit"
  printf 'id\tresult\tnote\n'
  for id in "${table_ids[@]}"; do
    line=${lines[$id]:-$( [[ ! -f $results ]] || field "$id" 0 "$results")}
    [[ -z $line ]] || printf '%s\n' "$line"
  done
} > "$out/results.tsv"
sed -e "s@$out/@@g" -e "s@$root/@@g" "$out/results.tsv" > "$results"

echo
for result in KILLED EQUIVALENT SURVIVED WAIVED NOBUILD GONE TIMEOUT ERROR; do
  [[ -z ${totals[$result]:-} ]] || printf '%s %s  ' "$result" "${totals[$result]}"
done
echo
for id in "${ids[@]}"; do
  [[ ! $(field "$id" 2 "$results") =~ ^(NOBUILD|GONE)$ ]] ||
    echo "$id leaves the table: its mutant does not build or its line is gone"
done
if ((failures)); then
  echo "$failures counted rows survived or could not be judged"
  exit 1
fi
