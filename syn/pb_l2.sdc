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

# Drivers and loads, in the library's femtofarads
# A chip input is driven by a BUFx2 and a chip output drives four gate inputs and 50 um of wire. A
# unit's inner port faces a BUFx4 of its neighbour, and an inner output drives four gate inputs and
# the wire to the neighbour, 100 um inside one core's group of units and 200 um elsewhere, at the
# PDK's 0.173 fF/um. No library is named, so each corner takes the driver of its own library.
set chip_driver BUFx2_ASAP7_75t_R
set unit_driver BUFx4_ASAP7_75t_R
set driver_pin Y
set chip_load 11
set near_load 20
set far_load 37

# Default budgets of the unit ports that face other units: the input and output shares of the
# period, and the clock latency of the registers outside in picoseconds, or "tree" for the unit's
# own tree. A port that a register launches or takes keeps these. The ports of the crossings
# without a register have budgets of their own below. "Constraints and layout", section Unit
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
  pb_core_port {i_fetch_valid i_fetch_req o_fetch_credit o_fetch_rsp_valid o_fetch_rsp i_data_valid
    i_data_req o_data_credit o_data_rsp_valid o_data_rsp o_snoop_valid o_snoop i_snoop_credit
    i_snoop_rsp_valid i_snoop_rsp i_retire_valid i_retire i_rst_pin_n} \
  pb_fabric_if {o_fab_req_valid i_fab_req_ready o_fab_req o_fab_dout_valid o_fab_dout
    i_fab_dout_ready i_fab_snp_valid i_fab_snp o_fab_snp_ready o_fab_rsp_valid o_fab_rsp
    i_fab_rsp_ready i_fab_din_valid i_fab_din o_fab_din_ready i_fab_comp_valid i_fab_comp
    o_fab_comp_ready i_rst_pin_n} \
  pb_regs {i_psel i_penable i_pwrite i_paddr i_pwdata o_prdata o_pready o_pslverr o_irq i_rst_pin_n}]

# Outputs that stay inside one core's group (the core port, its SVB, stream engine, log writer and
# low channel arbiter), which drive the shorter wire
set near_outputs [dict create \
  pb_core_port {o_svb_lookup_valid o_svb_lookup_id o_svb_lookup_addr o_svb_lookup_next_line
    o_svb_deliver_ready o_svb_retry_ready o_svb_kill_valid o_svb_kill_addr o_pf_valid o_pf_beat
    o_fetch_ptr_valid o_fetch_ptr_addr o_fetch_ptr o_retire_valid o_retire} \
  pb_svb {o_hit o_claim o_deliver_valid o_beat_valid o_beat o_retry_valid o_retry o_alloc_ready
    o_alloc_entry o_probe_hit o_end} \
  pb_stream_engine {o_low_valid o_low_req o_alloc_valid o_alloc_addr o_alloc_stream o_alloc_gen
    o_probe_addr} \
  pb_log_writer {o_low_valid o_low_req o_low_line o_window} \
  pb_low_arb {o_writer_ready o_engine_ready}]

