# ASAP7 Liberty times are in picoseconds.
set clock_period 2604
set clock_port clk

create_clock -name clk -period $clock_period [get_ports $clock_port]

# PORT DELAYS
# The pipelines, entropy coders and host sit on the same clock outside the
# block and use up to 30% of the period at each side. rst_n takes the same
# delays as the data inputs.
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# RESET
# Before placement only data pins are timed, because the reset net drives every
# register unbuffered and its load would steer synthesis and the first timing
# repair. The layout takes this exception back before clock tree synthesis
# (time_reset.tcl), so the reset's recovery, removal and any path from it to an
# output are signed off with the rest.
set_false_path -from [get_ports rst_n]
