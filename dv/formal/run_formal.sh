#!/bin/sh
# Runs every proof task: run_formal.sh BUILD_DIR "sched:pool sched:issue ..." [TIMEOUT]
dir=$1 tasks=$2 limit=${3:-900}
mkdir -p "$dir"
sed "s#^#$(pwd)/#" dv/formal/formal.f > "$dir/files.f"
status=0
: > "$dir/summary.txt"
for item in $tasks; do
  proof=${item%%:*} task=${item#*:}
  cp dv/formal/$proof.sby dv/formal/ungate_clocks.tcl "$dir/"
  start=$(date +%s)
  (cd "$dir" && TMPDIR=/tmp timeout $limit sby -f $proof.sby $task > ${proof}_$task.log 2>&1)
  rc=$?
  took=$(( $(date +%s) - start ))
  result=$(sed -n "s/.*DONE (\([A-Z]*\).*/\1/p" "$dir/${proof}_$task.log" | tail -n 1)
  # A reach task passes when its bounded run meets the point (sby expects FAIL)
  case $task in
    reach*) goal=FAIL ;;
    *) goal=PASS ;;
  esac
  if [ $rc -eq 0 ] && [ "$result" = "$goal" ] && [ $goal = PASS ]; then
    line="PASS $proof $task [$took s]"
  elif [ $rc -eq 0 ] && [ "$result" = "$goal" ]; then
    step=$(sed -n "s/.*asserted in frame \([0-9]*\).*/\1/p" "$dir/${proof}_$task.log" | head -n 1)
    line="PASS $proof $task: reached at step ${step:-?} [$took s]"
  else
    line="FAIL $proof $task: ${result:-no result} [$took s]"
    grep -E "failed assertion|Assert failed|summary: engine" "$dir/${proof}_$task.log" | sed 's/^/  /'
    status=1
  fi
  echo "$line" | tee -a "$dir/summary.txt"
done
exit $status
