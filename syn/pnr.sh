#!/bin/bash
# Place and route one top with the stock flow: pnr.sh WORK_DIR BUILD TOP
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "$1")
build=$2
top=$3
time_limit=${PNR_TIME_LIMIT:-5400}
memory_limit_gb=${PNR_MEMORY_GB:-14}
stages=${PNR_STAGES:-floorplan place cts grt route finish}

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
export FLOW_HOME TMPDIR=/tmp TERM=${TERM:-xterm}
run_dir=$work/$build/$top
status_file=$run_dir/pnr_status.txt
mkdir -p "$run_dir"
: >"$status_file"
start=$(date +%s)

note() {
  echo "$*" | tee -a "$status_file"
}

# Run one command in its own session. We stop it when the whole run passes
# its wall-clock limit or the session's resident memory passes its limit,
# and record the peak either way.
guarded() {
  local stage=$1
  shift
  setsid "$@" &
  local pid=$! peak_kb=0 reason=
  while kill -0 "$pid" 2>/dev/null; do
    local rss_kb
    rss_kb=$(ps -o rss= --sid "$pid" 2>/dev/null | awk '{ total += $1 } END { print total + 0 }')
    ((rss_kb > peak_kb)) && peak_kb=$rss_kb
    if ((rss_kb > memory_limit_gb * 1048576)); then
      reason="memory limit of $memory_limit_gb GB"
    elif (($(date +%s) - start > time_limit)); then
      reason="wall-clock limit of $time_limit s"
    fi
    if [ -n "$reason" ]; then
      kill -TERM -- "-$pid" 2>/dev/null
      sleep 10
      kill -KILL -- "-$pid" 2>/dev/null
      break
    fi
    sleep 5
  done
  wait "$pid"
  local result=$?
  local elapsed=$(($(date +%s) - start))
  local peak_gb
  peak_gb=$(awk -v kb="$peak_kb" 'BEGIN { printf "%.1f", kb / 1048576 }')
  if [ -n "$reason" ]; then
    note "STOP $stage: $reason, peak $peak_gb GB, $elapsed s"
    return 1
  elif [ "$result" -ne 0 ]; then
    note "FAIL $stage: exit $result, peak $peak_gb GB, $elapsed s"
    return 1
  fi
  note "DONE $stage: peak $peak_gb GB, $elapsed s"
}

note "pnr $top ($build): limits $time_limit s, $memory_limit_gb GB"

# Synthesis and its slow-corner timing, as make synth runs them
guarded synth "$root/syn/synth.sh" "$work" "$build" "$top" || exit 1

# Then the flow's own stages on the synthesized netlist, one target at a time
stopped=0
for stage in $stages; do
  guarded "$stage" make -C "$run_dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    BUILD="$build" SYN_TOP="$top" WORK_HOME="$run_dir" NUM_CORES="${NUM_CORES:-4}" \
    SCRIPTS_DIR="$run_dir/flow_scripts" "$stage" >>"$run_dir/pnr.log" 2>&1 ||
    { tail -n 20 "$run_dir/pnr.log"; stopped=1; break; }
done

# The table and its sign-off decide the exit status, and a stopped run also
# gets the figures it reached
python3 "$root/syn/pnr_table.py" "$run_dir/reports/asap7/${build}_$top/base" \
  "$run_dir/logs/asap7/${build}_$top/base" "$status_file" 2>&1 | tee "$run_dir/pnr_table.txt"
table=$?
((stopped)) && exit 1
exit "$table"
