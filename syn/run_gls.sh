#!/usr/bin/env bash
# =============================================================================
# run_gls.sh : gate-level simulation of the small configuration
# =============================================================================
set -euo pipefail

# The default run synthesizes the small configuration and simulates its
# netlist in Icarus Verilog. With --rtl the same testbench runs on the RTL in
# Verilator instead, which is a check of the testbench and not of the gates.
mode=netlist
if [ "${1:-}" = --rtl ]; then
  mode=rtl
  shift
fi
build=${1:?build folder}
mkdir -p "$build"
build=$(cd "$build" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
export HWD_ROOT=$root
tb=$root/dv/gls/hwd_gls_tb.sv

fail() {
  echo "GLS FAIL: $*"
  exit 1
}

# Passes only on the testbench's own pass line with no failure line.
verdict() {
  local log=$1 seconds=$2
  if grep -q "^GLS FAIL" "$log" || ! grep -q "^GLS PASS" "$log"; then
    tail -n 20 "$log"
    fail "$(grep -m 1 "^GLS FAIL" "$log" || echo "no pass line, see $log")"
  fi
  grep "^GLS" "$log"
  echo "run_gls: simulation took $seconds s"
}

# =============================================================================
# Testbench on the RTL
# =============================================================================

if [ $mode = rtl ]; then
  command -v verilator >/dev/null || fail "verilator not found"
  start=$(date +%s)
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -DHWD_SMALL --timescale 1ns/1ps --top-module hwd_gls_tb \
    -Mdir "$build/obj" -o Vhwd_gls_tb -j "${HWD_BUILD_JOBS:-2}" -CFLAGS -O0 \
    -f "$root/rtl/macros.f" -f "$root/rtl/hwd_dcoh.f" "$tb" \
    > "$build/build.log" 2>&1 || {
    tail -n 30 "$build/build.log"
    fail "the Verilator build failed, see $build/build.log"
  }
  echo "run_gls: testbench built in $(( $(date +%s) - start )) s"
  start=$(date +%s)
  "$build/obj/Vhwd_gls_tb" > "$build/sim.log" 2>&1 || true
  verdict "$build/sim.log" $(( $(date +%s) - start ))
  exit 0
fi

# =============================================================================
# Synthesis of the small configuration
# =============================================================================

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME must name the OpenROAD flow scripts"
for tool in yosys iverilog vvp; do
  command -v $tool >/dev/null || fail "$tool not found"
done
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=$(ls "$cells"/*RVT*.v 2>/dev/null) || fail "no cell models in $cells"
[ -f "$cells/empty.v" ] || fail "no $cells/empty.v"

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
      $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
      $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz $lib_dir/fakeram7_256x256.lib
      $lib_dir/fakeregfile_128x64.lib $lib_dir/fakeregfile_64x64.lib"

# The work folder holds only this configuration, so its reuse key, which
# leaves out the define, still names the right netlist.
start=$(date +%s)
VERILOG_DEFINES=-DHWD_SMALL bash "$root/syn/synth_unit.sh" "$build/synth" hwd_dcoh ||
  fail "synthesis failed"
netlist=$build/synth/results/asap7/hwd_dcoh/base/1_2_yosys.v
[ -s "$netlist" ] || fail "no netlist at $netlist"

# one flat netlist of standard cells
read_libs=""
for lib in $libs; do
  read_libs="$read_libs read_liberty -lib $lib;"
done
rm -f "$build/hwd_dcoh_flat.v"
yosys -q -l "$build/flatten.log" -p "$read_libs read_verilog $netlist;
  hierarchy -check -top hwd_dcoh; setattr -mod -unset keep_hierarchy; flatten;
  tee -q -o $build/stat.txt stat; write_verilog -noattr $build/hwd_dcoh_flat.v" ||
  fail "flattening the netlist failed, see $build/flatten.log"
flat=$build/hwd_dcoh_flat.v
[ -s "$flat" ] || fail "no flat netlist"
cell_count=$(awk '/cells$/ && $1 ~ /^[0-9]+$/ { print $1; exit }' "$build/stat.txt")
[ -n "$cell_count" ] || fail "no cell count in $build/stat.txt"
echo "run_gls: netlist of $cell_count cells, synthesis and flattening took $(( $(date +%s) - start )) s"

# Macros, if any, are simulated with the project's models.
macro_models=()
for macro in fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64; do
  if grep -q "^ *$macro " "$flat"; then
    macro_models+=("$root/rtl/macros/$macro.sv")
  fi
done
echo "run_gls: ${#macro_models[@]} macro types in the netlist"

# =============================================================================
# Icarus run
# =============================================================================

start=$(date +%s)
iverilog -g2012 -s hwd_gls_tb -o "$build/gls.vvp" "$tb" "$flat" "${macro_models[@]}" \
  $models "$cells/empty.v" > "$build/compile.log" 2>&1 || {
  grep -v "sorry: ifnone" "$build/compile.log" | tail -n 20
  fail "Icarus could not compile the netlist, see $build/compile.log"
}
echo "run_gls: Icarus compile took $(( $(date +%s) - start )) s"
start=$(date +%s)
vvp -n "$build/gls.vvp" > "$build/sim.log" 2>&1 || true
verdict "$build/sim.log" $(( $(date +%s) - start ))
