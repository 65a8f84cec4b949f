# Reset timed from clock tree synthesis on

# Take back the cut of the reset register's paths that the constraints make, so that every later
# repair and the sign-off time the buffered reset net like any other path. A unit laid out alone
# has no reset register and no cut.
set reset_register [get_cells -quiet u_reset_reg.rst_n_r*]
if {[llength $reset_register] > 0} {
  unset_path_exceptions -from $reset_register
}
