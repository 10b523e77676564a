# ARGUMENTS
# Words are key=value. lib, dont_use, parameter and blackbox may repeat, and
# stages is optional.
set option [dict create full 1 threads 1 slack_fails 1]
set libs {}
set dont_use {}
set parameters {}
set blackboxes {}
foreach word $argv {
  set key [string range $word 0 [expr {[string first = $word] - 1}]]
  set value [string range $word [expr {[string first = $word] + 1}] end]
  switch -- $key {
    lib { lappend libs $value }
    dont_use { lappend dont_use $value }
    parameter { lappend parameters $value }
    blackbox { lappend blackboxes $value }
    default { dict set option $key $value }
  }
}
foreach key {top files out sdc} {
  if {![dict exists $option $key]} {
    puts stderr "synth.tcl: $key= is missing"
    exit 2
  }
}
set top [dict get $option top]
set out [dict get $option out]

# SOURCES
# A unit synthesized alone reads only the listed files that exist, so units
# can be built before the top level lands. The full design needs them all.
set sources {}
set list_file [open [dict get $option files]]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[file exists $line]} {
    lappend sources $line
  } elseif {[dict get $option full]} {
    puts stderr "synth.tcl: $line is missing"
    exit 2
  } else {
    puts "synth.tcl: $line is missing and left out"
  }
}
close $list_file

# LIBRARIES
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
set_thread_count [dict get $option threads]

# DESIGN
set read_options [list -top $top]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
# A module laid out as a block of its own stays an instance. Each set of its
# parameters gets a name of its own, so that each can have its own views.
foreach blackbox $blackboxes {
  lappend read_options -blackbox $blackbox
}
if {[llength $blackboxes] > 0} {
  lappend read_options -boxes_by_parameters
}
set_design_rules -same_polarity
read_rtl {*}$read_options {*}$sources
read_sdc [dict get $option sdc]

# Aim at 90% of the period. The report below times with an ideal clock and
# fan-out wires, which came out some 250 ps later than gatesyn's own layout
# estimate on this design, so at the full period it built 32-bit sums as
# ripple chains that the report then showed missing the clock.
set_layout_estimate -figures {aim 0.9}
# The inner stages guide the equivalence checker and leave the netlist as it is.
if {[dict exists $option stages]} {
  synthesize -stages [dict get $option stages]
} else {
  synthesize
}

# REPORTS
# Timing is reported at the period of the SDC, also where synthesis relaxed it.
set slack [worst_slack -max -as_given]
report_worst_slack -max -as_given > $out/slack.rpt
if {$slack < 0} {
  report_checks -path_count 200 -slack_max 0 -as_given > $out/failing_paths.rpt
} else {
  report_checks -path_count 5 -as_given > $out/failing_paths.rpt
}
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
write_netlist $out/$top.v

set cells_file [open $out/cells.rpt]
set cells_text [read $cells_file]
close $cells_file
if {![regexp {(\d+)\s+([\d.]+)\s+cells} $cells_text -> cell_count cell_area]} {
  puts stderr "synth.tcl: no cell count in $out/cells.rpt"
  exit 2
}

set summary [format "%s: worst setup slack %.1f ps, %d cells, area %.1f" \
  $top $slack $cell_count $cell_area]
set summary_file [open $out/summary.txt w]
puts $summary_file $summary
close $summary_file
puts $summary

# A layout signs off its own timing, so it takes the netlist either way.
if {$slack < 0} {
  puts "synth.tcl: setup fails, see $out/failing_paths.rpt"
  if {[dict get $option slack_fails]} {
    exit 1
  }
}
