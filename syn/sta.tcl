suppress_msg 1212
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
link_design cl2_top
read_sdc $env(SDC_FILE)
source [file join [file dirname [info script]] report_paths.tcl]
if {[check_port_groups $input_groups $output_groups] > 0} {
  exit 1
}

# Resets are still unbuffered before placement, so only data pins are timed
# here and recovery and removal checks wait for the layout.
sta::set_recovery_removal_checks_enabled 0

# RESET SYNCHRONIZER
# Its output drives every flop through one unbuffered net, so its worst path
# is shown apart and then taken out of the list below. The layout run times
# it with the buffer tree in place.
set reset_cells [get_cells u_rst_sync*]
puts "reset synchronizer paths (unbuffered):"
report_checks -path_delay max -from $reset_cells -format summary
set_disable_timing $reset_cells

# SUMMARY
report_worst_slack -max -digits 0
report_tns -digits 0
report_worst_paths 10
report_failing_groups 12
set unlisted [report_feedthroughs $cl2_feedthroughs]
if {$unlisted > 0} {
  puts "error: $unlisted input to output paths are not listed in the SDC"
  exit 1
}
