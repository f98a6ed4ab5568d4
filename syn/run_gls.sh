#!/usr/bin/env bash
# =============================================================================
# run_gls.sh : gate-level simulation of the small configuration
# =============================================================================
set -euo pipefail

# The default run checks the reset of every unit netlist of the small
# configuration in Icarus Verilog and runs top-level tests in Verilator with
# some units swapped for their netlists. With HWD_GLS_TOP=1 it also runs the
# directed test on the netlist of the whole block. With --rtl the directed
# test runs on the RTL in Verilator instead, which checks the testbench and
# not the gates.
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
# Tools and cell models
# =============================================================================

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME must name the OpenROAD flow scripts"
for tool in yosys iverilog vvp python3; do
  command -v $tool >/dev/null || fail "$tool not found"
done
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=$(ls "$cells"/*RVT*.v 2>/dev/null) || fail "no cell models in $cells"
[ -f "$cells/empty.v" ] || fail "no $cells/empty.v"

# Every Icarus compile and run is capped in memory (HWD_GLS_MEM_GB, default 6),
# so that a machine too small for a netlist ends the run and not others.
memory_kb=$(( ${HWD_GLS_MEM_GB:-6} * 1024 * 1024 ))
small_synth() {
  VERILOG_DEFINES=-DHWD_SMALL bash "$root/syn/synth_unit.sh" "$@"
}

# Each unit is synthesized in the small configuration, or its netlist is
# taken from the make pnr build folder (HWD_PNR_BUILD) when that holds one.
# The path is left in netlist.
unit_netlist() {
  local unit=$1
  shift
  netlist=${HWD_PNR_BUILD:-$build/none}/$unit/results/asap7/$unit/base/1_2_yosys.v
  if [ ! -s "$netlist" ]; then
    small_synth "$build/units/$unit" "$unit" "$@" || fail "synthesis of $unit failed"
    netlist=$build/units/$unit/results/asap7/$unit/base/1_2_yosys.v
    [ -s "$netlist" ] || fail "no netlist of $unit"
  fi
}

# =============================================================================
# Reset check of every unit netlist
# =============================================================================

# The testbench of each unit starts from X, holds every input at 0 through
# reset and checks every control output bit.
units=${HWD_GLS_UNITS:-"hwd_trk_slice:BankId=0 hwd_bank_pipe:BankId=0 hwd_snoop_eng hwd_victim_buf
  hwd_chan_ctrl hwd_axi_port:PortId=0 hwd_data_array:BankId=0"}
for entry in $units; do
  unit=${entry%%:*}
  params=()
  [ "$entry" = "$unit" ] || params=("${entry#*:}")
  unit_netlist "$unit" "${params[@]}"
  echo "run_gls: $unit netlist $netlist"
  mkdir -p "$build/reset/$unit"
  python3 "$root/dv/gls/unit_tb.py" "$netlist" "$unit" "$build/reset/$unit/tb.sv" ||
    fail "no testbench for $unit"
  start=$(date +%s)
  ( ulimit -v $memory_kb
    iverilog -g2012 -s hwd_gls_unit_tb -o "$build/reset/$unit/tb.vvp" "$build/reset/$unit/tb.sv" \
      "$netlist" $models "$cells/empty.v" ) > "$build/reset/$unit/compile.log" 2>&1 ||
    fail "Icarus could not compile $unit, see $build/reset/$unit/compile.log"
  ( ulimit -v $memory_kb
    vvp -n "$build/reset/$unit/tb.vvp" ) > "$build/reset/$unit/sim.log" 2>&1 || true
  verdict "$build/reset/$unit/sim.log" $(( $(date +%s) - start ))
done

# =============================================================================
# Top-level tests with unit netlists
# =============================================================================

# The top-level testbench is built in Verilator at the small size with the
# units of HWD_GLS_SWAP replaced by their netlists and the cell models. Only
# units with one instance are swapped, because a netlist holds the parameters
# of a single copy. The file lists are generated under the build folder and
# handed to the testbench script as its HWD_ROOT.
#
# hwd_chan_ctrl is left out of the default list because the H2D credit
# assertions of hwd_dcoh and the cover module of the testbench read signals
# inside it by hierarchical name, and a flat netlist has none of them.
swap=${HWD_GLS_SWAP:-"hwd_snoop_eng hwd_victim_buf"}
top_tests=${HWD_GLS_TESTS:-"read_miss_hit coh_random"}
top=$build/top/root
rm -rf "$build/top"
mkdir -p "$top/rtl"
sed "s|\${HWD_ROOT}|$root|g" "$root/rtl/macros.f" > "$top/rtl/macros.f"
sed "s|\${HWD_ROOT}|$root|g" "$root/rtl/hwd_dcoh.f" > "$top/rtl/hwd_dcoh.f.in"

for unit in $swap; do
  grep -q "/$unit\.sv$" "$top/rtl/hwd_dcoh.f.in" || fail "$unit is not in the file list"
  grep -v "/$unit\.sv$" "$top/rtl/hwd_dcoh.f.in" > "$top/rtl/hwd_dcoh.f.tmp"
  mv "$top/rtl/hwd_dcoh.f.tmp" "$top/rtl/hwd_dcoh.f.in"
  unit_netlist "$unit"
  echo "run_gls: top level uses the $unit netlist $netlist"
  echo "$netlist" >> "$top/rtl/hwd_dcoh.f.in"
done

# Cell models
printf '%s\n' $models "$cells/empty.v" >> "$top/rtl/hwd_dcoh.f.in"
mv "$top/rtl/hwd_dcoh.f.in" "$top/rtl/hwd_dcoh.f"

# Build and run
status=0
# shellcheck disable=SC2086
HWD_ROOT=$top HWD_TEST_DEFINES="+define+HWD_SMALL ${HWD_TEST_DEFINES:-}" \
  bash "$root/dv/run_tests.sh" "$build/top/test" $top_tests > "$build/top/summary.log" 2>&1 ||
  status=$?
cat "$build/top/summary.log"
echo "run_gls: units swapped at the top level: $swap"

# Every test must pass unless dv/gls/known_issues.txt lists it with a
# reason. A known issue of the RTL test list still fails here.
summary=$build/top/summary.log
grep -q "^testbench built in" "$summary" || fail "the top-level testbench build failed, see $summary"
grep -qE "^[0-9]+ passed, [0-9]+ failed$" "$summary" || fail "no test summary in $summary"
blocking=0
for name in $top_tests; do
  grep -qE "^(PASS|FAIL)  $name " "$summary" || fail "no result of $name in $summary"
done
while read -r verdict name _; do
  [ "$verdict" = FAIL ] || continue
  if grep -q "^$name " "$root/dv/gls/known_issues.txt"; then
    echo "run_gls: $name fails on the netlists, a known issue"
  else
    blocking=$((blocking + 1))
  fi
done < "$summary"
[ "$blocking" -eq 0 ] || fail "$blocking top-level tests failed on the unit netlists, see $summary"
if [ "$status" -ne 0 ] && ! grep -q "^FAIL" "$summary"; then
  fail "the top-level test script failed, see $summary"
fi

# =============================================================================
# Directed test of the whole block
# =============================================================================

# The netlist of the whole block is 1.4 million cells, and its Icarus compile
# needs more memory than the cap, so it runs only with HWD_GLS_TOP=1.
if [ "${HWD_GLS_TOP:-0}" != 1 ]; then
  echo "run_gls: the directed test of the whole block was not run (HWD_GLS_TOP=1 runs it)"
  exit 0
fi

# The work folder holds only this configuration, so its reuse key, which
# leaves out the define, still names the right netlist.
start=$(date +%s)
small_synth "$build/synth" hwd_dcoh || fail "synthesis failed"
netlist=$build/synth/results/asap7/hwd_dcoh/base/1_2_yosys.v
[ -s "$netlist" ] || fail "no netlist at $netlist"

# The netlist is simulated as written, one file of standard cell modules
# that Icarus elaborates into one flat design. Flattening it in Yosys first
# took more than 11 GB for the 180 MB file.
stat=$build/synth/reports/asap7/hwd_dcoh/base/synth_stat.txt
cell_count=$(awk '$3 == "hwd_dcoh" && $1 ~ /^[0-9]+$/ { print $1 }' "$stat" 2>/dev/null)
[ -n "$cell_count" ] || fail "no cell count of hwd_dcoh in $stat"
echo "run_gls: netlist of $cell_count cells, synthesis took $(( $(date +%s) - start )) s"

# Macros, if any, are simulated with the project's models.
macro_models=()
for macro in fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64; do
  if grep -q "^ *$macro " "$netlist"; then
    macro_models+=("$root/rtl/macros/$macro.sv")
  fi
done
echo "run_gls: ${#macro_models[@]} macro types in the netlist"

# =============================================================================
# Icarus run
# =============================================================================

start=$(date +%s)
( ulimit -v $memory_kb
  iverilog -g2012 -s hwd_gls_tb -o "$build/gls.vvp" "$tb" "$netlist" "${macro_models[@]}" \
    $models "$cells/empty.v" ) > "$build/compile.log" 2>&1 || {
  grep -v "sorry: ifnone" "$build/compile.log" | tail -n 20
  fail "Icarus could not compile the netlist, see $build/compile.log"
}
echo "run_gls: Icarus compile took $(( $(date +%s) - start )) s"
start=$(date +%s)
( ulimit -v $memory_kb
  vvp -n "$build/gls.vvp" ) > "$build/sim.log" 2>&1 || true
verdict "$build/sim.log" $(( $(date +%s) - start ))
