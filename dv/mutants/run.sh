#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and judge it
# =============================================================================
#
# Usage: dv/mutants/run.sh [-a] [-j JOBS] [-o FOLDER] [-r REV] [-t SECONDS] [ID ..]
#
#   -a          all rows, with the units outside ci_units.txt for information
#   -j JOBS     mutants run at once (default: processors)
#   -o FOLDER   build folder (default: build/mutants)
#   -r REV      copy a committed revision instead of the working tree
#   -t SECONDS  wall-clock limit per test run (default: 300); a proof has 900
#   ID ..       these rows only
#
# Without IDs the rows of the units in ci_units.txt are run. Every test runs in
# the simulator of record only, through make, in a copy of the repository.
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD

table=dv/mutants/mutants.tsv
ci_units=dv/mutants/ci_units.txt
extra_tests=dv/mutants/tests.tsv
waivers=dv/mutants/waivers.tsv
equivalents=dv/mutants/equivalent.tsv
results=dv/mutants/results.tsv
max_waivers=2

all_rows=0
jobs=$(nproc)
out=build/mutants
revision=
timeout=300
# The cluster finder's table proof runs for about three minutes alone.
proof_timeout=900

while getopts "aj:o:r:t:" option; do
  case $option in
    a) all_rows=1 ;;
    j) jobs=$OPTARG ;;
    o) out=$OPTARG ;;
    r) revision=$OPTARG ;;
    t) timeout=$OPTARG ;;
    *) sed -n '6,14s/^# \{0,1\}//p' "$0" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))

mkdir -p "$out"
out=$(cd "$out" && pwd)

# -----------------------------------------------------------------------------
# Table and lists
# -----------------------------------------------------------------------------
# plain list without comments or blank lines
list_words() {
  sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$1"
}

# column of a row, 0 for the whole line: row_field ID COLUMN [FILE]
row_field() {
  awk -F'\t' -v id="$1" -v column="$2" '$1 == id { print $column; exit }' "${3:-$table}"
}

# second column of every line of a list for an id: listed LIST ID
listed() {
  list_words "$1" | awk -F'\t' -v id="$2" '$1 == id { print $2 }'
}

mapfile -t table_ids < <(awk -F'\t' '!/^#/ && $1 != "id" && NF { print $1 }' "$table")
mapfile -t counted_units < <(list_words "$ci_units")

counted() {
  local unit
  for unit in "${counted_units[@]}"; do
    [[ $unit == "$(row_field "$1" 4)" ]] && return 0
  done
  return 1
}

if (($# > 0)); then
  ids=("$@")
  for id in "${ids[@]}"; do
    [[ -n $(row_field "$id" 1) ]] || { echo "error: no row $id in $table" >&2; exit 2; }
  done
else
  ids=()
  for id in "${table_ids[@]}"; do
    if ((all_rows)) || counted "$id"; then ids+=("$id"); fi
  done
fi
((${#ids[@]} > 0)) || { echo "error: no rows to run" >&2; exit 2; }

waiver_count=$(list_words "$waivers" | wc -l)
if ((waiver_count > max_waivers)); then
  echo "error: $waiver_count waivers in $waivers, at most $max_waivers allowed" >&2
  exit 1
fi
if list_words "$waivers" | awk -F'\t' 'NF < 2 || $2 == "" { bad = 1 } END { exit !bad }'; then
  echo "error: every waiver in $waivers needs a reason" >&2
  exit 1
fi

# test-list entry for a table test: unit:NAME, top:BUILD:TEST, test:LIST_NAME
list_name() {
  case $1 in
    unit:latency_buffer) echo latency_buffer_large_s1 ;;
    unit:*)              echo "${1#unit:}_s1" ;;
    top:*:random)        IFS=: read -r _ build _ <<< "$1"; echo "top_random_${build}_s1" ;;
    top:*:*)             IFS=: read -r _ build test <<< "$1"; echo "top_${test}_${build}" ;;
    test:*)              echo "${1#test:}" ;;
    *)                   return 1 ;;
  esac
}

