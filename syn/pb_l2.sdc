# Phobos-L2 timing constraints

# Clock at 450 MHz, in picoseconds
set clock_period 2222
set clock_port i_clk
create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# Name the design being timed
# Some tools return the design object rather than its name, so the name is asked for where it can be.
set design [current_design]
catch {set design [get_name $design]}

# Chip port budgets as shares of the period
set input_max_share 0.40
set input_min_delay 50
set output_max_share 0.40
set output_min_delay -20

# Budgets of the unit ports that face other units: the input and output shares of the period, and
# the clock latency of the registers outside in picoseconds, or "tree" for the unit's own tree. "Constraints and layout", section Unit
# constraints, gives the reasons.
set unit_budgets [dict create \
  pb_bank          {0.25 0.25 tree} \
  pb_xbar          {0.30 0.30 tree} \
  pb_core_port     {0.40 0.40 100} \
  pb_svb           {0.40 0.40 150} \
  pb_stream_engine {0.40 0.40 100} \
  pb_log_writer    {0.40 0.40 100} \
  pb_low_arb       {0.40 0.40 50} \
  pb_fabric_if     {0.40 0.40 150} \
  pb_maint         {0.40 0.40 100} \
  pb_regs          {0.40 0.40 100}]

# Ports of each unit that are chip ports of the top, timed as the top times them
set chip_ports [dict create \
  pb_core_port {i_fetch_valid i_fetch_req* o_fetch_credit o_fetch_rsp* i_data_valid i_data_req*
    o_data_credit o_data_rsp* o_snoop_valid o_snoop i_snoop_credit i_snoop_rsp* i_retire_valid
    i_retire} \
  pb_fabric_if {o_fab_req_valid i_fab_req_ready o_fab_req o_fab_dout* i_fab_dout_ready i_fab_snp*
    o_fab_snp_ready o_fab_rsp* i_fab_rsp_ready i_fab_din* o_fab_din_ready i_fab_comp*
    o_fab_comp_ready} \
  pb_regs {i_psel i_penable i_pwrite i_paddr i_pwdata o_prdata o_pready o_pslverr o_irq}]

# Sort the ports into those timed against the chip clock and those that face other units
# The reset stays with the chip ports, as the top's reset input.
set unit [dict exists $unit_budgets $design]
set chip_names {i_rst_n}
if {[dict exists $chip_ports $design]} {
  lappend chip_names {*}[dict get $chip_ports $design]
}
proc is_chip_port {port unit chip_names} {
  if {!$unit} {
    return 1
  }
  regsub {\[.*$} [get_full_name $port] {} name
  foreach pattern $chip_names {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}
foreach kind {inputs outputs} {
  set chip_$kind {}
  set inner_$kind {}
}
foreach port [all_inputs -no_clocks] {
  if {[is_chip_port $port $unit $chip_names]} {
    lappend chip_inputs $port
  } else {
    lappend inner_inputs $port
  }
}
foreach port [all_outputs] {
  if {[is_chip_port $port $unit $chip_names]} {
    lappend chip_outputs $port
  } else {
    lappend inner_outputs $port
  }
}

# Constrain the chip ports
if {[llength $chip_inputs] > 0} {
  set_input_delay -clock core_clock -max [expr {$clock_period * $input_max_share}] $chip_inputs
  set_input_delay -clock core_clock -min $input_min_delay $chip_inputs
}
if {[llength $chip_outputs] > 0} {
  set_output_delay -clock core_clock -max [expr {$clock_period * $output_max_share}] $chip_outputs
  set_output_delay -clock core_clock -min $output_min_delay $chip_outputs
}

# Time the inner ports of a unit against the registers of its neighbours
# The neighbours hang on the same clock tree as the unit's own registers, so they are clocked by a
# virtual clock whose source latency stands for that tree. The latency is a low estimate of the
# unit's own insertion delay at the slow corner, so hold repair pads only the rest on the inputs.
# It is also the ideal latency of the real clock until the tree is built.
if {$unit} {
  lassign [dict get $unit_budgets $design] unit_input_share unit_output_share outside_latency

  # Time the bank's and the crossbar's inner ports against the clock at one of their own registers.
  # Their trees are 700 to 1,100 ps deep at the slow corner and far shorter at the fast one, and
  # their neighbours hang on the same balanced tree, so the neighbours' clock arrives when the
  # unit's own does at each corner. One source latency stands for one corner only and left the
  # outputs short of hold at the fast corner. The real clock keeps no ideal latency here, because
  # a port delay taken from a register's pin counts that latency at the outputs alone.
  if {$outside_latency eq "tree"} {
    set registers {}
    foreach pin [all_registers -edge_triggered -clock_pins] {
      lappend registers [get_full_name $pin]
    }
    set reference [get_pins [lindex [lsort $registers] 0]]
    set port_timing [list -clock core_clock -reference_pin $reference]
  } else {
    create_clock -name outside_clock -period $clock_period
    set_clock_latency -source $outside_latency [get_clocks outside_clock]
    set_clock_latency $outside_latency [get_clocks core_clock]
    set port_timing [list -clock outside_clock]
  }

  if {[llength $inner_inputs] > 0} {
    set_input_delay {*}$port_timing -max [expr {$clock_period * $unit_input_share}] $inner_inputs
    set_input_delay {*}$port_timing -min $input_min_delay $inner_inputs
  }
  if {[llength $inner_outputs] > 0} {
    set_output_delay {*}$port_timing -max [expr {$clock_period * $unit_output_share}] $inner_outputs
    set_output_delay {*}$port_timing -min $output_min_delay $inner_outputs
  }
}

# Give the bank's configuration less, since it comes straight from the register block and needs
# only clock-to-Q and the wire
if {$design eq "pb_bank"} {
  set_input_delay {*}$port_timing -max [expr {$clock_period * 0.15}] [get_ports i_cfg*]
}

# Split the SVB lookup between the core port and the SVB. The lookup address leaves the core port's
# request select and the hit and claim go straight back into its response select, so the path
# crosses the SVB without a register and each side keeps 30 %, as at the crossbar.
if {$design eq "pb_svb"} {
  set_input_delay -clock outside_clock -max [expr {$clock_period * 0.30}] [get_ports i_lookup_*]
  set_output_delay -clock outside_clock -max [expr {$clock_period * 0.30}] [get_ports {o_hit o_claim}]
}

# Leave the paths from the reset register untimed before placement. Its output is one unbuffered
# net to every register of the block until placement buffers it, and timing it unbuffered gives
# a false worst path. The layout times it again from clock tree synthesis on, and the reset pin
# itself stays timed. A unit built alone has no reset register and no cut.
set reset_register [get_cells -quiet u_reset_reg.rst_n_r*]
if {[llength $reset_register] > 0} {
  set_false_path -from $reset_register
}

# Slew limit of the standard cells. Without it synthesis leaves wide control nets inside the banks
# on small drivers.
set_max_transition 320 [current_design]
