#!/bin/sh
set -u

# parallel JOBS: runs each line of standard input as a command, with at most JOBS at once. Under a
# parallel make the lines take that make's job slots instead, through its job server's fifo, so
# that they share the cores with every other target.
parallel() {
  jobs=$1
  case " ${MAKEFLAGS:-} " in
    *" --jobserver-auth=fifo:"*) slots="" ;;
    *) slots="-j $jobs" ;;
  esac
  awk '{ gsub(/\$/, "$$"); printf "all: run%d\nrun%d:\n\t@%s\n", NR, NR, $0 }
       END { print "all:"; print ".PHONY: all" }' |
    ${MAKE:-make} -s -k --no-print-directory $slots -f -
}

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
  if [ ! -e "$dir/case.txt" ]; then
    echo "FAIL $name: the case was not generated"
    return
  fi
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
    rm -rf "$2/$1"
    echo "FAIL $1: the case was not generated, see $2/$1.make_case.log"
    return 1
  fi
}

# ONE CASE
if [ "${1:-}" = "--one" ]; then
  name=$2
  cases=$4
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

# ONE GENERATION
if [ "${1:-}" = "--generate-one" ]; then
  generate "$2" "$3" "$4"
  exit 0
fi

# EVERY CASE GENERATED
# --generate CASES SEED JOBS writes a folder for each listed case and the list in CASES/names.txt.
# A case that fails is listed as well, so that its runs fail, and the generation fails.
if [ "${1:-}" = "--generate" ]; then
  cases=$2
  seed=$3
  jobs=$4
  mkdir -p "$cases"
  rm -f "$cases/names.txt"
  names=$(python3 dv/model/make_case.py --list) || names=""
  count=$(printf '%s\n' $names | grep -c .)
  if [ "$count" -eq 0 ]; then
    echo "no top-level case: python3 dv/model/make_case.py --list gave none"
    exit 1
  fi
  printf '%s\n' $names | sed "s|.*|sh $0 --generate-one & $cases $seed|" | parallel "$jobs" |
    tee "$cases/generate.txt"
  printf '%s\n' $names >"$cases/names.txt"
  failed=$(grep -c '^FAIL' "$cases/generate.txt")
  echo "$((count - failed)) of $count cases generated"
  [ "$failed" -eq 0 ]
  exit
fi

# LINKED CASES
# --link SOURCE CASES NAME...: a folder in CASES for each named case, with links to the files that
# --generate wrote into SOURCE, so that the runs keep their logs apart
if [ "${1:-}" = "--link" ]; then
  source=$(cd "$2" && pwd)
  cases=$3
  shift 3
  mkdir -p "$cases"
  for name in "$@"; do
    rm -rf "${cases:?}/$name"
    mkdir -p "$cases/$name"
    for file in "$source/$name"/*.txt; do
      [ -e "$file" ] && ln -s "$file" "$cases/$name/"
    done
  done
  printf '%s\n' "$@" >"$cases/names.txt"
  exit 0
fi

# EVERY CASE
# BINARY CASES SEED MAX_CYCLES JOBS runs every case of CASES/names.txt.
binary=$1
cases=$2
seed=$3
max_cycles=$4
jobs=$5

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
  sed "s|^|sh $0 --one-start $binary $cases $seed $max_cycles |" "$cases/runs.txt" | parallel "$jobs" |
    tee "$cases/results.txt"
  passed=$(grep -c '^PASS' "$cases/results.txt")
  failed=$((count - passed))
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi

count=$(grep -c . "$cases/names.txt" 2>/dev/null)
if [ "${count:-0}" -eq 0 ]; then
  echo "no top-level case listed in $cases/names.txt"
  echo "0 passed, 1 failed"
  exit 1
fi

sed "s|.*|sh $0 --one & $binary $cases $seed $max_cycles|" "$cases/names.txt" | parallel "$jobs" |
  tee "$cases/results.txt"

passed=$(grep -c '^PASS' "$cases/results.txt")
failed=$((count - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
