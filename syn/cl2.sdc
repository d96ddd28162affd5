set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
# One budget for the top level and for every unit on its own: 40% of the
# cycle outside and 60% inside, because the far side registers every port,
# as the neighbouring units do for most of what they send and receive.
# Minimum delays stand for the far flop's clock-to-out on inputs and its
# hold time on outputs, 5% of the cycle each. rst_n is timed as a data
# input.
set max_port_delay [expr {0.40 * $clock_period}]
set min_input_delay [expr {0.05 * $clock_period}]
set min_output_delay [expr {-0.05 * $clock_period}]

# CLOCK REFERENCE
# Port delays count from the clock pin of one register, so once a unit's
# clock tree is built they start after an insertion delay like the one its
# neighbours see. Counted from the clock port instead, every input that
# reaches a register directly fails hold by the insertion delay and every
# output loses it from its setup budget. With an ideal clock both are the
# same.
set reference [lindex [all_registers -clock_pins] 0]
set clock_source [expr {$reference eq "" ? {} : [list -reference_pin $reference]}]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -clock clk {*}$clock_source -max $max_port_delay $inputs
set_input_delay -clock clk {*}$clock_source -min $min_input_delay $inputs
set_output_delay -clock clk {*}$clock_source -max $max_port_delay $outputs
set_output_delay -clock clk {*}$clock_source -min $min_output_delay $outputs

# UNIT PORT BUDGETS
# A bank sub-unit port that its neighbour drives straight from flops, or
# that reaches the neighbour's flops through a gate or two, is given the
# neighbour's share of the cycle (max delay only) in place of 40%. Each
# line gives the neighbour's logic on that path.
#
# Every such budget has its complement on the far side, so the two shares
# of a path add up to the cycle and the two layouts together cover it. An
# input given 15% outside is an output given 85% outside on the unit that
# drives it, and an output given 20% is an input given 80% on the unit
# that receives it. The P4 stage registers of cl2_bank_pipe and the entry
# state of cl2_mshr sit in parents that are not laid out, so nets from them
# have no far side here.
proc port_budget {direction share ports} {
  global clock_period clock_source
  set_${direction}_delay -clock clk {*}$clock_source -max [expr {$share * $clock_period}] \
    [get_ports $ports]
}

switch [current_design] {
  cl2_bank_dcmd {
    # complement of cl2_bank_srsp
    port_budget input 0.65 srp_write_p3
    # cl2_data_array registers them in valid_c0 and the write enables, and in
    # read_c0 after one AND
    port_budget output 0.20 {pipe_dcmd_valid pipe_dcmd_write}
    # one OR in cl2_bank_pipe, then the busy_now update of cl2_bank_rsp before busy_q
    port_budget output 0.25 {early_go_p2 lb_early_p2}
    # complement of cl2_bank_decide, flops here
    port_budget output 0.85 {early_p4 early_way_p4}
  }
  cl2_data_array {
    # complement of cl2_bank_dcmd
    port_budget input 0.80 {pipe_dcmd_valid pipe_dcmd_write}
  }
  cl2_bank_rsp {
    # complement of cl2_bank_dcmd, with the OR in cl2_bank_pipe (2%) on top
    port_budget input 0.77 pipe_p2_early_resv
  }
  cl2_bank_decide {
    # P4 stage flops of cl2_bank_pipe, cl2_bank_dcmd and cl2_bank_match
    port_budget input 0.15 {req_new_p4 req_opcode_p4 req_src_p4 req_early_p4 req_early_way_p4
      req_ar_p4 req_lbhit_p4 req_unsupp_p4 req_misalign_p4 req_hold_p4 req_hold_miss_p4
      hit_way_p4 hdir_p4 vfix_p4 vfound_p4}
    # an AND, a source compare or an OR of P4 flops in cl2_bank_pipe and cl2_bank_match
    port_budget input 0.20 {req_v_p4 req_io_p4 req_pf_p4 hit_p4 pins_p4}
  }
  cl2_bank_match {
    # complement of cl2_bank_decide and cl2_bank_srsp, flops here
    port_budget output 0.85 {hit_way_p4 hdir_p4 vfix_p4 vfound_p4}
    # complement of cl2_bank_decide and cl2_bank_srsp, an OR of flops here
    port_budget output 0.80 {hit_p4 pins_p4}
    # Complement of cl2_bank_srsp. These picks start from the MSHR and victim
    # state inputs, so they cannot meet it until they are registered.
    port_budget output 0.85 {merge_hit_p4 merge_mshr_p4 snooper_hit_p4 snooper_p4}
    port_budget output 0.80 vic_hit_p4
  }
  cl2_bank_pfuse {
    # one OR in cl2_bank_events before bank_miss_valid
    port_budget output 0.15 pfu_first_hit_p4
  }
  cl2_bank_events {
    # complement of cl2_bank_pfuse
    port_budget input 0.85 evt_pf_first_hit
  }
  cl2_bank_lbuf {
    # P4 stage flops of cl2_bank_pipe, in_p4 after one AND
    port_budget input 0.20 {in_p4 vsrc_p4 lbsel_p4}
  }
  cl2_bank_srsp {
    # P4 stage flops of cl2_bank_pipe
    port_budget input 0.15 {v_p4 srsp_p4 sop_p4 stag_p4 core_p4 line_p4 txn_p4}
    # the merge and snooper picks of cl2_bank_match, taken as flops (see cl2_bank_match)
    port_budget input 0.15 {merge_hit_p4 merge_mshr_p4 snooper_hit_p4 snooper_p4}
    # an OR of P4 flops in cl2_bank_match, and the victim hit (see cl2_bank_match)
    port_budget input 0.20 {hit_p4 vic_hit_p4}
    # busy cores and their lines, the outstanding-snoop match, flops of cl2_snoop, and the MSHRs in
    # the pipeline (inpipe_q)
    port_budget input 0.15 {snp_core_busy snp_busy_line_flat snp_match_p3 snp_inval_p3 mshr_inpipe}
    # The P3 write is decoded from the directory row and the hit vector, which
    # arrive with the default budget, and cl2_bank_dcmd passes it through two
    # ORs to the data array command, so the two units share the rest.
    port_budget output 0.35 srp_write_p3
  }
  cl2_snoop {
    # complement of cl2_bank_srsp, flops here
    port_budget output 0.85 {snp_core_busy snp_busy_line_flat snp_match_p3 snp_inval_p3}
    # The P3 tag and core registers of cl2_pipe_lookup. snp_last_p3 reads
    # the entry they select from the whole table and leaves for
    # cl2_bank_srsp, which sends it on unregistered. With 40% on both sides
    # it missed WC setup by 278 ps after placement.
    port_budget input 0.15 {pipe_p3_snp_idx pipe_p3_core}
  }
  cl2_pipe_lookup {
    # complement of cl2_snoop, flops here
    port_budget output 0.85 {stag_p3 core_p3}
  }
  cl2_bank_arb {
    # complement of cl2_wbslot, a flop here
    port_budget output 0.85 arb_pick_slot
  }
  cl2_wbslot {
    # the pick register of cl2_bank_arb
    port_budget input 0.15 arb_pick_slot
  }
}

