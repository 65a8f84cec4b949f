# Port paths of one unit

# Time a synthesized unit alone from every register to every output, from every input bus to every
# output bus and from every input bus to its registers, with the drivers and loads of pb_l2.sdc. The
# budgets of the crossings without a register are split by these times.
# Run it in OpenSTA: UNIT, NETLIST, LIBS (standard cells first) and OUT come from the environment.
foreach name {UNIT NETLIST LIBS OUT} {
  if {![info exists ::env($name)]} {
    puts stderr "unit_paths.tcl: $name is not set"
    exit 2
  }
}
set unit $::env(UNIT)

# Read the unit
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $unit

# Launch the inputs and take the outputs on clocks of their own, so each kind of path is its own group
create_clock -name core_clock -period 2222 [get_ports i_clk]
create_clock -name in_clock -period 2222
create_clock -name out_clock -period 2222
set inputs [all_inputs -no_clocks]
set_input_delay 0 -clock in_clock $inputs
set_output_delay 0 -clock out_clock [all_outputs]

# Take the drivers and loads of the inner ports from the constraints
set sdc_file [file join [file dirname [info script]] pb_l2.sdc]
set channel [open $sdc_file]
set sdc [read $channel]
close $channel
foreach name {unit_driver near_load far_load} {
  if {![regexp "set $name (\\S+)" $sdc -> value]} {
    puts stderr "unit_paths.tcl: no $name in $sdc_file"
    exit 2
  }
  set $name $value
}
if {![regexp {set near_outputs (\[dict create[^\]]*\])} $sdc -> near_text]} {
  puts stderr "unit_paths.tcl: no near_outputs in $sdc_file"
  exit 2
}
set near_outputs [eval [string range $near_text 1 end-1]]
set near_names {}
if {[dict exists $near_outputs $unit]} {
  set near_names [dict get $near_outputs $unit]
}
proc bus_name {port} {
  regsub {\[.*$} [get_full_name $port] {} name
  return $name
}
set_driving_cell -lib_cell $unit_driver -pin Y $inputs
foreach port [all_outputs] {
  set_load [expr {[lsearch -exact $near_names [bus_name $port]] >= 0 ? $near_load : $far_load}] $port
}
proc picoseconds {time} {
  return [format %.0f [expr {$time * 1e12}]]
}
set out [open $::env(OUT) w]

# Latest path from a register to each output bus
puts "unit_paths: $unit, registers to outputs"
foreach path [find_timing_paths -from [get_clocks core_clock] -to [get_clocks out_clock] \
    -group_path_count 1000000 -endpoint_path_count 1] {
  set bus [bus_name [$path pin]]
  set arrival [picoseconds [$path data_arrival_time]]
  if {![info exists from_register($bus)] || $arrival > $from_register($bus)} {
    set from_register($bus) $arrival
  }
}
foreach bus [lsort [array names from_register]] {
  puts $out "REG $bus $from_register($bus)"
}

# Latest path from each input bus to each output bus and to its registers
set buses {}
foreach port $inputs {
  dict lappend buses [bus_name $port] $port
}
foreach bus [lsort [dict keys $buses]] {
  puts "unit_paths: $unit, from $bus"
  set ports [dict get $buses $bus]
  array unset through
  foreach path [find_timing_paths -from $ports -to [get_clocks out_clock] \
      -group_path_count 1000000 -endpoint_path_count 1] {
    set end [bus_name [$path pin]]
    set arrival [picoseconds [$path data_arrival_time]]
    if {![info exists through($end)] || $arrival > $through($end)} {
      set through($end) $arrival
    }
  }
  foreach end [lsort [array names through]] {
    puts $out "THRU $bus $end $through($end)"
  }
  foreach path [find_timing_paths -from $ports -to [get_clocks core_clock] -group_path_count 1 \
      -endpoint_path_count 1] {
    puts $out "INREG $bus [picoseconds [$path data_arrival_time]]"
  }
}
close $out
puts "unit_paths: $unit written to $::env(OUT)"
