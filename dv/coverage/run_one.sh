#!/bin/sh
# One coverage run: run_one.sh unit|top BUILD TEST, with COV_DIR and COV_FLAGS set
kind=$1 b=$2 t=$3
dir=$COV_DIR
log="$dir/logs/${kind}_${b}_$t.log"
data="$(cd "$dir/data" && pwd)/${kind}_${b}_$t.dat"

if [ "$kind" = unit ]; then
  if [ -f dv/unit/$t/builds ] && ! grep -qw "$b" dv/unit/$t/builds; then exit 0; fi
  if make --no-print-directory unit BUILD="$b" TEST="$t" BUILD_DIR="$dir/unit" JOBS=1 \
       SIM_EXTRA="$COV_FLAGS" > "$log" 2>&1; then
    echo "PASS unit $t ($b)" >> "$dir/results.txt"
  else
    echo "FAIL unit $t ($b)" >> "$dir/results.txt"
  fi
  if [ -f "$dir/unit/$b/unit_$t/coverage.dat" ]; then
    cp "$dir/unit/$b/unit_$t/coverage.dat" "$data"
  fi
  exit 0
fi

# Top-level run with the case's own options
top="$dir/top/$b/top"
[ -x "$top/obj/Vtb_aby_sm" ] || exit 0
cfg="$top/cases/$t.cfg"
opts=
if [ -f "$cfg" ]; then
  only=$(sed -n 's/^builds[[:space:]]*//p' "$cfg")
  if [ -n "$only" ] && ! echo "$only" | grep -qw "$b"; then exit 0; fi
  opts=$(sed -n 's/^sim[[:space:]]*//p' "$cfg" | tr '\n' ' ')
fi
if (cd "$top" && timeout -k 10 1800 ./obj/Vtb_aby_sm +case="cases/$t.cfg" +elf="cases/$t.elf" \
      +name="$t" +seed=1 $opts +verilator+coverage+file+"$data") > "$log" 2>&1 &&
   grep -q "^PASS" "$log"; then
  echo "PASS top $t ($b)" >> "$dir/results.txt"
elif awk -v t="$t" -v b="$b" '!/^#/ && $1 == t && $2 == b { found = 1 } END { exit !found }' \
       dv/tests/known_failures.txt; then
  echo "XFAIL top $t ($b)" >> "$dir/results.txt"
else
  echo "FAIL top $t ($b)" >> "$dir/results.txt"
fi
