# =============================================================================
# sta.tcl : setup and hold timing of the synthesized netlists
# =============================================================================

# Setup is checked at the slow corner WC and hold at both corners.
define_corners WC BC
foreach lib $::env(HWD_STA_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(HWD_STA_BC_LIBS) {
  read_liberty -corner BC $lib
}
foreach netlist $::env(HWD_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(HWD_ROOT)/syn/constraints.sdc

# first level of the instance path, or the top itself
proc owner {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    return $::env(DESIGN_NAME)
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

# the same for a pin, whose last level is the pin name
proc pin_owner {name} {
  return [owner [string range $name 0 [expr {[string last / $name] - 1}]]]
}

# =============================================================================
# Cells, macros and area
# =============================================================================

# Every leaf cell must map to a liberty cell. A leaf without one is an
# unresolved black box, and the run fails on it.
set unbound     0
set cell_count  0
set area        0.0
set macro_count [dict create]
set unit_cells  [dict create]
set unit_area   [dict create]
set unit_macros [dict create]
foreach cell [get_cells -hier -filter "is_hierarchical == 0"] {
  set lib_cell [get_property $cell liberty_cell]
  set unit     [owner [get_full_name $cell]]
  if {$lib_cell eq "" || $lib_cell eq "NULL"} {
    puts "Error: [get_full_name $cell] ([get_property $cell ref_name]) has no liberty cell"
    incr unbound
    continue
  }
  set cell_area [get_property $lib_cell area]
  incr cell_count
  set area [expr {$area + $cell_area}]
  dict incr unit_cells $unit
  if {![dict exists $unit_area $unit]} {
    dict set unit_area $unit 0.0
  }
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + $cell_area}]
  set name [get_name $lib_cell]
  if {[string match fake* $name]} {
    dict incr macro_count $name
    dict incr unit_macros $unit
  }
}

puts "== cells"
puts [format "%-24s %12d" "cells" $cell_count]
puts [format "%-24s %12.1f" "area (um2)" $area]
puts [format "%-24s %12d" "unbound cells" $unbound]
puts "== macros"
foreach name [lsort [dict keys $macro_count]] {
  puts [format "%-24s %12d" $name [dict get $macro_count $name]]
}
puts "== units"
puts [format "%-28s %-36s %10s %12s %6s" instance module cells "area (um2)" macros]
foreach unit [lsort [dict keys $unit_cells]] {
  if {$unit eq $::env(DESIGN_NAME)} {
    set module $unit
  } else {
    set module [get_property [get_cells $unit] ref_name]
  }
  set macros 0
  if {[dict exists $unit_macros $unit]} {
    set macros [dict get $unit_macros $unit]
  }
  puts [format "%-28s %-36s %10d %12.1f %6d" $unit $module \
    [dict get $unit_cells $unit] [dict get $unit_area $unit] $macros]
}

# =============================================================================
# Path groups
# =============================================================================

# The data pins of all_registers include the asynchronous set and reset
# pins. Their recovery and removal checks go to a group of their own, because
# the synchronized reset reaches every flop through one unbuffered net before
# placement and would hide the data paths of reg2reg. A unit's rst_ni is a
# timed input, and the top's has a false path.
set groups    {reg2reg in2reg reg2out in2out recovery}
set reg_clock [all_registers -clock_pins]
set reg_async [all_registers -async_pins]
set reg_data  [delete_from_list [all_registers -data_pins] $reg_async]
set inputs    [delete_from_list [all_inputs] [get_ports clk_i]]
group_path -name reg2reg  -from $reg_clock -to $reg_data
group_path -name in2reg   -from $inputs    -to $reg_data
group_path -name reg2out  -from $reg_clock -to [all_outputs]
group_path -name in2out   -from $inputs    -to [all_outputs]
group_path -name recovery -to $reg_async

puts "== unconstrained"
check_setup -verbose -unconstrained_endpoints -no_clock -loops

foreach group $groups {
  puts "== paths $group"
  report_checks -path_delay max -scenes WC -path_group $group -group_path_count 20 \
    -format end -digits 1
  report_checks -path_delay max -scenes WC -path_group $group -group_path_count 3 \
    -format full -digits 1
}

# =============================================================================
# Paths across instances
# =============================================================================

# one line a path: slack, group, start, end, and the first-level instances
# the path visits in order
proc path_line {path_end group} {
  set visited {}
  foreach point [get_property $path_end points] {
    set unit [pin_owner [get_full_name [get_property $point pin]]]
    if {[lindex $visited end] ne $unit} {
      lappend visited $unit
    }
  }
  return [format "%9.1f %-8s %s -> %s  via %s" [get_property $path_end slack] $group \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] [join $visited " > "]]
}

