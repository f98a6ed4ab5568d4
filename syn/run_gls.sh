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

# Passes only on the testbench's own pass line with no failure line, after
# a simulator that ended by itself with exit code 0.
verdict() {
  local log=$1 seconds=$2 status=$3
  [ "$status" -ne 124 ] || fail "time-out after $seconds s, see $log"
  if grep -q "^GLS FAIL" "$log" || ! grep -q "^GLS PASS" "$log"; then
    tail -n 20 "$log"
    fail "$(grep -m 1 "^GLS FAIL" "$log" || echo "no pass line, see $log")"
  fi
  [ "$status" -eq 0 ] || fail "the simulator exited with code $status, see $log"
  grep "^GLS" "$log"
  echo "run_gls: simulation took $seconds s"
}

# Every simulation ends at the wall-clock limit (HWD_GLS_TIMEOUT, default
# 3600 s), which counts as a failure.
timeout_s=${HWD_GLS_TIMEOUT:-3600}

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
  status=0
  timeout "$timeout_s" "$build/obj/Vhwd_gls_tb" > "$build/sim.log" 2>&1 || status=$?
  verdict "$build/sim.log" $(( $(date +%s) - start )) $status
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

# shellcheck source=units.sh
source "$root/syn/units.sh"

# Each Icarus compile and run is capped in memory (HWD_GLS_MEM_GB, default 6),
# so that a machine too small for a netlist ends the run and not others.
memory_kb=$(( ${HWD_GLS_MEM_GB:-6} * 1024 * 1024 ))

# arguments: work folder, testbench top, then the sources
icarus_run() {
  local work=$1 top=$2 start status=0
  shift 2
  mkdir -p "$work"
  start=$(date +%s)
  ( ulimit -v $memory_kb
    iverilog -g2012 -s "$top" -o "$work/sim.vvp" "$@" ) > "$work/compile.log" 2>&1 || {
    grep -v "sorry: ifnone" "$work/compile.log" | tail -n 20
    fail "Icarus could not compile $top, see $work/compile.log"
  }
  echo "run_gls: Icarus compile took $(( $(date +%s) - start )) s"
  start=$(date +%s)
  ( ulimit -v $memory_kb
    timeout "$timeout_s" vvp -n "$work/sim.vvp" ) > "$work/sim.log" 2>&1 || status=$?
  verdict "$work/sim.log" $(( $(date +%s) - start )) $status
}

small_synth() {
  VERILOG_DEFINES=-DHWD_SMALL bash "$root/syn/synth_unit.sh" "$@"
}

# Copy 0 of a unit is synthesized at the small size in its own work folder,
# whose input key keeps a netlist only while its sources are unchanged. The
# path is left in netlist.
unit_netlist() {
  local unit=$1 entry params=() work=$build/units/$1
  for entry in $hwd_units; do
    [ "${entry%%=*}" = "$unit" ] || continue
    [ "$entry" = "$unit" ] || params=("${entry#*=}=0")
    small_synth "$work" "$unit" "${params[@]}" || fail "synthesis of $unit failed"
    netlist=$work/results/asap7/$unit/base/1_2_yosys.v
    [ -s "$netlist" ] || fail "no netlist of $unit"
    echo "run_gls: $unit${params[0]:+ (${params[0]})} netlist $netlist," \
      "inputs $(cut -c 1-16 "$work/inputs.sha")"
    return 0
  done
  fail "$unit is not in the unit list"
}

# =============================================================================
# Reset check of every unit netlist
# =============================================================================

# The testbench of each unit starts from X, holds every input at 0 through
# reset and checks every control output bit. HWD_GLS_UNITS selects units of
# the list by name.
units=${HWD_GLS_UNITS:-$(for entry in $hwd_units; do echo "${entry%%=*}"; done)}
for unit in $units; do
  unit_netlist "$unit"
  mkdir -p "$build/reset/$unit"
  python3 "$root/dv/gls/unit_tb.py" "$netlist" "$unit" "$build/reset/$unit/tb.sv" ||
    fail "no testbench for $unit"
  icarus_run "$build/reset/$unit" hwd_gls_unit_tb "$build/reset/$unit/tb.sv" "$netlist" \
    $models "$cells/empty.v"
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
#
# coh_random prints no count of evictions, so three directed tests that
# evict lines and snoop them in the victim buffer are run as well.
swap=${HWD_GLS_SWAP:-"hwd_snoop_eng hwd_victim_buf"}
top_tests=${HWD_GLS_TESTS:-"read_miss_hit coh_random evict_dirty race_victim_snoop race_t2_victim"}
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

# Cell models, with the library's sequential cells replaced for Verilator
seq_models=$(printf '%s\n' $models | grep '_SEQ_') || fail "no sequential cell models in $cells"
[ "$(echo "$seq_models" | wc -l)" -eq 1 ] || fail "more than one sequential cell file in $cells"
printf '%s\n' $models | grep -v '_SEQ_' >> "$top/rtl/hwd_dcoh.f.in"
printf '%s\n' "$root/dv/gls/hwd_gls_seq_cells.v" "$cells/empty.v" >> "$top/rtl/hwd_dcoh.f.in"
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

start=$(date +%s)
small_synth "$build/synth" hwd_dcoh || fail "synthesis failed"
netlist=$build/synth/results/asap7/hwd_dcoh/base/1_2_yosys.v
[ -s "$netlist" ] || fail "no netlist at $netlist"
echo "run_gls: hwd_dcoh netlist $netlist, inputs $(cut -c 1-16 "$build/synth/inputs.sha")"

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

icarus_run "$build/block" hwd_gls_tb "$tb" "$netlist" "${macro_models[@]}" $models "$cells/empty.v"
