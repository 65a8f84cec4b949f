# Synthesis and timing of one top

# Read the words: top, file list, constraints, output folder, then NAME=VALUE overrides
if {[llength $argv] < 4} {
  puts stderr "synth.tcl: expected TOP FILELIST SDC OUTDIR \[NAME=VALUE ...\], got '$argv'"
  exit 2
}
lassign $argv top filelist sdc outdir
set overrides [lrange $argv 4 end]

# Take the libraries, excluded cells, reset, threads and report depth from the environment
foreach name {SYNTH_LIBS SYNTH_DONT_USE SYNTH_RESET SYNTH_THREADS SYNTH_PATH_COUNT} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
}
set libs $::env(SYNTH_LIBS)
foreach lib $libs {
  if {![file isfile $lib]} {
    puts stderr "synth.tcl: library $lib is missing"
    exit 2
  }
}
file mkdir $outdir

# Expand a file list, with nested -f lists counted from the current folder, and collect its
# +define+ and +incdir+ options
set list_options {}
proc read_filelist {path} {
  global list_options
  set channel [open $path]
  set text [read $channel]
  close $channel
  set files {}
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_filelist $nested]
    } elseif {[regexp {^\+define\+(.+)$} $line -> names]} {
      foreach name [split $names +] {
        lappend list_options -define $name
      }
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> folders]} {
      foreach folder [split $folders +] {
        lappend list_options -include $folder
      }
    } elseif {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      error "synth.tcl: $path: option '$line' is not handled"
    } else {
      lappend files $line
    }
  }
  return $files
}

# Read the libraries, standard cells first and macros last
puts "synth: reading [llength $libs] libraries"
read_liberty -dont_use $::env(SYNTH_DONT_USE) $libs

# Read the design
set sources [read_filelist $filelist]
puts "synth: reading $top from $filelist ([llength $sources] files) $list_options $overrides"
set parameters {}
foreach override $overrides {
  lappend parameters -parameter $override
}
read_rtl -top $top -ignore_assertions {*}$list_options {*}$parameters {*}$sources

# Build each block named in SYNTH_BLOCKS, other than the top, once on its own with its ports
# as written, and the top around its instances
set blocks {}
if {[info exists ::env(SYNTH_BLOCKS)]} {
  foreach block $::env(SYNTH_BLOCKS) {
    if {$block ne $top} {
      lappend blocks $block
    }
  }
}
if {[llength $blocks] > 0} {
  puts "synth: building [join $blocks {, }] as blocks of their own, and timing the top as one netlist"
  set_keep_hierarchy -ports {*}$blocks
}

# Keep every register in its written polarity, so the netlist can be proved equal to the RTL
set_design_rules -same_polarity
set_reset_inputs $::env(SYNTH_RESET)

# Read the constraints
puts "synth: constraints $sdc"
read_sdc $sdc

# Build the netlist
puts "synth: synthesizing on $::env(SYNTH_THREADS) threads"
set_thread_count $::env(SYNTH_THREADS)
# Keep the inner stages, which guide the equivalence check, unless SYNTH_STAGES is 0
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) eq "0"} {
  puts "synth: no inner stages are kept"
  synthesize
} else {
  synthesize -stages $outdir/stages
}
write_netlist $outdir/$top.v
puts "synth: netlist $outdir/$top.v"

# Collect the figures for the summary
report_results > $outdir/results.txt
set channel [open $outdir/results.txt]
set results [read $channel]
close $channel
set figures [dict create top $top]
foreach {key pattern} {
  cells {^cells\s+(\S+)}
  registers {^registers\s+(\S+)}
  area {^area\s+(\S+)}
} {
  if {![regexp -line $pattern $results -> value]} {
    puts stderr "synth.tcl: no '$key' in the results report"
    exit 2
  }
  dict set figures $key $value
}
set worst [worst_slack -max]
if {$worst >= 1e29} {
  puts stderr "synth.tcl: no path of $top is timed"
  exit 2
}
dict set figures worst_slack_ps [format %.1f $worst]
dict set figures total_negative_slack_ps [format %.1f [total_negative_slack -max]]

# Write the summary, one figure a line
set channel [open $outdir/summary.txt w]
dict for {key value} $figures {
  puts $channel "$key $value"
}
close $channel
puts "synth: summary $outdir/summary.txt"

# Write the reports, the full paths last because they take the most memory
set count $::env(SYNTH_PATH_COUNT)
report_cell_usage > $outdir/cells.txt
report_estimate -path_count 4 > $outdir/estimate.txt
report_checks -path_count $count -format end > $outdir/endpoints.txt
report_checks -path_count $count > $outdir/paths.txt
puts "synth: reports in $outdir"
