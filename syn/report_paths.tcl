# Shared timing reports for the synthesis and placement runs. The caller
# has linked the design and read the SDC, and sets REPORT to the path file.

# The unit of a pin is its instance path up to the first unit instance
# (u_*) below the bank, so flat and hierarchical netlists group alike. The
# banks share one netlist, so their groups are merged.
proc unit_of {pin} {
  set name [regsub -all {\\} [get_full_name $pin] ""]
  set parts [split [regsub {^g_bank\[\d+\]} $name {g_bank[*]}] "./"]
  set unit {}
  foreach part [lrange $parts 0 end-1] {
    lappend unit $part
    if {[string match "u_*" $part] && $part ne "u_bank"} {
      return [join $unit "."]
    }
  }
  return "(top)"
}

# WORST PATHS
# One path per pair of start and end buses, with its logic depth in cells.
proc report_worst_paths {count} {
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
    if {[llength $worst] == $count} break
  }
  puts [format "%10s %6s  %-60s %s" "slack/ps" "depth" "start" "end"]
  foreach item $worst {
    lassign $item slack depth start end
    puts [format "%10.0f %6d  %-60s %s" [expr {$slack * 1e12}] $depth \
      [get_full_name $start] [get_full_name $end]]
    report_checks -path_delay max -from $start -to $end -fields {fanout} -digits 0 \
      >> $::env(REPORT)
  }
}

# FAILING PATH GROUPS
# Failing endpoints grouped by the units of their worst path's start and end,
# each with the start, end and logic depth of the group's worst path.
proc report_failing_groups {count} {
  set groups {}
  foreach path_end [find_timing_paths -path_delay max -group_path_count 200000 \
      -endpoint_path_count 1 -slack_max 0] {
    set pins [[$path_end path] pins]
    set start [lindex $pins end]
    if {[get_full_name $start] eq "clk"} {
      set start [lindex $pins end-1]
    }
    set key "[unit_of $start] -> [unit_of [$path_end pin]]"
    set slack [expr {[$path_end slack] * 1e12}]
    if {[dict exists $groups $key]} {
      lassign [dict get $groups $key] worst endpoints path
      if {$slack < $worst} {
        set worst $slack
        set path $path_end
      }
      dict set groups $key [list $worst [incr endpoints] $path]
    } else {
      dict set groups $key [list $slack 1 $path_end]
    }
  }
  set rows [lsort -real -index 1 [lmap {key value} $groups {list $key {*}$value}]]
  puts [format "%10s %9s  %s" "worst/ps" "endpoints" "start unit -> end unit"]
  foreach row [lrange $rows 0 [expr {$count - 1}]] {
    lassign $row key worst endpoints path_end
    set pins [lreverse [[$path_end path] pins]]
    set pins [lrange $pins [expr {[get_full_name [lindex $pins 0]] eq "clk" ? 1 : 0}] end]
    set depth 0
    foreach pin [lrange $pins 2 end-1] {
      if {[get_property $pin direction] eq "output"} { incr depth }
    }
    puts [format "%10.0f %9d  %s" $worst $endpoints $key]
    puts [format "%22s worst %s -> %s, depth %d" "" [get_full_name [lindex $pins 0]] \
      [get_full_name [lindex $pins end]] $depth]
  }
}

# PATHS FROM INPUTS TO OUTPUTS
# Every path from an input port to an output port, one line per pair. Each
# must be named in the SDC's list of allowed feed-through pairs.
proc report_feedthroughs {allowed} {
  set found {}
  foreach path_end [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
      -path_delay max -group_path_count 100000 -endpoint_path_count 100 \
      -unique_paths_to_endpoint] {
    set pins [[$path_end path] pins]
    set start [regsub -all {\[\d+\]} [get_full_name [lindex $pins end]] {}]
    set end [regsub -all {\[\d+\]} [get_full_name [$path_end pin]] {}]
    set key "$start $end"
    if {![dict exists $found $key] || [$path_end slack] < [dict get $found $key]} {
      dict set found $key [$path_end slack]
    }
  }
  set unexpected 0
  puts "input to output paths:"
  dict for {key slack} $found {
    set listed [expr {[lsearch -exact $allowed $key] >= 0}]
    if {!$listed} { incr unexpected }
    puts [format "  %-60s %8.0f ps  %s" $key [expr {$slack * 1e12}] \
      [expr {$listed ? "listed in the SDC" : "NOT LISTED"}]]
  }
  if {[dict size $found] == 0} {
    puts "  none"
  }
  return $unexpected
}

# PORT COVERAGE
# Every port but the clock must be in exactly one of the SDC's port groups,
# so it has its own minimum and maximum delay.
proc check_port_groups {input_groups output_groups} {
  set missing 0
  foreach {kind ports groups} [list input [all_inputs -no_clocks] $input_groups \
      output [all_outputs] $output_groups] {
    set counts {}
    foreach group $groups {
      foreach port [get_ports $group] {
        dict incr counts [get_full_name $port]
      }
    }
    foreach port $ports {
      set name [get_full_name $port]
      if {![dict exists $counts $name] || [dict get $counts $name] != 1} {
        puts "error: $kind port $name is not in exactly one port group"
        incr missing
      }
    }
  }
  return $missing
}
