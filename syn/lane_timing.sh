#!/bin/bash
# Slow-corner timing of the FP lane modules: lane_timing.sh OUT_DIR [fma] [misc] [sfu]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build_dir=$(realpath -m "${1:-build/lane_timing}")
shift || true
if [ $# -eq 0 ]; then
  set -- fma misc sfu
fi

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
export FLOW_HOME TMPDIR=/tmp TERM=${TERM:-xterm}
export INPUT_DELAY=${INPUT_DELAY:-300}
export ABC_MODE=${ABC_MODE:-speed}

# Uncompressed slow-corner RVT libraries
lib_dir=/tmp/aby_asap7_ss
mkdir -p "$lib_dir"
libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  lib="$lib_dir/asap7sc7p5t_$name.lib"
  [ -f "$lib" ] || gunzip -c "$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_$name.lib.gz" >"$lib"
  libs+=("$lib")
done
libs+=("$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
export LIBS="${libs[*]}"

common="$root/rtl/cfg/large/aby_cfg_pkg.sv $root/rtl/common/aby_pkg.sv $root/rtl/fpu/aby_fpu_pkg.sv"
for unit in "$@"; do
  case "$unit" in
    fma) TOP=aby_fpu_fma SOURCES="$common $root/rtl/fpu/aby_fpu_fma.sv" ;;
    misc) TOP=aby_fpu_misc SOURCES="$common $root/rtl/fpu/aby_fpu_misc.sv" ;;
    sfu)
      TOP=aby_fpu_sfu_lane
      SOURCES="$common $root/rtl/fpu/aby_fpu_sfu_rom.sv $root/rtl/fpu/aby_fpu_sfu_lane.sv"
      ;;
    *)
      echo "unknown unit $unit" >&2
      exit 1
      ;;
  esac
  export TOP SOURCES OUT_DIR="$build_dir/$unit"
  mkdir -p "$OUT_DIR"
  (cd "$OUT_DIR" && yosys -q -l synth.log -c "$root/syn/lane_synth.tcl")
  (cd "$OUT_DIR" && openroad -exit -no_init "$root/syn/lane_timing.tcl" >timing.log 2>&1) ||
    { tail -n 30 "$OUT_DIR/timing.log"; exit 1; }
  echo "== $unit ($ABC_MODE)"
  sed -n '/=== before buffering/,$p' "$OUT_DIR/timing.log" | grep -v -E '^\s*$'
done
