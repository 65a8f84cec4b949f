# Reset timed from clock tree synthesis on

# Take back the cut made after synthesis, so that every later repair and the sign-off time the
# buffered reset like any other input.
unset_path_exceptions -from [get_ports i_rst_n]