# catching test of a row and the tests added for it
row_tests() {
  list_name "$(row_field "$1" 9)"
  if [[ -f $extra_tests ]]; then
    listed "$extra_tests" "$1"
  fi
}

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# Tracked and new files of the working tree, or one revision, with no build
# outputs. Each mutant and the baseline get a copy of their own.
pristine=$out/pristine
rm -rf "$pristine"
mkdir -p "$pristine"
if [[ -n $revision ]]; then
  git archive "$revision" | tar -x -C "$pristine"
else
  git ls-files -z --cached --others --exclude-standard \
    | while IFS= read -r -d '' file; do [[ -e $file ]] && printf '%s\0' "$file"; done \
    | tar -c --null -T - | tar -x -C "$pristine"
fi

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# run_tests FOLDER TEST..: runs the tests in FOLDER/src, prints one cause each
run_tests() {
  local folder=$1 test cause
  shift
  for test in "$@"; do
    if ! grep -Eq "^$test[[:space:]]" "$folder/src/dv/tests/tests.list"; then
      echo "missing"
      continue
    fi
    make -C "$folder/src" --no-print-directory test ONLY="^$test\$" SIMULATORS=record JOBS=1 \
      TIMEOUT="$timeout" BUILD_DIR="$folder/$test" > "$folder/$test.log" 2>&1 || true
    cause=$(awk -F'\t' 'NR > 1 { print $4 }' "$folder/$test/test/results.tsv" 2> /dev/null || true)
    echo "${cause:-error}"
  done
}

