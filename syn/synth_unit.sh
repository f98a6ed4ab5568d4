#!/usr/bin/env bash
# =============================================================================
# synth_unit.sh : one flow synthesis run with reuse
# =============================================================================
set -euo pipefail

# arguments: work folder, top module, then Name=Value parameters and the
# names of modules to keep as black boxes
work=${1:?work folder}
design=${2:?top module}
shift 2
mkdir -p "$work"
work=$(cd "$work" && pwd)
params=""
blackboxes=""
for arg in "$@"; do
  case $arg in
    *=*) params="$params ${arg%%=*} ${arg#*=}" ;;
    *)   blackboxes="$blackboxes $arg" ;;
  esac
done

root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
export HWD_ROOT=$root
export DESIGN_NAME=$design
export VERILOG_TOP_PARAMS=${params# }
export SYNTH_BLACKBOXES=${blackboxes# }
export VERILOG_DEFINES=${VERILOG_DEFINES:-}
# shellcheck source=units.sh
source "$root/syn/units.sh"
HWD_SYN_FILES=$(hwd_syn_files)
export HWD_SYN_FILES

# The top is flattened at once, because the hierarchy pass of the flow
# cannot size the unit black boxes.
flatten=()
[ -z "$SYNTH_BLACKBOXES" ] || flatten=(SYNTH_HIERARCHICAL=0)
netlist=$work/results/asap7/$design/base/1_2_yosys.v

# input key
# The netlist is reused only when the RTL it elaborates, the flow settings,
# these scripts, the parameters, the defines and the Yosys version are all
# unchanged. A unit elaborates only its own folder, the shared package, the
# common cells and the macros, so a change in another unit leaves its netlist
# in place.
home=$(dirname "$(grep -l "^module $design\b" "$root"/rtl/*/*.sv)")
[ -d "$home" ] || { echo "synth_unit: no source of module $design" >&2; exit 1; }
key_dirs=("$root/rtl")
[ -n "$SYNTH_BLACKBOXES" ] || key_dirs=("$root/rtl/pkg" "$root/rtl/common" "$root/rtl/macros" "$home")
key=$(
  {
    echo "$design|$VERILOG_TOP_PARAMS|$SYNTH_BLACKBOXES|$VERILOG_DEFINES"
    yosys -V
    cat "$root/rtl/hwd_dcoh.f"
    find "${key_dirs[@]}" -type f | sort | xargs cat
    cat "$root/syn/config.mk" "$root/syn/canonicalize.tcl" \
        "$root/syn/constraints.sdc" "$root/syn/synth_unit.sh" "$root/syn/units.sh"
  } | sha256sum | cut -d' ' -f1
)
if [ -f "$netlist" ] && [ "$(cat "$work/inputs.sha" 2>/dev/null)" = "$key" ]; then
  echo "synth_unit: $(basename "$work") reused ($(cat "$work/seconds") s)"
  exit 0
fi

# synthesis to the mapped netlist
rm -rf "$work"
mkdir -p "$work"
start=$(date +%s)
nice -n 10 make -C "$FLOW_HOME" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES=1 \
  "${flatten[@]}" "$netlist" > "$work/synth.log" 2>&1 || {
  tail -n 20 "$work/synth.log" >&2
  echo "synth_unit: $(basename "$work") failed, see $work/synth.log" >&2
  exit 1
}
[ -f "$netlist" ] || { echo "synth_unit: $(basename "$work") wrote no netlist" >&2; exit 1; }
echo $(( $(date +%s) - start )) > "$work/seconds"
echo "$key" > "$work/inputs.sha"
echo "synth_unit: $(basename "$work") done ($(cat "$work/seconds") s)"
