#!/bin/sh
set -u

# ONE CASE
if [ "${1:-}" = "--one" ]; then
  name=$2
  binary=$3
  cases=$4
  seed=$5
  max_cycles=$6
  dir=$cases/$name
  rm -rf "$dir"
  if ! python3 dv/model/make_case.py "$name" --out "$dir" --seed "$seed" \
    >"$cases/$name.make_case.log" 2>&1; then
    echo "FAIL $name: the case was not generated, see $cases/$name.make_case.log"
    exit 0
  fi
  "$binary" +case="$dir" +seed="$seed" +max_cycles="$max_cycles" >"$dir/run.log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/run.log" | tail -n 1)
  if [ "$status" -eq 0 ] && [ -n "$summary" ] && [ "${summary##*, }" = "0 failed" ]; then
    echo "PASS $name: $summary"
  else
    first=$(grep -m 1 -E '^(FAIL|\[[0-9]+\] %Error|%Error|ERROR|FATAL)' "$dir/run.log")
    echo "FAIL $name: ${summary:-no summary line}, exit $status, see $dir/run.log"
    [ -z "$first" ] || echo "  $first"
  fi
  exit 0
fi

# EVERY CASE
binary=$1
cases=$2
seed=$3
max_cycles=$4
jobs=$5

names=$(python3 dv/model/make_case.py --list) || names=""
count=$(printf '%s\n' $names | grep -c .)
if [ "$count" -eq 0 ]; then
  echo "no top-level case: python3 dv/model/make_case.py --list gave none"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$cases"
printf '%s\n' $names |
  xargs -P "$jobs" -I {} sh "$0" --one {} "$binary" "$cases" "$seed" "$max_cycles" |
  tee "$cases/results.txt"

passed=$(grep -c '^PASS' "$cases/results.txt")
failed=$((count - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