# mutant ID: writes "RESULT<TAB>NOTE" to ID/result
mutant() {
  local id=$1 folder=$out/$1 file old new count tests cause test note=
  local killed=() passed=() other=()
  rm -rf "$folder"
  mkdir -p "$folder/src"
  cp -a "$pristine/." "$folder/src"
  file=$(row_field "$id" 2)
  old=$(row_field "$id" 7)
  new=$(row_field "$id" 8)

  count=$(python3 - "$folder/src/$file" "$old" "$new" << 'EOF'
import sys
path, old, new = sys.argv[1:]
try:
    text = open(path, encoding="utf-8").read()
except OSError:
    print(-1)
    sys.exit()
count = text.count(old)
if count == 1:
    open(path, "w", encoding="utf-8").write(text.replace(old, new))
print(count)
EOF
)
  if [[ $count != 1 ]]; then
    if [[ $count == -1 ]]; then note="$file is gone"; else note="old text found $count times"; fi
    printf 'GONE\t%s\n' "$note" > "$folder/result"
    return
  fi

  mapfile -t tests < <(row_tests "$id")
  if ((${#tests[@]} == 0)) || [[ -z ${tests[0]} ]]; then
    printf 'ERROR\tno test-list entry for %s\n' "$(row_field "$id" 9)" > "$folder/result"
    return
  fi
  for test in "${tests[@]}"; do
    cause=$(run_tests "$folder" "$test")
    case $cause in
      fail)    killed+=("$test") ;;
      pass)    passed+=("$test") ;;
      build)   printf 'NOBUILD\tsee %s\n' "$folder/$test.log" > "$folder/result"; return ;;
      *)       other+=("$test:$cause") ;;
    esac
  done

  # a survivor with a proof is checked formally against the design
  proof=$(listed "$equivalents" "$id")
  if ((${#killed[@]} == 0 && ${#other[@]} == 0)) && [[ -n $proof ]]; then
    cp -a "$pristine/." "$folder/gold"
    cp "$root/dv/mutants/$proof" "$folder/proof.ys"
    cp "$root/dv/mutants/${proof%.ys}.blacklist" "$folder/" 2> /dev/null || true
    if (cd "$folder/src" && TMPDIR=/tmp timeout "$proof_timeout" yosys -q -s ../proof.ys) \
         > "$folder/proof.log" 2>&1; then
      printf 'EQUIVALENT\t%s\n' "$proof" > "$folder/result"
    else
      printf 'SURVIVED\tproof %s failed, see %s\n' "$proof" "$folder/proof.log" > "$folder/result"
    fi
    return
  fi

  if ((${#killed[@]})); then
    printf 'KILLED\t%s\n' "${killed[*]}" > "$folder/result"
  elif ((${#other[@]})); then
    if [[ ${other[*]} == *:timeout* ]]; then
      printf 'TIMEOUT\t%s\n' "${other[*]}" > "$folder/result"
    else
      printf 'ERROR\t%s\n' "${other[*]}" > "$folder/result"
    fi
  else
    printf 'SURVIVED\t%s\n' "${passed[*]}" > "$folder/result"
  fi
}

# -----------------------------------------------------------------------------
# Parallel runs
# -----------------------------------------------------------------------------
declare -A base_tests=()
for id in "${ids[@]}"; do
  while read -r test; do
    [[ -n $test ]] && base_tests[$test]=1
  done < <(row_tests "$id" || echo "")
done

rm -rf "$out/baseline"
mkdir -p "$out/baseline"
cp -a "$pristine/." "$out/baseline/src"

work=()
for test in "${!base_tests[@]}"; do work+=("base:$test"); done
work+=("${ids[@]}")

running=0
for item in "${work[@]}"; do
  if ((running >= jobs)); then
    wait -n || true
    running=$((running - 1))
  fi
  case $item in
    base:*) (run_tests "$out/baseline" "${item#base:}" > "$out/baseline/${item#base:}.cause") & ;;
    *)      (mutant "$item") & ;;
  esac
  running=$((running + 1))
done
wait

# -----------------------------------------------------------------------------
# Judgement
# -----------------------------------------------------------------------------
base_cause() {
  cat "$out/baseline/$1.cause" 2> /dev/null || echo error
}

declare -A totals=()
failures=0
lines=()
printf '%-4s %-15s %-10s %-28s %s\n' id unit result test note
for id in "${ids[@]}"; do
  unit=$(row_field "$id" 4)
  read -r result note < <(tr '\t' ' ' < "$out/$id/result" 2> /dev/null || echo "ERROR no result")
  note=${note:-}

  # a kill or a survivor counts only where the test passes unchanged
  if [[ $result == KILLED || $result == SURVIVED || $result == EQUIVALENT ]]; then
    for test in $(row_tests "$id"); do
      if [[ $(base_cause "$test") != pass ]]; then
        result=ERROR
        note="$test fails without the mutant"
      fi
    done
  fi
  if [[ $result == SURVIVED && -n $(listed "$waivers" "$id") ]]; then
    result=WAIVED
  fi

  scope=ci
  counted "$id" || scope=info
  if [[ $scope == ci ]]; then
    case $result in
      SURVIVED | TIMEOUT | ERROR) failures=$((failures + 1)) ;;
    esac
  fi
  totals[$result]=$(( ${totals[$result]:-0} + 1 ))

  printf '%-4s %-15s %-10s %-28s %s\n' "$id" "$unit" "$result" "$(row_field "$id" 9)" \
    "${note}$([[ $scope == info ]] && echo " (not counted)")"
  [[ $scope == info ]] && note="not counted, $note"
  lines+=("$id"$'\t'"$result"$'\t'"${note%, }")
done

# -----------------------------------------------------------------------------
# Results file
# -----------------------------------------------------------------------------
# Rows not run keep their last result.
{
  echo "# Generated by dv/mutants/run.sh from mutants.tsv, do not edit"
  printf 'id\tresult\tnote\n'
  for id in "${table_ids[@]}"; do
    line=
    for entry in "${lines[@]}"; do
      [[ ${entry%%$'\t'*} == "$id" ]] && line=$entry
    done
    if [[ -z $line && -f $results ]]; then
      line=$(row_field "$id" 0 "$results")
    fi
    [[ -n $line ]] && printf '%s\n' "$line"
  done
} > "$out/results.tsv"
# notes name the build folder, which is not part of the project
sed -e "s@$out/@@g" -e "s@$root/@@g" "$out/results.tsv" > "$results"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
echo
summary=
for result in KILLED EQUIVALENT SURVIVED WAIVED NOBUILD GONE TIMEOUT ERROR; do
  [[ -n ${totals[$result]:-} ]] && summary+="$result ${totals[$result]}  "
done
echo "${summary%  }"
for id in "${ids[@]}"; do
  case $(row_field "$id" 2 "$results") in
    NOBUILD | GONE) echo "$id leaves the table: its mutant does not build or its line is gone" ;;
  esac
done
if ((failures)); then
  echo "$failures counted rows survived or could not be judged"
  exit 1
fi
