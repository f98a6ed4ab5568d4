#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : ASAP7 synthesis and slow-corner timing
# =============================================================================
set -euo pipefail

build=${1:?build folder}
root=$(cd "$(dirname "$0")/.." && pwd)
export HWD_ROOT=$root
export DESIGN_NAME=${DESIGN_NAME:-hwd_dcoh}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
command -v sta >/dev/null || { echo "run_synth: sta not found" >&2; exit 1; }

mkdir -p "$build"
HWD_SYN_FILES=$(grep -v '^+incdir' "$root/rtl/hwd_dcoh.f" | envsubst | tr '\n' ' ')
export HWD_SYN_FILES

# synthesis
make -C "$FLOW_HOME" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build" \
  NUM_CORES="$(nproc)" synth > "$build/synth.log" 2>&1 || {
  tail -n 30 "$build/synth.log"
  echo "run_synth: synthesis failed, see $build/synth.log" >&2
  exit 1
}

netlist=$build/results/asap7/$DESIGN_NAME/base/1_2_yosys.v
[ -f "$netlist" ] || { echo "run_synth: no netlist" >&2; exit 1; }

# slow-corner timing
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
      $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
      $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz $lib_dir/fakeram7_256x256.lib
      $lib_dir/fakeregfile_128x64.lib $lib_dir/fakeregfile_64x64.lib"
HWD_STA_LIBS=$libs HWD_NETLIST=$netlist sta -no_init -exit "$root/syn/sta.tcl" > "$build/timing.rpt" 2>&1 || {
  tail -n 30 "$build/timing.rpt"
  echo "run_synth: timing run failed" >&2
  exit 1
}

# every section must be present and the netlist must link cleanly
fail=0
if grep -E "^Error|unknown cell|not found" "$build/timing.rpt"; then
  echo "run_synth: timing run reported errors" >&2
  fail=1
fi
for section in cells macros unconstrained "paths reg2reg" "paths in2reg" \
  "paths reg2out" "paths in2out" summary; do
  grep -qx "== $section" "$build/timing.rpt" || {
    echo "run_synth: report section '$section' is missing" >&2
    fail=1
  }
done
for line in "^cells " "^area " "^tns max" "^wns max" "^worst slack max" "Startpoint:"; do
  grep -q "$line" "$build/timing.rpt" || {
    echo "run_synth: no '$line' in the timing report" >&2
    fail=1
  }
done
[ $fail -eq 0 ] || exit 1

# summary
sed -n '/^== cells/,/^== unconstrained/p' "$build/timing.rpt" | grep -v '^== unconstrained'
sed -n '/^== summary/,$p' "$build/timing.rpt"
