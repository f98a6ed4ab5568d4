#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : unit layouts of the small size configuration
# =============================================================================
set -euo pipefail

build=${1:?build folder}
mkdir -p "$build"
build=$(cd "$build" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
for tool in openroad yosys python3; do
  command -v $tool >/dev/null || { echo "run_pnr: $tool not found" >&2; exit 1; }
done

export HWD_ROOT=$root
export VERILOG_DEFINES=-DHWD_SMALL
# shellcheck source=units.sh
source "$root/syn/units.sh"
HWD_SYN_FILES=$(hwd_syn_files)
export HWD_SYN_FILES

# HWD_PNR_UNITS, when set, keeps only the units it names
if [ -n "${HWD_PNR_UNITS:-}" ]; then
  kept=""
  for entry in $hwd_units; do
    for name in $HWD_PNR_UNITS; do
      [ "${entry%%=*}" != "$name" ] || kept="$kept $entry"
    done
  done
  [ "$(echo $kept | wc -w)" -eq "$(echo $HWD_PNR_UNITS | wc -w)" ] || {
    echo "run_pnr: HWD_PNR_UNITS names a unit that is not in the list" >&2
    exit 1
  }
  hwd_units=$kept
fi

# =============================================================================
# One unit
# =============================================================================

# Copy 0 is laid out for the units that the top instantiates per bank or port.
layout() {
  local unit=${1%%=*} params=""
  [ "$1" = "$unit" ] || params="${1#*=} 0"
  local work=$build/$unit start=$(date +%s)
  local flow=(make -C "$FLOW_HOME" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
              DESIGN_NAME="$unit" WORK_HOME="$work" SYNTH_HIERARCHICAL=0)
  mkdir -p "$work"
  if ! VERILOG_TOP_PARAMS="$params" "${flow[@]}" NUM_CORES="${HWD_PNR_CORES:-3}" \
         > "$work/flow.log" 2>&1; then
    echo "run_pnr: $unit flow failed after $(( $(date +%s) - start )) s, see $work/flow.log"
    return 1
  fi
  if ! "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_figures.tcl" RUN_LOG_NAME_STEM=7_figures \
         > "$work/figures.log" 2>&1; then
    echo "run_pnr: $unit figures failed, see $work/figures.log"
    return 1
  fi
  echo "run_pnr: $unit laid out in $(( $(date +%s) - start )) s"
}
export -f layout
export build root

# =============================================================================
# All units, then the figures of each
# =============================================================================

printf '%s\n' $hwd_units | xargs -P "${HWD_PNR_RUNS:-2}" -I{} bash -c 'layout {}' || true
status=0
for entry in $hwd_units; do
  unit=${entry%%=*}
  echo "== $unit"
  python3 "$root/syn/pnr_report.py" "$build/$unit/logs/asap7/$unit/base" \
    "$build/$unit/reports/asap7/$unit/base" || status=1
done
exit $status