# Sort the ports into those timed against the chip clock and those that face other units
# In a unit the reset comes from the top's reset register, so it faces another unit too.
set unit [dict exists $unit_budgets $design]
set chip_names {}
if {!$unit} {
  lappend chip_names i_rst_n
}
if {[dict exists $chip_ports $design]} {
  lappend chip_names {*}[dict get $chip_ports $design]
}
proc bus_name {port} {
  regsub {\[.*$} [get_full_name $port] {} name
  return $name
}
proc is_chip_port {port unit chip_names} {
  if {!$unit} {
    return 1
  }
  return [expr {[lsearch -exact $chip_names [bus_name $port]] >= 0}]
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
  set_driving_cell -lib_cell $chip_driver -pin $driver_pin $chip_inputs
}
if {[llength $chip_outputs] > 0} {
  set_output_delay -clock core_clock -max [expr {$clock_period * $output_max_share}] $chip_outputs
  set_output_delay -clock core_clock -min $output_min_delay $chip_outputs
  set_load $chip_load $chip_outputs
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
    set_driving_cell -lib_cell $unit_driver -pin $driver_pin $inner_inputs
  }
  if {[llength $inner_outputs] > 0} {
    set_output_delay {*}$port_timing -max [expr {$clock_period * $unit_output_share}] $inner_outputs
    set_output_delay {*}$port_timing -min $output_min_delay $inner_outputs
    set near_names {}
    if {[dict exists $near_outputs $design]} {
      set near_names [dict get $near_outputs $design]
    }
    set near {}
    set far {}
    foreach port $inner_outputs {
      if {[lsearch -exact $near_names [bus_name $port]] >= 0} {
        lappend near $port
      } else {
        lappend far $port
      }
    }
    if {[llength $near] > 0} {
      set_load $near_load $near
    }
    if {[llength $far] > 0} {
      set_load $far_load $far
    }
  }
}

# Give ports of a unit a share of the period of their own, by bus name. The budget applies only when
# that unit is the design being timed, and a name that matches no port is an error.
set input_buses [dict create]
set output_buses [dict create]
foreach port $inner_inputs {
  dict lappend input_buses [bus_name $port] $port
}
foreach port $inner_outputs {
  dict lappend output_buses [bus_name $port] $port
}
proc port_budget {unit_name direction names share} {
  global design port_timing clock_period input_buses output_buses
  if {$design ne $unit_name} {
    return
  }
  set delay [expr {$clock_period * $share}]
  set buses [expr {$direction eq "input" ? $input_buses : $output_buses}]
  foreach name $names {
    if {![dict exists $buses $name]} {
      error "pb_l2.sdc: $unit_name has no inner $direction $name"
    }
    set ports [dict get $buses $name]
    if {$direction eq "input"} {
      set_input_delay {*}$port_timing -max $delay $ports
    } else {
      set_output_delay {*}$port_timing -max $delay $ports
    }
  }
}

# Budgets of the crossings without a register
# The driver's output share and the receiver's input share of each such crossing add up to at least
# the period and the wire between them (40 ps inside a core's group, 130 ps elsewhere), and a unit
# that passes the signal on keeps what its input and output shares leave. The period is split in
# proportion to each unit's own time from its inputs or registers to the port, measured on the
# units synthesized alone.

# The reset comes from the top's reset register, through a repeated wire to the unit's own tree.
set reset_share 0.12
foreach reset_unit [dict keys $unit_budgets] {
  port_budget $reset_unit input i_rst_n $reset_share
}

# These outputs come straight from a register of the fabric interface, but its clock-to-Q into the
# wire's load and the wire take more than the bank's default share.
port_budget pb_bank input i_comp_ack_done 0.59
port_budget pb_bank input i_fab_data 0.51
port_budget pb_bank input i_fab_data_valid 0.56

# Requests leave a core port register and pass only the crossbar's bank steering into a bank queue,
# so the steering and the queue logic share what the core port's clock-to-Q into the load and the
# two wires leave.
port_budget pb_bank input i_data_line 0.64
port_budget pb_bank input i_data_req 0.57
port_budget pb_bank input i_data_valid 0.555
port_budget pb_bank input i_fetch_req 0.565
port_budget pb_bank input i_fetch_valid 0.535
port_budget pb_bank input {i_snoop_rsp i_snoop_rsp_valid} 0.40
port_budget pb_xbar input i_port_fetch_req 0.335
port_budget pb_xbar output o_data_line 0.525
port_budget pb_xbar output o_data_req 0.56
port_budget pb_xbar output o_data_valid 0.565
port_budget pb_xbar output o_fetch_req 0.545
port_budget pb_xbar output o_fetch_valid 0.535
port_budget pb_xbar input {i_port_snoop_rsp_valid i_port_snoop_rsp i_port_snoop_rsp_bank} 0.22
port_budget pb_xbar output {o_snoop_rsp o_snoop_rsp_valid} 0.66

