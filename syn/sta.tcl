suppress_msg 1212
foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
link_design cl2_top
read_sdc $env(SDC_FILE)

# Resets are still unbuffered before placement, so only data pins are timed
# here and recovery and removal checks wait for the layout.
sta::set_recovery_removal_checks_enabled 0

# RESET SYNCHRONIZER
# Its output drives every flop through one unbuffered net, so its worst path
# is shown apart and then taken out of the list below. The layout run times
# it with the buffer tree in place.
set reset_cells [get_cells u_rst_sync.*]
puts "reset synchronizer paths (unbuffered):"
report_checks -path_delay max -from $reset_cells -format summary
set_disable_timing $reset_cells

# WORST PATHS
# One path per pair of start and end buses, with its logic depth in cells.
report_worst_slack -max -digits 0
report_tns -digits 0
set seen {}
set worst {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 5000 -sort_by_slack] {
  set pins [lreverse [[$path_end path] pins]]
  set pins [lrange $pins [expr {[get_full_name [lindex $pins 0]] eq "clk" ? 1 : 0}] end]
  set start [lindex $pins 0]
  set end [lindex $pins end]
  set key [regsub -all {\[\d+\]} "[get_full_name $start] [get_full_name $end]" {[*]}]
  if {[dict exists $seen $key]} continue
  dict set seen $key 1
  set depth 0
  foreach pin [lrange $pins 2 end-1] {
    if {[get_property $pin direction] eq "output"} { incr depth }
  }
  lappend worst [list [$path_end slack] $depth $start $end]
  if {[llength $worst] == 10} break
}
puts [format "%10s %6s  %-60s %s" "slack/ps" "depth" "start" "end"]
foreach item $worst {
  lassign $item slack depth start end
  puts [format "%10.0f %6d  %-60s %s" [expr {$slack * 1e12}] $depth \
    [get_full_name $start] [get_full_name $end]]
  report_checks -path_delay max -from $start -to $end -fields {fanout} -digits 0 \
    >> $env(REPORT)
}
