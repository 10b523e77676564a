# SIGN-OFF FIGURES
# Worst setup and hold slack at each corner, and the nets of two or more pins
# that have no wire, one figure a line for check_layout.py.
set lines {}
foreach corner $::env(CORNERS) {
  lappend lines [format "setup_slack %s %.2f" $corner [worst_slack -max -corner $corner]]
  lappend lines [format "hold_slack %s %.2f" $corner [worst_slack -min -corner $corner]]
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend lines "unrouted_nets $unrouted"

set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $signoff_file [join $lines "\n"]
close $signoff_file
