# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

foreach lib $::env(HWD_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(HWD_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(HWD_ROOT)/syn/constraints.sdc

report_checks -path_delay max -group_path_count 10 -format full_clock_expanded -digits 1
report_tns
report_wns
report_worst_slack -max
