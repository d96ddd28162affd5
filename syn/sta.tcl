suppress_msg 1212
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
# The full design comes as the top netlist and the bank netlist.
foreach netlist $env(NETLIST) {
  read_verilog $netlist
}
link_design $env(TOP)
read_sdc $env(SDC_FILE)
source [file join [file dirname [info script]] report_paths.tcl]

# The unit SDC covers every port by construction and has no port groups.
if {[info exists input_groups] && [check_port_groups $input_groups $output_groups] > 0} {
  exit 1
}

# Resets are still unbuffered before placement, so only data pins are timed
# here and recovery and removal checks wait for the layout.
sta::set_recovery_removal_checks_enabled 0

# RESET SYNCHRONIZER
# Its output drives every flop through one unbuffered net, so its worst path
# is shown apart and then taken out of the list below. The layout run times
# it with the buffer tree in place.
set reset_cells [get_cells -quiet u_rst_sync*]
if {[llength $reset_cells] > 0} {
  puts "reset synchronizer paths (unbuffered):"
  report_checks -path_delay max -from $reset_cells -format summary
  set_disable_timing $reset_cells
}

# SUMMARY
report_worst_slack -max -digits 0
report_tns -digits 0
report_worst_paths 10
report_failing_groups 12

# Only the top-level SDC lists its feed-throughs. A unit's are timed in
# the 20% of the cycle that its port budget leaves them and shown here.
set allowed [expr {[info exists cl2_feedthroughs] ? $cl2_feedthroughs : {}}]
set unlisted [report_feedthroughs $allowed]
if {$unlisted > 0 && [info exists cl2_feedthroughs]} {
  puts "error: $unlisted input to output paths are not listed in the SDC"
  exit 1
}
