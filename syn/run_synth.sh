#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : ASAP7 synthesis and slow-corner timing
# =============================================================================
set -euo pipefail

build=${1:?build folder}
mkdir -p "$build"
build=$(cd "$build" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
export HWD_ROOT=$root
export DESIGN_NAME=${DESIGN_NAME:-hwd_dcoh}
jobs=${HWD_SYNTH_JOBS:-3}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
for tool in sta yosys python3; do
  command -v $tool >/dev/null || { echo "run_synth: $tool not found" >&2; exit 1; }
done

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macro_libs="$lib_dir/fakeram7_256x256.lib $lib_dir/fakeregfile_128x64.lib $lib_dir/fakeregfile_64x64.lib"
corner_libs() {
  echo "$lib_dir/asap7sc7p5t_AO_RVT_$1_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_INVBUF_RVT_$1_nldm_220122.lib.gz
        $lib_dir/asap7sc7p5t_OA_RVT_$1_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_$1_nldm_220123.lib
        $lib_dir/asap7sc7p5t_SIMPLE_RVT_$1_nldm_211120.lib.gz $macro_libs"
}
libs=$(corner_libs SS)
bc_libs=$(corner_libs FF)
export libs

# shellcheck source=units.sh
source "$root/syn/units.sh"

netlist_of() {
  echo "$1/results/asap7/$2/base/1_2_yosys.v"
}

start=$(date +%s)

# =============================================================================
# One unit
# =============================================================================

if [ "$DESIGN_NAME" != hwd_dcoh ]; then
  echo "$build/units/$DESIGN_NAME $DESIGN_NAME" > "$build/runs.txt"
  bash "$root/syn/synth_unit.sh" "$build/units/$DESIGN_NAME" "$DESIGN_NAME" | tee "$build/runs.log"
  netlists=$(netlist_of "$build/units/$DESIGN_NAME" "$DESIGN_NAME")
else

# =============================================================================
# Unit runs, longest first, then the top with the units as black boxes
# =============================================================================

  blackboxes=""
  copies=()
  for unit in $hwd_units; do
    module=${unit%%=*}
    blackboxes="$blackboxes $module"
    if [ "$module" = "$unit" ]; then
      copies+=("$module $module")
    else
      parameter=${unit#*=}
      word=${parameter%Id}
      for value in 0 1 2 3; do
        copies+=("${module}_${word,,}$value $module $parameter=$value")
      done
    fi
  done
  order="hwd_snoop_eng hwd_chan_ctrl hwd_axi_port hwd_data_array hwd_victim_buf hwd_trk_slice hwd_bank_pipe"
  {
    echo "$build/top hwd_dcoh$blackboxes"
    for module in $order; do
      for copy in "${copies[@]}"; do
        set -- $copy
        [ "$2" != "$module" ] || echo "$build/units/$copy"
      done
    done
  } > "$build/runs.txt"
  [ "$(wc -l < "$build/runs.txt")" -eq $(( ${#copies[@]} + 1 )) ] || {
    echo "run_synth: the run order leaves out a unit" >&2
    exit 1
  }
  xargs -P "$jobs" -L 1 bash "$root/syn/synth_unit.sh" < "$build/runs.txt" 2>&1 |
    tee "$build/runs.log" || {
    echo "run_synth: a synthesis run failed, see $build/runs.log" >&2
    exit 1
  }

  # Each unit netlist is flattened and takes the name of its copy, because
  # the submodule names of copies of one unit are the same.
  mkdir -p "$build/netlists"
  flatten() {
    local lib read="" rename="" copy
    copy=$(basename "$3" .v)
    for lib in $libs; do
      read="$read read_liberty -lib $lib;"
    done
    [ "$copy" = "$1" ] || rename="rename $1 $copy;"
    yosys -q -l "$3.log" -p "$read read_verilog $2; hierarchy -check -top $1;
      setattr -mod -unset keep_hierarchy; flatten; $rename write_verilog -noattr $3"
  }
  export -f flatten
  for copy in "${copies[@]}"; do
    set -- $copy
    echo "$2 $(netlist_of "$build/units/$1" "$2") $build/netlists/$1.v"
  done | nice -n 10 xargs -P "$jobs" -L 1 bash -c 'flatten "$@"' flatten || {
    echo "run_synth: flattening a unit netlist failed" >&2
    exit 1
  }

  # bind each unit instance of the top to the netlist of its copy
  python3 "$root/syn/rebind.py" "$(netlist_of "$build/top" hwd_dcoh)" "$build/netlists/hwd_dcoh.v" \
    $hwd_units > "$build/bindings.txt" || exit 1
  expected=$(for copy in "${copies[@]}"; do set -- $copy; echo "$1"; done | sort)
  [ "$(cut -d' ' -f1 "$build/bindings.txt" | sort)" = "$expected" ] || {
    echo "run_synth: the unit instances do not match the unit netlists" >&2
    exit 1
  }
  netlists="$build/netlists/hwd_dcoh.v"
  for copy in "${copies[@]}"; do
    set -- $copy
    netlists="$netlists $build/netlists/$1.v"
  done
fi

# =============================================================================
# Timing, setup at WC and hold at WC and BC
# =============================================================================

synth_done=$(date +%s)
HWD_STA_LIBS=$libs HWD_STA_BC_LIBS=$bc_libs HWD_NETLISTS=$netlists nice -n 10 sta -no_init -exit "$root/syn/sta.tcl" \
  > "$build/timing.rpt" 2>&1 || {
  tail -n 30 "$build/timing.rpt"
  echo "run_synth: timing run failed" >&2
  exit 1
}

# every section must be present and the netlist must link cleanly
fail=0
# Warning 1111 is left out, because the BC simple cell library splits the
# arcs of a few XOR and half adder cells differently from the WC library.
if grep -E "^Error|unknown cell|not found|black box" "$build/timing.rpt" | grep -v "^Warning 1111"; then
  echo "run_synth: timing run reported errors" >&2
  fail=1
fi
for section in cells macros units unconstrained "paths reg2reg" "paths in2reg" \
  "paths reg2out" "paths in2out" "paths recovery" violations "crossings reg2reg" hold \
  "hold paths" summary; do
  grep -qx "== $section" "$build/timing.rpt" || {
    echo "run_synth: report section '$section' is missing" >&2
    fail=1
  }
done
for line in "^cells " "^area " "^unbound cells  *0$" "^violating paths listed " \
  "^crossing paths listed " "^hold violations listed " "^BC  *reg2reg  *[0-9]" \
  "^BC  *removal  *[0-9]" "^tns max" "^wns max" "^worst slack max" "^worst slack min" "Startpoint:"; do
  grep -q "$line" "$build/timing.rpt" || {
    echo "run_synth: no '$line' in the timing report" >&2
    fail=1
  }
done
[ $fail -eq 0 ] || exit 1

# summary
sed -n '/^== cells/,/^== unconstrained/p' "$build/timing.rpt" | grep -v '^== unconstrained'
sed -n '/^== violations/,/^violating paths listed/p' "$build/timing.rpt"
sed -n '/^== crossings/,/^crossing paths listed/p' "$build/timing.rpt"
sed -n '/^== hold$/,/^hold violations listed/p' "$build/timing.rpt"
sed -n '/^== summary/,$p' "$build/timing.rpt"
echo "== synthesis runs"
printf "%-24s %8s %10s %s\n" run "time (s)" "peak (MB)" reused
while read -r work design rest; do
  peak=$(grep -ho "Peak memory: [0-9]*" "$work"/logs/asap7/"$design"/base/1_*.log |
    awk '{print $3}' | sort -n | tail -n 1)
  reused=no
  grep -q "^synth_unit: $(basename "$work") reused" "$build/runs.log" && reused=yes
  printf "%-24s %8d %10d %s\n" "$(basename "$work")" "$(cat "$work/seconds")" \
    $(( peak / 1024 )) $reused
done < "$build/runs.txt"
echo "this run: synthesis $(( synth_done - start )) s, timing $(( $(date +%s) - synth_done )) s"
