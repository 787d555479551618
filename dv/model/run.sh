#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the Murphi protocol models
# =============================================================================
#
# Usage: dv/model/run.sh [-o FOLDER] [-t SECONDS] [MODEL ..]
#
#   -o FOLDER   build folder (default: build/model)
#   -t SECONDS  wall-clock limit per model run (default: 300)
#   MODEL ..    these models only, by name without .m (default: all)
#
# A model passes when its checker exits 0 and reports no error. An error, a
# deadlock, a failed liveness property, a failed build or a run past the limit
# fails it.
set -uo pipefail

cd "$(dirname "$0")/../.."

out=build/model
limit=300

while getopts "o:t:" option; do
  case $option in
    o) out=$OPTARG ;;
    t) limit=$OPTARG ;;
    *) sed -n '6,10s/^# \{0,1\}//p' "$0" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))

if [ $# -gt 0 ]; then
  models=("$@")
else
  models=()
  for file in dv/model/*.m; do
    models+=("$(basename "$file" .m)")
  done
fi
if [ ${#models[@]} -eq 0 ]; then
  echo "model: no models in dv/model"
  exit 1
fi

for tool in rumur cc timeout; do
  command -v "$tool" > /dev/null || { echo "model: $tool is not installed"; exit 1; }
done

mkdir -p "$out"
status=0

# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
for name in "${models[@]}"; do
  source=dv/model/$name.m
  log=$out/$name.log
  if [ ! -f "$source" ]; then
    echo "model $name: no file $source"
    status=1
    continue
  fi

  if ! rumur --colour off "$source" --output "$out/$name.c" > "$out/$name.gen.log" 2>&1 ||
     ! cc -std=c11 -O2 -mcx16 "$out/$name.c" -o "$out/$name" -lpthread \
       >> "$out/$name.gen.log" 2>&1; then
    tail -20 "$out/$name.gen.log"
    echo "model $name: FAIL, checker did not build"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))

  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -1)
  if [ $code -eq 124 ]; then
    verdict="FAIL, stopped after $limit s"
  elif [ $code -ne 0 ] || ! grep -q "No error found" "$log"; then
    verdict="FAIL, $(grep -m1 -E "Assertion failed|failed$|violated|deadlock" "$log" |
      sed 's/^[[:space:]]*//')"
  elif [ -z "$states" ]; then
    verdict="FAIL, no state count in the log"
  else
    verdict="pass"
  fi
  case $verdict in
    pass) ;;
    *) status=1 ;;
  esac

  printf "model %-16s %-6s %10s states %5d s\n" "$name" "${verdict%%,*}" "${states:-?}" "$seconds"
  case $verdict in
    FAIL*) echo "  ${verdict#FAIL, } (log $log)" ;;
  esac
done

exit $status