# INPUT TO OUTPUT PATHS
# Not an exception, but the list of start and end buses that the timing of
# the whole design accepts. Any other path from an input port to an output
# port of cl2_top fails make synth. The list is empty. PRDATA leaves a flop,
# PREADY and PSLVERR are gates of flops and the synchronized reset, and
# RREADY and BREADY of the memory ports are the synchronized reset.
set cl2_feedthroughs {}

# RESET TREE
# The synchronized reset is one net from u_rst_sync to the rst_n pin of
# every layout entry and to every reset flop of the glue around them. The
# entries time recovery and removal behind their rst_n pin, which is given
# the port budget above, so the glue must deliver the release between 5%
# and 40% of the cycle. Before the joined layout the net is not buffered,
# and reset_tree puts in its place the tree that layout must build:
#
# - a trunk of BUFx12f repeaters every 150 um on M6 and M7 (12.2 ohm and
#   0.162 fF per um, the mean of the two layers in the platform's setRC),
#   the spacing that gave this buffer its least delay per mm (478 ps at WC
#   and 322 ps at BC),
# - then a fanout tree of BUFx4 with 16 loads per buffer and 50 um of the
#   same wire per net.
#
# The trunk is 600 um, the Manhattan distance from the middle to a corner
# of the two-bank die. Its 628,000 cells take 0.121 um^2 each as laid out
# in cl2_regs, 170,000 um^2 at 45% utilization, and the 2.6 Mbit of data
# with ECC and the tag and buffer macros about 140,000 um^2 more, a square
# of 560 um. Every sink is given the whole trunk. A sink beside the
# synchronizer, behind one repeater and the fanout tree, sees the release
# 132 ps after the clock at BC, still later than the 5% that the entries
# assume.
set reset_trunk_length 600
set reset_segment 150
set reset_fanout 16
set reset_branch 50
set reset_wire_r 0.0122
set reset_wire_c 0.162

proc reset_loads {net} {
  get_pins -quiet -of_objects $net -filter "direction == input"
}

