#!/bin/sh
set -u

# run_one NAME DIR LOG BINARY SEED MAX_CYCLES [PLUSARGS...]: runs a generated case and prints
# one PASS or FAIL line
run_one() {
  name=$1
  dir=$2
  log=$3
  binary=$4
  seed=$5
  max_cycles=$6
  shift 6
  "$binary" +case="$dir" +seed="$seed" +max_cycles="$max_cycles" "$@" >"$log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ "$status" -eq 0 ] && [ -n "$summary" ] && [ "${summary##*, }" = "0 failed" ]; then
    echo "PASS $name: $summary"
  else
    first=$(grep -m 1 -E '^(FAIL|\[[0-9]+\] %Error|%Error|ERROR|FATAL)' "$log")
    echo "FAIL $name: ${summary:-no summary line}, exit $status, see $log"
    [ -z "$first" ] || echo "  $first"
  fi
}

# generate NAME CASES SEED: writes the case folder, or prints a FAIL line and returns 1
generate() {
  rm -rf "$2/$1"
  if ! python3 dv/model/make_case.py "$1" --out "$2/$1" --seed "$3" >"$2/$1.make_case.log" 2>&1; then
    echo "FAIL $1: the case was not generated, see $2/$1.make_case.log"
    return 1
  fi
}

# ONE CASE
if [ "${1:-}" = "--one" ]; then
  name=$2
  cases=$4
  generate "$name" "$cases" "$5" || exit 0
  run_one "$name" "$cases/$name" "$cases/$name/run.log" "$3" "$5" "$6"
  exit 0
fi

# ONE CASE FROM A RANDOM START
# The design starts from values drawn from START, and the testbench as written.
if [ "${1:-}" = "--one-start" ]; then
  cases=$3
  name=$6
  start=$7
  run_one "$name start $start" "$cases/$name" "$cases/$name/run_start$start.log" "$2" "$4" "$5" \
    +verilator+rand+reset+2 +verilator+seed+"$start"
  exit 0
fi

# GENERATION ONLY
if [ "${1:-}" = "--generate" ]; then
  generate "$2" "$3" "$4"
  exit 0
fi

# EVERY CASE
binary=$1
cases=$2
seed=$3
max_cycles=$4
jobs=$5

mkdir -p "$cases"

# RANDOM STARTS
# With NAMES and STARTS given, each named case runs once from each start.
if [ $# -ge 7 ]; then
  for name in $6; do
    for start in $7; do echo "$name $start"; done
  done >"$cases/runs.txt"
  count=$(grep -c . "$cases/runs.txt")
  if [ "$count" -eq 0 ]; then
    echo "no case or no start given"
    echo "0 passed, 1 failed"
    exit 1
  fi
  printf '%s\n' $6 | xargs -P "$jobs" -I {} sh "$0" --generate {} "$cases" "$seed" |
    tee "$cases/generate.txt"
  xargs -P "$jobs" -L 1 sh "$0" --one-start "$binary" "$cases" "$seed" "$max_cycles" \
    <"$cases/runs.txt" | tee "$cases/results.txt"
  passed=$(grep -c '^PASS' "$cases/results.txt")
  failed=$((count - passed))
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi

names=$(python3 dv/model/make_case.py --list) || names=""
count=$(printf '%s\n' $names | grep -c .)
if [ "$count" -eq 0 ]; then
  echo "no top-level case: python3 dv/model/make_case.py --list gave none"
  echo "0 passed, 1 failed"
  exit 1
fi

printf '%s\n' $names |
  xargs -P "$jobs" -I {} sh "$0" --one {} "$binary" "$cases" "$seed" "$max_cycles" |
  tee "$cases/results.txt"

passed=$(grep -c '^PASS' "$cases/results.txt")
failed=$((count - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
