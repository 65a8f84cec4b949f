# Phobos-L2 timing constraints

# Clock at 450 MHz, in picoseconds
set clock_period 2222
set clock_port i_clk
create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# Port budgets as shares of the period
set input_max_share 0.40
set input_min_delay 50
set output_max_share 0.40
set output_min_delay -20

# Constrain every port but the clock, reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max [expr {$clock_period * $input_max_share}] $data_inputs
set_input_delay -clock core_clock -min $input_min_delay $data_inputs
set_output_delay -clock core_clock -max [expr {$clock_period * $output_max_share}] [all_outputs]
set_output_delay -clock core_clock -min $output_min_delay [all_outputs]

# Leave the paths from the reset register untimed before placement. Its output is one unbuffered
# net to every register of the block until placement buffers it, and timing it unbuffered gives
# a false worst path. The layout times it again from clock tree synthesis on, and the reset pin
# itself stays timed. A unit built alone has no reset register and no cut.
set reset_register [get_cells -quiet u_reset_reg.rst_n_r*]
if {[llength $reset_register] > 0} {
  set_false_path -from $reset_register
}

# Slew limit of the standard cells, as in the bank constraints. Without it
# synthesis leaves wide control nets inside the banks on small drivers.
set_max_transition 320 [current_design]
