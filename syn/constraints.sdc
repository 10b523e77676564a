# ASAP7 Liberty times are in picoseconds.
set clock_period 2604
set clock_port clk

create_clock -name clk -period $clock_period [get_ports $clock_port]

# PORT DELAYS
# The pipelines, entropy coders and host sit on the same clock outside the
# block and use up to 30% of the period at each side. rst_n takes the same
# delays as the data inputs: before placement its tree is not buffered, so it
# is timed as a data pin and its recovery is judged after clock tree synthesis.
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
