suppress_msg 1212
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_db $env(ODB_FILE)
read_sdc $env(SDC_FILE)
source $env(SET_RC_TCL)
source [file join [file dirname [info script]] report_paths.tcl]
# The unit SDC covers every port by construction and has no port groups.
if {[info exists input_groups] && [check_port_groups $input_groups $output_groups] > 0} {
  exit 1
}

# The clock tree is not built yet, so the clock stays ideal. Reset and data
# nets carry the buffers that repair_design put in during placement.
estimate_parasitics -placement

report_worst_slack -max -digits 0
report_tns -digits 0
report_worst_paths 10
report_failing_groups 12
