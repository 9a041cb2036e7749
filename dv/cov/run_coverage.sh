#!/bin/sh
set -u
build=$1
seed=$2
max_cycles=$3
jobs=$4
tool=$5
source=${6:-}
runs=$build/runs
rm -rf "$runs" "$build/merged.dat"
mkdir -p "$runs"

# UNIT TESTBENCHES
unit() {
  name=$1
  shift
  "$@" +verilator+coverage+file+"$runs/$name.dat" >"$runs/$name.log" 2>&1
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$runs/$name.log" | tail -n 1)
  if [ "$status" -eq 0 ] && [ "${summary##*, }" = "0 failed" ] && [ -s "$runs/$name.dat" ]; then
    echo "PASS unit $name: $summary"
  else
    echo "FAIL unit $name: ${summary:-no summary line}, exit $status, see $runs/$name.log"
    rm -f "$runs/$name.dat"
  fi
}

unit arith "$build/arith/czf_arith_tb" +VECTORS="$build/vectors/arith"
unit givens "$build/givens/czf_givens_tb" +VECTORS="$build/vectors/givens/givens.txt" +SEED="$seed"
unit gj "$build/gj/czf_gj_tb" +vectors="$build/vectors/gj/gj.txt" +seed="$seed"
unit wprod "$build/wprod/czf_wprod_tb" +verilator+quiet +vectors="$build/vectors/wprod/wprod.txt" \
  +seed="$seed"
unit sel "$build/sel/czf_sel_tb" +verilator+quiet +vectors="$build/vectors/sel/sel.txt" +seed="$seed"

# TOP-LEVEL CASES
# When SOURCE names the cases of test-top, their runs in the same build already wrote the data, and
# the results are read from there. Otherwise the cases are generated and run here.
if [ -n "$source" ]; then
  cases=$source
  passed=$(grep -c '^PASS' "$cases/results.txt")
  count=$(grep -c . "$cases/names.txt")
  echo "cases of test-top: $passed passed, $((count - passed)) failed"
else
  cases=$build/cases
  sh dv/tb/run_cases.sh --generate "$cases" "$seed" "$jobs" >"$build/generate.log" 2>&1
  COV_TB_BINARY=$build/top/czf_tb
  export COV_TB_BINARY
  sh dv/tb/run_cases.sh dv/cov/cov_tb.sh "$cases" "$seed" "$max_cycles" "$jobs" |
    sed -e 's/^\([0-9]* passed, [0-9]* failed\)$/cases: \1/'
fi

# MERGE
# A failed run stopped early or disagreed with the model, so its data is left out. Every case
# holds every point of the block, so one passed case is needed to know them all. A passed run
# always writes its data, so one without data fails the target.
top=0
for name in $(sed -n 's/^PASS \([^:]*\):.*/\1/p' "$cases/results.txt"); do
  data=$(cd "$cases/$name" 2>/dev/null && pwd)/coverage.dat
  if [ ! -s "$data" ]; then
    echo "case $name passed but wrote no coverage data"
    echo "0 passed, 1 failed"
    exit 1
  fi
  ln -sf "$data" "$runs/$name.dat"
  top=$((top + 1))
done
if [ "$top" -eq 0 ]; then
  echo "no top-level case passed, so the points of the block are unknown"
  echo "0 passed, 1 failed"
  exit 1
fi
set -- "$runs"/*.dat
echo "merging the data of $# runs"
if ! "$tool" --write "$build/merged.dat" "$@" >"$build/merge.log" 2>&1; then
  echo "the coverage data could not be merged, see $build/merge.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# REPORT
python3 dv/cov/cov_report.py --data "$build/merged.dat" --rtl-list rtl/czf_top.f \
  --exclusions dv/cov/exclusions.txt --open-points dv/cov/open_points.txt \
  --plan doc/verification.rst --out "$build/report" \
  --tool "$tool"
