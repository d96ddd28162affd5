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
    # cl2_data_array registers it in valid_c0, and in read_c0 after one AND
    port_budget output 0.20 pipe_dcmd_valid
    # one OR in cl2_bank_pipe, then the busy_now update of cl2_bank_rsp before busy_q
    port_budget output 0.25 {early_go_p2 lb_early_p2}
    # complement of cl2_bank_decide, flops here
    port_budget output 0.85 {early_p4 early_way_p4}
  }
  cl2_data_array {
    # complement of cl2_bank_dcmd
    port_budget input 0.80 pipe_dcmd_valid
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
    # busy cores and their lines, flops of cl2_snoop, and the MSHRs in the pipeline (inpipe_q)
    port_budget input 0.15 {snp_core_busy snp_busy_line_flat mshr_inpipe}
  }
  cl2_snoop {
    # complement of cl2_bank_srsp, flops here
    port_budget output 0.85 {snp_core_busy snp_busy_line_flat}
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
