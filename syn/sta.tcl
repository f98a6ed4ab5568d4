# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

foreach lib $::env(HWD_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(HWD_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(HWD_ROOT)/syn/constraints.sdc

# =============================================================================
# Cells, macros and area
# =============================================================================

set leaf_cells  [get_cells -hier -filter "is_hierarchical == 0"]
set cell_count  0
set area        0.0
set macro_count [dict create]
foreach cell $leaf_cells {
  set lib_cell [get_property $cell liberty_cell]
  if {$lib_cell eq ""} {
    continue
  }
  incr cell_count
  set area [expr {$area + [get_property $lib_cell area]}]
  set name [get_name $lib_cell]
  if {[string match fake* $name]} {
    dict incr macro_count $name
  }
}

puts "== cells"
puts [format "%-24s %12d" "cells" $cell_count]
puts [format "%-24s %12.1f" "area (um2)" $area]
puts "== macros"
foreach name [lsort [dict keys $macro_count]] {
  puts [format "%-24s %12d" $name [dict get $macro_count $name]]
}

# =============================================================================
# Path groups
# =============================================================================

set reg_clock [all_registers -clock_pins]
set reg_data  [all_registers -data_pins]
set inputs    [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
group_path -name reg2reg -from $reg_clock -to $reg_data
group_path -name in2reg  -from $inputs    -to $reg_data
group_path -name reg2out -from $reg_clock -to [all_outputs]
group_path -name in2out  -from $inputs    -to [all_outputs]

puts "== unconstrained"
check_setup -verbose -unconstrained_endpoints -no_clock -loops

foreach group {reg2reg in2reg reg2out in2out} {
  puts "== paths $group"
  report_checks -path_delay max -path_group $group -group_path_count 20 \
    -format end -digits 1
  report_checks -path_delay max -path_group $group -group_path_count 3 \
    -format full -digits 1
}

# =============================================================================
# Summary
# =============================================================================

puts "== summary"
report_tns -digits 1
report_wns -digits 1
report_worst_slack -max -digits 1