# A bank queue's ready is its room gated by the reset, and it passes the crossbar's ready select
# into the core port's request select and the low channel arbiter, which also drive the SVB lookup
# and the low channel.
port_budget pb_bank output o_data_ready 0.595
port_budget pb_bank output o_fetch_ready 0.7
port_budget pb_bank output o_low_ready 0.625
port_budget pb_core_port input i_xbar_data_ready 0.665
port_budget pb_core_port input i_xbar_fetch_ready 0.515
port_budget pb_log_writer input i_low_ready 0.81
port_budget pb_low_arb input i_low_ready 0.746
port_budget pb_low_arb output o_engine_ready 0.19
port_budget pb_low_arb output o_writer_ready 0.208
port_budget pb_stream_engine input i_low_ready 0.84
port_budget pb_xbar input {i_data_ready i_low_ready} 0.5
port_budget pb_xbar input i_fetch_ready 0.375
port_budget pb_xbar output o_port_data_ready 0.41
port_budget pb_xbar output o_port_fetch_ready 0.55
port_budget pb_xbar output o_port_low_ready 0.313

# The lookup and the kill leave the core port's request select without a register, cross the SVB's
# compare and return into the core port's output register.
port_budget pb_core_port input i_svb_claim 0.7
port_budget pb_core_port input i_svb_deliver_valid 0.73
port_budget pb_core_port input i_svb_hit 0.75
port_budget pb_core_port output o_svb_kill_addr 0.63
port_budget pb_core_port output o_svb_kill_valid 0.495
port_budget pb_core_port output o_svb_lookup_valid 0.425
port_budget pb_svb input i_kill_addr 0.47
port_budget pb_svb input i_kill_valid 0.565
port_budget pb_svb input i_lookup_valid 0.61
port_budget pb_svb output o_claim 0.33
port_budget pb_svb output o_deliver_valid 0.31
port_budget pb_svb output o_hit 0.305

# A lookup in the same cycle withdraws the stream engine's allocation, which passes the SVB's
# allocation and probe compare back into the stream engine's probe registers.
port_budget pb_stream_engine input i_alloc_entry 0.63
port_budget pb_stream_engine input i_alloc_ready 0.46
port_budget pb_stream_engine input i_inval_addr 0.45
port_budget pb_stream_engine input i_inval_valid 0.555
port_budget pb_stream_engine input i_lookup_valid 0.6
port_budget pb_stream_engine input i_probe_hit 0.78
port_budget pb_stream_engine output o_alloc_valid 0.33
port_budget pb_stream_engine output o_probe_addr 0.655
port_budget pb_svb input i_alloc_valid 0.69
port_budget pb_svb input i_probe_addr 0.45
port_budget pb_svb output o_alloc_entry 0.46
port_budget pb_svb output o_alloc_ready 0.675
port_budget pb_svb output o_probe_hit 0.239

# The core port's delivery and retry readies come from its request select, and the SVB's beat from
# its read queue select.
port_budget pb_core_port input i_svb_beat 0.595
port_budget pb_core_port output o_svb_deliver_ready 0.275
port_budget pb_core_port output o_svb_retry_ready 0.33
port_budget pb_svb input i_deliver_ready 0.775
port_budget pb_svb input i_retry_ready 0.72
port_budget pb_svb output o_beat 0.6

