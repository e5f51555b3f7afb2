#!/bin/bash
# Synthesize and time one top: synth.sh WORK_DIR BUILD TOP
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "$1")
build=$2
top=$3

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
export FLOW_HOME TMPDIR=/tmp TERM=${TERM:-xterm}
run_dir=$work/$build/$top
mkdir -p "$run_dir"
rm -f "$run_dir/timing.rpt"

# The flow's scripts, with syn/abc_fast.script standing in for its ABC area script
scripts=$run_dir/flow_scripts
mkdir -p "$scripts"
for file in "$FLOW_HOME"/scripts/*; do
  ln -sfn "$file" "$scripts/"
done
ln -sfn "$root/syn/abc_fast.script" "$scripts/abc_area.script"

# Synthesis step of the stock flow. SYN_REUSE=1 takes the netlist of an earlier
# run as it is, to time it again.
results=$run_dir/results/asap7/${build}_$top/base
if [ "${SYN_REUSE:-0}" = 1 ] && [ -f "$results/1_2_yosys.v" ]; then
  echo "synth $top ($build): netlist of the earlier run reused"
else
  make -C "$run_dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    BUILD="$build" SYN_TOP="$top" WORK_HOME="$run_dir" NUM_CORES="${NUM_CORES:-2}" \
    SCRIPTS_DIR="$scripts" synth >"$run_dir/synth.log" 2>&1 ||
    { tail -n 30 "$run_dir/synth.log"; echo "FAIL synth $top ($build)"; exit 1; }
fi
python3 "$root/syn/check_memories.py" "$results/mem.json"
cp "$run_dir/reports/asap7/${build}_$top/base/synth_stat.txt" "$run_dir/synth_stat.txt"

# A netlist wanted only for gate-level simulation skips the timing run
[ "${SYN_TIMING:-1}" != 0 ] || exit 0

# Slow-corner libraries as the flow lists them
platform=$FLOW_HOME/platforms/asap7
libs=$(make -s -C "$run_dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  BUILD="$build" SYN_TOP="$top" WORK_HOME="$run_dir" SCRIPTS_DIR="$scripts" print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: *//')
[ -n "$libs" ] || { echo "FAIL synth $top ($build): no slow-corner libraries"; exit 1; }

(cd "$run_dir" && NETLIST=$results/1_2_yosys.v SDC=$root/syn/constraints.sdc BUILD=$build \
  SYN_TOP=$top WC_LIBS="$libs" REPORT=$run_dir/timing.rpt \
  openroad -exit -no_init "$root/syn/sta.tcl" >"$run_dir/sta.log" 2>&1) ||
  { tail -n 30 "$run_dir/sta.log"; echo "FAIL timing $top ($build)"; exit 1; }
grep -A6 '^=== summary' "$run_dir/timing.rpt"
