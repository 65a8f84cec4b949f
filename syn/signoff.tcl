# Sign-off figures of the routed layout

set report_path [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $report_path w]

# Write the slack of each corner
puts $report "# slack"
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [worst_slack $min_max -corner $corner]
    set total [total_negative_slack $min_max -corner $corner]
    puts $report [format "%s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
}

# Write the clock latency at the registers of each corner, early and late
puts $report "# clock"
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks core_clock] -corner $corner
  set text [sta::redirect_string_end]
  set early {}
  set late {}
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+latency$} $line -> line_early line_late]} {
      lappend early $line_early
      lappend late $line_late
    }
  }
  if {[llength $early] == 0} {
    error "report_clock_latency gave no latency for corner $corner"
  }
  puts $report [format "%s latency early %.1f late %.1f" $corner \
    [tcl::mathfunc::min {*}$early] [tcl::mathfunc::max {*}$late]]
}

# Sum the areas of macros and standard cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_area 0.0
set cells 0
set macro_area 0.0
set macros 0
set macros_placed 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    if {[$inst isPlaced]} {
      incr macros_placed
    }
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report "# area"
puts $report [format "cells %d area %.1f" $cells $cell_area]
puts $report [format "macros %d placed %d area %.1f" $macros $macros_placed $macro_area]
puts $report [format "core area %.1f utilization %.2f" $core_area \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# Count the signal nets that have pins to join but no wire
set unrouted 0
set nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "# routing"
puts $report "nets $nets unrouted $unrouted"

close $report
puts "Sign-off figures in $report_path"
