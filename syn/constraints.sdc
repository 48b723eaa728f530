# Gerygone-DBA timing constraints

set clock_port clk_i
set clock_period 2353

create_clock -name $clock_port -period $clock_period [get_ports $clock_port]

# Give the surrounding logic 30 percent of the cycle at most and 2 percent at least
set boundary_max [expr {0.30 * $clock_period}]
set boundary_min [expr {0.02 * $clock_period}]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock $clock_port -max $boundary_max $data_inputs
set_input_delay -clock $clock_port -min $boundary_min $data_inputs
set_output_delay -clock $clock_port -max $boundary_max $data_outputs
set_output_delay -clock $clock_port -min $boundary_min $data_outputs