proc reset_wire {net length} {
  global reset_wire_r reset_wire_c
  set driver [get_pins -of_objects $net -filter "direction == output"]
  set_load [expr {$reset_wire_c * $length}] $net
  foreach load [reset_loads $net] {
    set port [get_lib_pins [get_property [get_cells -of_objects $load] ref_name]/[get_property $load lib_pin_name]]
    set delay [expr {$reset_wire_r * $length * ($reset_wire_c * $length / 2 + [get_property $port capacitance])}]
    set_assigned_delay -net -from $driver -to $load $delay
  }
}

proc reset_buffer {name cell net} {
  make_instance $name $cell
  make_net $name.y
  connect_pin $net $name/A
  connect_pin $name.y $name/Y
  return [get_nets $name.y]
}

# Rebuilds the widest net behind the synchronizer's flops and returns its
# sinks
proc reset_tree {} {
  global reset_trunk_length reset_segment reset_fanout reset_branch
  set net {}
  foreach pin [get_pins -of_objects [get_cells u_rst_sync*] -filter "direction == output"] {
    foreach load [reset_loads [get_nets -of_objects $pin]] {
      foreach output [list $pin {*}[get_pins -of_objects [get_cells -of_objects $load] -filter "direction == output"]] {
        set candidate [get_nets -of_objects $output]
        if {$net eq "" || [llength [reset_loads $candidate]] > [llength [reset_loads $net]]} { set net $candidate }
      }
    }
  }
  set sinks [reset_loads $net]
  foreach sink $sinks { disconnect_pin $net $sink }

  # TRUNK
  set stages [expr {int(ceil(double($reset_trunk_length) / $reset_segment))}]
  for {set stage 0} {$stage < $stages} {incr stage} {
    set next [reset_buffer reset_trunk$stage BUFx12f_ASAP7_75t_R $net]
    if {$stage > 0} { reset_wire $net [expr {$reset_trunk_length / $stages}] }
    set net $next
  }

  # FANOUT
  set loads $sinks
  for {set depth 0} {[llength $loads] > $reset_fanout} {incr depth} {
    set inputs {}
    for {set first 0} {$first < [llength $loads]} {incr first $reset_fanout} {
      set buffer reset_fan$depth.[expr {$first / $reset_fanout}]
      make_instance $buffer BUFx4_ASAP7_75t_R
      make_net $buffer.y
      connect_pin $buffer.y $buffer/Y
      foreach pin [lrange $loads $first [expr {$first + $reset_fanout - 1}]] {
        connect_pin $buffer.y $pin
      }
      reset_wire [get_nets $buffer.y] $reset_branch
      lappend inputs [get_pins $buffer/A]
    }
    set loads $inputs
  }
  foreach pin $loads { connect_pin $net $pin }
  reset_wire $net [expr {$reset_trunk_length / $stages + $reset_branch}]
  return $sinks
}

# Entry pins and asynchronous pins of the glue that are neither tied off
# nor on the tree
proc reset_missed {sinks} {
  set names [lmap pin $sinks { get_full_name $pin }]
  set missed 0
  foreach pin [get_pins -quiet {*/RESETN */SETN *.reset_port/A}] {
    if {[string match u_rst_sync* [get_full_name $pin]] || [get_full_name $pin] in $names} continue
    set source [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
    if {$source eq "" || ![string match TIE* [get_property [get_cells -of_objects $source] ref_name]]} { incr missed }
  }
  puts "reset sinks [llength $sinks], pins off the tree $missed"
  return $missed
}

# An entry pin is held to the port budget of rst_n in the entry's layout.
proc reset_port_slacks {sinks delay} {
  global max_port_delay min_input_delay
  set slacks {}
  foreach pin $sinks {
    if {![string match *.reset_port/A [get_full_name $pin]]} continue
    set arrival [get_property $pin arrival_${delay}_rise]
    lappend slacks [expr {$delay eq "max" ? $max_port_delay - $arrival : $arrival - $min_input_delay}]
  }
  puts [format "entry pins %d, worst %s slack %.1f" [llength $slacks] $delay [tcl::mathfunc::min {*}$slacks]]
  return $slacks
}

# Run in place of the other timing reports, after read_sdc
proc reset_check {} {
  set sync [get_pins u_rst_sync*/CLK]
  set sinks [reset_tree]
  puts "constraints_ok [expr {[reset_missed $sinks] == 0}]"
  sta::set_recovery_removal_checks_enabled 1
  foreach delay {max min} {
    set ends [find_timing_paths -from $sync -path_delay $delay -group_path_count 100000]
    set worst [tcl::mathfunc::min {*}[lmap end $ends { sta::time_sta_ui [$end slack] }] \
      {*}[reset_port_slacks $sinks $delay]]
    puts [format "worst slack %s %.1f" $delay $worst]
    if {$worst < 0} { puts "error: negative $delay slack on the reset tree" }
    report_checks -from $sync -path_delay $delay -fields {fanout cap slew} -digits 1
  }
  exit
}
