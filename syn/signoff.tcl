source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
sta::set_recovery_removal_checks_enabled 1

set results [open $::env(SIGNOFF_FILE) w]
proc result {key value} {
  puts $::results "$key $value"
  puts [format "%-16s %s" $key $value]
}

# PARASITICS
# The final report extracts the routed nets with the platform's RCX rules,
# and a missing SPEF fails the unit rather than falling back to estimates.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  result error "no extracted parasitics ($spef)"
  close $results
  exit 1
}
read_spef $spef

# CELLS AND ROUTING
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} continue
  incr cells
  if {[$master isBlock]} { incr macros }
}
result cells $cells
result macros $macros

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
result unrouted_nets $unrouted

# CONSTRAINTS
# Every input but the clock and every output carries a port delay, and no
# endpoint is left without a clock.
result constraints_ok [check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -loops]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  result setup_$corner [format "%.3f" [sta::worst_slack -max -corner $corner]]
  result hold_$corner [format "%.3f" [sta::worst_slack -min -corner $corner]]
}

report_checks -path_delay max -group_path_count 5 -format end -digits 1
report_checks -path_delay min -group_path_count 5 -format end -digits 1
close $results
