current_design cl2_bank

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
# The same split as at the top level, because the neighbouring units
# register most of what they send and receive.
set max_port_delay [expr {0.40 * $clock_period}]
set min_input_delay [expr {0.05 * $clock_period}]
set min_output_delay [expr {-0.05 * $clock_period}]

set_input_delay -clock clk -max $max_port_delay [all_inputs -no_clocks]
set_input_delay -clock clk -min $min_input_delay [all_inputs -no_clocks]
set_output_delay -clock clk -max $max_port_delay [all_outputs]
set_output_delay -clock clk -min $min_output_delay [all_outputs]
