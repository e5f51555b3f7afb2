#!/bin/sh
# Coverage run: run_coverage.sh BUILD_DIR JOBS "BUILDS" "UNIT_TESTS" "TOP_TESTS"
dir=$1 jobs=$2 builds=$3 units=$4 tops=$5
start=$(date +%s)
mkdir -p "$dir/data" "$dir/logs"
rm -f "$dir"/data/*.dat "$dir"/results.txt "$dir"/merged.dat
touch "$dir/results.txt"

make --no-print-directory -k -j "$jobs" -f dv/coverage/coverage.mk COV_DIR="$dir" JOBS="$jobs" \
  BUILDS="$builds" UNIT_TESTS="$units" TOP_TESTS="$tops"

sort -k3 "$dir/results.txt"
status=0
grep -q "^FAIL" "$dir/results.txt" && status=1
echo "$(grep -c "^PASS" "$dir/results.txt") runs passed, $(grep -c "^FAIL" "$dir/results.txt") failed," \
  "$(grep -c "^XFAIL" "$dir/results.txt") known failures"

# Merge and report
ls "$dir"/data/*.dat > /dev/null 2>&1 || { echo "FAIL coverage: no coverage data"; exit 1; }
verilator_coverage --write "$dir/merged.dat" "$dir"/data/*.dat || exit 1
python3 dv/coverage/aby_coverage.py "$dir/merged.dat" dv/coverage/exclusions.txt \
  dv/coverage/cover_points.txt || status=1
echo "coverage run took $(( $(date +%s) - start )) s with $jobs jobs"
exit $status
