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

# OpenROAD by default. STA_ENGINE=opensta times with OpenSTA alone, which keeps
# no database and fits netlists that OpenROAD cannot time here. Either runs
# under a memory guard of STA_MEMORY_GB, and the log keeps the stage reached
# and the peak.
case "${STA_ENGINE:-openroad}" in
  openroad) engine=(openroad -exit -no_init) ;;
  opensta) engine=(sta -no_init -no_splash -exit) ;;
  *) echo "FAIL timing $top ($build): STA_ENGINE is openroad or opensta"; exit 1 ;;
esac
memory_limit_kb=$((${STA_MEMORY_GB:-20} * 1048576))
(cd "$run_dir" && NETLIST=$results/1_2_yosys.v SDC=$root/syn/constraints.sdc \
  CROSSINGS=$root/syn/crossings.txt BUILD=$build SYN_TOP=$top WC_LIBS="$libs" REPORT=$run_dir/timing.rpt \
  exec setsid "${engine[@]}" "$root/syn/sta.tcl" >"$run_dir/sta.log" 2>&1) &
pid=$!
peak_kb=0
stopped=
start=$(date +%s)
while kill -0 "$pid" 2>/dev/null; do
  rss_kb=$( (ps -o rss= --sid "$pid" 2>/dev/null || true) | awk '{ total += $1 } END { print total + 0 }')
  ((rss_kb > peak_kb)) && peak_kb=$rss_kb
  if ((rss_kb > memory_limit_kb)); then
    stopped=yes
    kill -TERM -- "-$pid" 2>/dev/null
    sleep 5
    kill -KILL -- "-$pid" 2>/dev/null
    break
  fi
  sleep 2
done
result=0
wait "$pid" || result=$?
usage="$((peak_kb / 1024)) MB peak, $(($(date +%s) - start)) s"
echo "timing $top ($build) with ${engine[0]}: $usage" | tee -a "$run_dir/sta.log"
if [ -n "$stopped" ]; then
  echo "FAIL timing $top ($build): stopped at the memory guard of ${STA_MEMORY_GB:-20} GB after $(grep '^stage' "$run_dir/sta.log" | tail -n 1)"
  exit 1
elif [ "$result" -ne 0 ] || [ ! -f "$run_dir/timing.rpt" ]; then
  tail -n 30 "$run_dir/sta.log"
  echo "FAIL timing $top ($build)"
  exit 1
fi
grep -A6 '^=== summary' "$run_dir/timing.rpt"