proc violations {args} {
  return [find_timing_paths -path_delay max -scenes WC -group_path_count 100000000 \
    -endpoint_path_count 1 -slack_max 0.0 -sort_by_slack {*}$args]
}

# Every violating endpoint is listed, except those of the recovery group,
# which all share the reset net and are given as a count and the worst 20.
# An endpoint that no group claims is listed under other.
puts "== violations"
set listed [dict create]
set lines  {}
puts [format "%-9s %10s %12s %14s" group endpoints "wns (ps)" "tns (ps)"]
foreach group [concat $groups other] {
  if {$group eq "other"} {
    set ends {}
    foreach path_end [violations] {
      if {![dict exists $listed [get_full_name [get_property $path_end endpoint]]]} {
        lappend ends $path_end
      }
    }
  } else {
    set ends [violations -path_group $group]
  }
  set wns 0.0
  set tns 0.0
  set count 0
  foreach path_end $ends {
    set slack [get_property $path_end slack]
    set wns [expr {min($wns, $slack)}]
    set tns [expr {$tns + $slack}]
    dict set listed [get_full_name [get_property $path_end endpoint]] 1
    if {$group ne "recovery" || $count < 20} {
      lappend lines [path_line $path_end $group]
    }
    incr count
  }
  puts [format "%-9s %10d %12.1f %14.1f" $group $count $wns $tns]
}
puts "violating paths listed [llength $lines]"
foreach line $lines {
  puts $line
}

# Every path through a pin of a first-level hierarchical instance crosses a
# boundary, whether or not the endpoint's own worst path does.
puts "== crossings reg2reg"
set instances [get_cells * -filter "is_hierarchical == 1"]
set crossings {}
if {[llength $instances] > 0} {
  set crossings [find_timing_paths -path_delay max -scenes WC -path_group reg2reg \
    -through [get_pins -of_objects $instances] -group_path_count 10 \
    -endpoint_path_count 1 -sort_by_slack]
}
foreach path_end $crossings {
  puts [path_line $path_end reg2reg]
}
puts "crossing paths listed [llength $crossings]"

# =============================================================================
# Hold
# =============================================================================

# Each group and corner gets its violating endpoints and worst slack, and up
# to 20 violations of each corner are listed, worst first within a group. The
# removal checks are the minimum delay paths of the recovery group.
puts "== hold"
puts [format "%-6s %-9s %10s %12s %14s" corner group endpoints "wns (ps)" "tns (ps)"]
set lines {}
foreach corner {BC WC} {
  set listed 0
  foreach group $groups {
    set label $group
    if {$group eq "recovery"} {
      set label removal
    }
    # Each search frees the path ends of the one before.
    set worst [find_timing_paths -path_delay min -scenes $corner -path_group $group \
      -group_path_count 1]
    if {[llength $worst] == 0} {
      puts [format "%-6s %-9s %10s %12s %14s" $corner $label - none -]
      continue
    }
    set wns [get_property $worst slack]
    set ends [find_timing_paths -path_delay min -scenes $corner -path_group $group \
      -group_path_count 100000000 -endpoint_path_count 1 -slack_max 0.0 -sort_by_slack]
    set tns 0.0
    foreach path_end $ends {
      set tns [expr {$tns + [get_property $path_end slack]}]
      if {$listed < 20} {
        lappend lines "$corner [path_line $path_end $label]"
        incr listed
      }
    }
    puts [format "%-6s %-9s %10d %12.1f %14.1f" $corner $label [llength $ends] $wns $tns]
  }
}
puts "hold violations listed [llength $lines]"
foreach line $lines {
  puts $line
}

puts "== hold paths"
foreach group $groups {
  report_checks -path_delay min -scenes BC -path_group $group -format full -digits 1
}

# =============================================================================
# Summary
# =============================================================================

puts "== summary"
report_tns -digits 1
report_wns -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