# A bank lane's valid and beat come from the lane's read select and pass the crossbar's lane
# arbiter, whose ready returns into the bank, and the core port's lane ready depends on the beat of
# a crossbar lane register. That chain needs more than the period by the units' own times, so each
# of its units keeps 93 % of its time and the chain is listed as a miss.
port_budget pb_bank input i_lane_ready 0.685
port_budget pb_bank output o_lane_beat 0.37
port_budget pb_bank output o_lane_valid 0.76
port_budget pb_core_port input i_xbar_lane_beat 0.21
port_budget pb_core_port input i_xbar_lane_valid 0.225
port_budget pb_core_port output o_xbar_lane_ready 0.665
port_budget pb_xbar input i_lane_beat 0.82
port_budget pb_xbar input i_lane_valid 0.34
port_budget pb_xbar input i_port_lane_ready 0.395
port_budget pb_xbar output o_lane_ready 0.375

# The prefetch beats and fetch pointers pass the core port as wires from the crossbar's lane
# registers into the streaming units.
port_budget pb_core_port output o_fetch_ptr 0.625
port_budget pb_core_port output o_fetch_ptr_addr 0.405
port_budget pb_core_port output o_fetch_ptr_valid 0.455
port_budget pb_core_port output o_pf_beat 0.645
port_budget pb_core_port output o_pf_valid 0.635
port_budget pb_log_writer input i_pf_beat 0.425
port_budget pb_log_writer input i_pf_valid 0.435
port_budget pb_stream_engine input i_fetch_ptr 0.455
port_budget pb_stream_engine input i_fetch_ptr_addr 0.78
port_budget pb_stream_engine input i_fetch_ptr_valid 0.625
port_budget pb_stream_engine input i_pf_beat 0.43
port_budget pb_stream_engine input i_pf_valid 0.445
port_budget pb_svb input i_pf_beat 0.46
port_budget pb_svb input i_pf_valid 0.55

# The log writer's offer select passes the low channel arbiter and the crossbar's bank steering into
# the bank's low queue.
port_budget pb_bank input i_low_line 0.755
port_budget pb_bank input i_low_req 0.68
port_budget pb_bank input i_low_valid 0.715
port_budget pb_log_writer output o_low_line 0.62
port_budget pb_log_writer output o_low_req 0.73
port_budget pb_low_arb input {i_engine_req i_engine_valid} 0.14
port_budget pb_low_arb input i_writer_line 0.445
port_budget pb_low_arb input i_writer_req 0.288
port_budget pb_low_arb input i_writer_valid 0.135
port_budget pb_low_arb output o_low_line 0.465
port_budget pb_low_arb output o_low_req 0.59
port_budget pb_low_arb output o_low_valid 0.66
port_budget pb_xbar input i_port_low_line 0.605
port_budget pb_xbar input i_port_low_req 0.469
port_budget pb_xbar input i_port_low_valid 0.465
port_budget pb_xbar output o_low_line 0.31
port_budget pb_xbar output o_low_req 0.42
port_budget pb_xbar output o_low_valid 0.36

# The log writer's index queue and the core port's promote queue offer from a read select into the
# crossbar's arbiters, whose readies return without a register.
port_budget pb_core_port input i_xbar_promote_ready 0.77
port_budget pb_core_port output o_xbar_promote 0.64
port_budget pb_log_writer input i_index_ready 0.815
port_budget pb_log_writer output o_index_req 0.58
port_budget pb_log_writer output o_index_valid 0.7
port_budget pb_xbar input i_port_index_req 0.485
port_budget pb_xbar input i_port_index_valid 0.42
port_budget pb_xbar input i_port_promote 0.45
port_budget pb_xbar output o_port_index_ready 0.245
port_budget pb_xbar output o_port_promote_ready 0.305

