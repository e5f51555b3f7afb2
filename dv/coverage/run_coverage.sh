#!/bin/sh
# Coverage run: run_coverage.sh BUILD_DIR JOBS "BUILDS" "UNIT_TESTS" "TOP_TESTS"
dir=$1 jobs=$2 builds=$3 units=$4 tops=$5
export COV_DIR=$dir
export COV_FLAGS="--coverage-line --coverage-user dv/coverage/aby_cover_bind.sv"
mkdir -p "$dir/data" "$dir/logs"
rm -f "$dir"/data/*.dat "$dir"/results.txt
touch "$dir/results.txt"

# The top-level simulators take longest to build, so they go first
if [ -n "$tops" ]; then
  for b in $builds; do
    (
      make --no-print-directory -f dv/top.mk prepare BUILD=$b BUILD_DIR="$dir/top" \
        TOP_TESTS="$tops" > "$dir/logs/prepare_$b.log" 2>&1 &&
      make --no-print-directory -f dv/top.mk sim BUILD=$b BUILD_DIR="$dir/top" JOBS=1 \
        SIM_EXTRA="$COV_FLAGS" > "$dir/logs/sim_$b.log" 2>&1 ||
      echo "FAIL top-level simulator ($b) does not build" >> "$dir/results.txt"
    ) &
  done
  wait
fi

# Top-level runs and unit testbenches share one queue
{
  for t in $tops; do
    for b in $builds; do echo "top $b $t"; done
  done
  for t in $units; do
    for b in $builds; do echo "unit $b $t"; done
  done
} | xargs -P "$jobs" -n 3 sh dv/coverage/run_one.sh

sort -k3 "$dir/results.txt"
status=0
grep -q "^FAIL" "$dir/results.txt" && status=1

# Merge and report
verilator_coverage --write "$dir/merged.dat" "$dir"/data/*.dat || exit 1
python3 dv/coverage/aby_coverage.py "$dir/merged.dat" dv/coverage/exclusions.txt \
  dv/coverage/cover_points.txt || status=1
exit $status
