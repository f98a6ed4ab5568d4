# =============================================================================
# pnr_figures.tcl : per-corner slack and routing figures of the final layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set figures [open $::env(REPORTS_DIR)/7_figures.txt w]

# slack of each corner
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    puts $figures [format "slack %s %s worst %.1f total %.1f" $corner $check \
      [worst_slack -$check -scene $corner] \
      [total_negative_slack -$check -scene $corner]]
  }
}

# recovery and removal at the asynchronous set and reset pins
set async [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach check {max min} name {recovery removal} {
    set worst [find_timing_paths -path_delay $check -scenes $corner -to $async \
      -group_path_count 1]
    if {[llength $worst] == 0} {
      puts $figures "reset $corner $name none"
      continue
    }
    set slack [get_property $worst slack]
    set failing [find_timing_paths -path_delay $check -scenes $corner -to $async \
      -group_path_count 100000000 -endpoint_path_count 1 -slack_max 0.0]
    puts $figures [format "reset %s %s worst %.1f failing %d" $corner $name $slack \
      [llength $failing]]
  }
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set signal 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "nets $signal unrouted $unrouted"

# logic cells, macros and their area
set cells 0
set macros 0
set area 0.0
set micron [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type ne "CORE" && $type ne "BLOCK"} {
    continue
  }
  if {$type eq "BLOCK"} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $micron / $micron}]
puts $figures [format "cells %d macros %d area %.1f core %.1f" $cells $macros $area $core_area]
close $figures