# The fabric interface's readies, snoop queue and completions are selected from its queues and
# arbitration, and the bank's write-back and snoop answers from its FIFO read selects.
port_budget pb_bank input i_comp_ack_ready 0.635
port_budget pb_bank input i_ext_snoop 0.725
port_budget pb_bank input i_ext_snoop_rsp_ready 0.685
port_budget pb_bank input i_ext_snoop_valid 0.71
port_budget pb_bank input i_fab_comp 0.53
port_budget pb_bank input i_fab_comp_valid 0.52
port_budget pb_bank input i_fab_req_ready 0.66
port_budget pb_bank input i_wb_ready 0.585
port_budget pb_bank output o_ext_snoop_ready 0.445
port_budget pb_bank output o_ext_snoop_rsp 0.37
port_budget pb_bank output o_ext_snoop_rsp_valid 0.7
port_budget pb_bank output o_wb 0.44
port_budget pb_fabric_if input i_bank_req 0.3
port_budget pb_fabric_if input i_ext_snoop_ready 0.765
port_budget pb_fabric_if input i_ext_snoop_rsp 0.82
port_budget pb_fabric_if input i_ext_snoop_rsp_valid 0.445
port_budget pb_fabric_if input i_wb 0.76
port_budget pb_fabric_if output o_bank_req_ready 0.405
port_budget pb_fabric_if output o_comp_ack_ready 0.424
port_budget pb_fabric_if output {o_ext_snoop o_ext_snoop_valid} 0.445
port_budget pb_fabric_if output o_ext_snoop_rsp_ready 0.385
port_budget pb_fabric_if output o_fab_comp 0.625
port_budget pb_fabric_if output o_fab_comp_valid 0.67
port_budget pb_fabric_if output o_wb_ready 0.5

# A bank's stray CompAck hold leaves a register and passes only the fabric interface's read data
# ready gates to the chip pin, so the bank keeps its clock-to-Q into the wire's load and the fabric
# interface those gates ahead of the pin's output share.
port_budget pb_bank output o_stray_hold 0.62
port_budget pb_fabric_if input i_bank_stray_hold 0.45

# The maintenance engine's collect flag leaves a register and passes a few gates into the tracked
# write-back register of each bank's MSHRs. Its clock-to-Q into the wire's load and the wire take
# most of the bank's default share, so the two units split what is left of the period evenly.
port_budget pb_bank input i_wb_collect 0.60
port_budget pb_maint output o_wb_collect 0.46

# The log ways pass from the maintenance engine's state through the register block as wires into the
# configuration of the banks and the streaming units, and the walk and log windows come from read
# selects and share checks.
port_budget pb_bank input i_cfg 0.375
port_budget pb_bank input i_walk 0.625
port_budget pb_bank output o_walk_ready 0.445
port_budget pb_log_writer input i_log_en 0.66
port_budget pb_log_writer input i_log_ways 0.375
port_budget pb_log_writer input i_share 0.39
port_budget pb_log_writer output o_window 0.48
port_budget pb_maint input i_walk_ready 0.765
port_budget pb_maint output o_walk 0.595
port_budget pb_regs input i_maint_status 0.245
port_budget pb_regs output o_cfg 0.685
port_budget pb_stream_engine input i_log_ways 0.505
port_budget pb_stream_engine input i_shares 0.43
port_budget pb_stream_engine input i_stream_en 0.44
port_budget pb_stream_engine input i_windows 0.545

# Events are taken into a register of the counters, so the sender keeps most of the period.
port_budget pb_bank output o_events 0.315
port_budget pb_fabric_if output o_events 0.25
port_budget pb_log_writer output o_events 0.115
port_budget pb_regs input i_bank_events 0.845
port_budget pb_regs input i_core_events 0.945
port_budget pb_regs input i_fabric_events 0.875

# Time the paths from the reset register with its output net ideal. The net reaches every register
# with a synchronous reset, the bank queue readies and the RAM enables, and it stays one unbuffered
# net until placement repair buffers it. The logic behind the net stays timed.
set reset_register [get_cells -quiet u_reset_reg.rst_n_r*]
if {[llength $reset_register] > 0} {
  set_ideal_network [get_pins -of_objects $reset_register -filter {direction == output}]
}

# Slew limit of the standard cells. Without it synthesis leaves wide control nets inside the banks
# on small drivers.
set_max_transition 320 [current_design]
