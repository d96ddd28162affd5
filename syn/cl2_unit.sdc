set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
# The same split as at the top level, because the neighbouring units
# register most of what they send and receive.
set max_port_delay [expr {0.40 * $clock_period}]
set min_input_delay [expr {0.05 * $clock_period}]
set min_output_delay [expr {-0.05 * $clock_period}]

# CLOCK REFERENCE
# Port delays count from the clock pin of one register of the unit, so once
# the clock tree is built they start after an insertion delay like the one
# the neighbouring units see. Counted from the clock port instead, every
# input that reaches a register directly fails hold by the insertion delay
# and every output loses it from its setup budget.
set reference [lindex [all_registers -clock_pins] 0]

set_input_delay -clock clk -reference_pin $reference -max $max_port_delay [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference -min $min_input_delay [all_inputs -no_clocks]
set_output_delay -clock clk -reference_pin $reference -max $max_port_delay [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $min_output_delay [all_outputs]
