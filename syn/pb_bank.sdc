# Phobos-L2 bank timing constraints

# Clock at 450 MHz, in picoseconds
set clock_period 2222
set clock_port i_clk
create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# Port budgets as shares of the period
# Bank inputs are launched by core port, crossbar or fabric registers and pass the crossbar's bank
# steering and the wire to the bank. Bank outputs land in crossbar, port or fabric registers. A
# quarter of the period outside the bank on each side covers that, where the top's 40 % would
# leave the bank less than its own share of such a path.
set input_max_share 0.25
set input_min_delay 50
set output_max_share 0.25
set output_min_delay -20

# The configuration comes straight from the register block, so it needs only clock-to-Q and the wire
set config_max_share 0.15

# Constrain every port but the clock, reset included. In the top the reset comes from the reset
# register, whose paths the top's constraints leave untimed before placement. The bank still times
# them with the budget of a request input, so its own figures cover the reset paths inside it.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max [expr {$clock_period * $input_max_share}] $data_inputs
set_input_delay -clock core_clock -min $input_min_delay $data_inputs
set_input_delay -clock core_clock -max [expr {$clock_period * $config_max_share}] [get_ports i_cfg*]
set_output_delay -clock core_clock -max [expr {$clock_period * $output_max_share}] [all_outputs]
set_output_delay -clock core_clock -min $output_min_delay [all_outputs]

# Slew limit of the standard cells, which layout repair enforces too
set_max_transition 320 [current_design]
