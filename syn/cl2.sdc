current_design cl2_top

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
# 40% of the cycle outside and 60% inside, because the far side registers every port.
set max_delay [expr {0.40 * $clock_period}]
# Minimum delays stand for the far flop's clock-to-out on inputs and its hold
# time on outputs, 5% of the cycle each.
set min_input_delay [expr {0.05 * $clock_period}]
set min_output_delay [expr {-0.05 * $clock_period}]

# rst_n is timed as a data input, so it is not taken out of all_inputs.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock clk -max $max_delay $inputs
set_input_delay -clock clk -min $min_input_delay $inputs
set_output_delay -clock clk -max $max_delay $outputs
set_output_delay -clock clk -min $min_output_delay $outputs
