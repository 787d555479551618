#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the Murphi protocol models
# =============================================================================
# Usage: dv/model/run.sh [-o FOLDER] [-t SECONDS] [MODEL ..]
#
# Every model of dv/model, or those named, is built with rumur and run for at
# most SECONDS (300). It passes only with exit 0, "No error found" and a state
# count in its log.
set -uo pipefail
cd "$(dirname "$0")/../.."

out=build/model
limit=300
while getopts "o:t:" option; do
  case $option in
    o) out=$OPTARG ;;
    t) limit=$OPTARG ;;
    *) sed -n '4p' "$0" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
(($#)) || set -- $(basename -s .m dv/model/*.m)
[[ $1 != "*" ]] || { echo "model: no models in dv/model"; exit 1; }
for tool in rumur cc timeout; do
  command -v "$tool" > /dev/null || { echo "model: $tool is not installed"; exit 1; }
done
mkdir -p "$out"
status=0

for name in "$@"; do
  log=$out/$name.log
  if ! rumur --colour off "dv/model/$name.m" --output "$out/$name.c" > "$out/$name.gen.log" 2>&1 ||
     ! cc -std=c11 -O2 -mcx16 "$out/$name.c" -o "$out/$name" -lpthread >> "$out/$name.gen.log" 2>&1; then
    tail -20 "$out/$name.gen.log"
    echo "model $name: FAIL, checker did not build"
    status=1
    continue
  fi

  start=$SECONDS
  timeout "$limit" "$out/$name" > "$log" 2>&1
  code=$?
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -1)
  if ((code == 124)); then
    problem="stopped after $limit s"
  elif ((code != 0)) || ! grep -q "No error found" "$log"; then
    problem=$(grep -m1 -E "Assertion failed|failed$|violated|deadlock" "$log" | sed 's/^[[:space:]]*//')
    problem=${problem:-exit $code}
  elif [[ -z $states ]]; then
    problem="no state count in the log"
  else
    problem=
  fi
  printf "model %-16s %-6s %10s states %5d s\n" "$name" "$([[ -z $problem ]] && echo pass || echo FAIL)" \
    "${states:-?}" "$((SECONDS - start))"
  [[ -z $problem ]] || { echo "  $problem (log $log)"; status=1; }
done
exit $status
