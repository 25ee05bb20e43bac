# SLACK PER CORNER
# The flow's own report gives the worst over both corners, so the routed
# design is timed again at each one, in ps.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "corner setup_ws setup_tns hold_ws hold_tns"
foreach corner $::env(CORNERS) {
  set line [list $corner]
  foreach min_max {-max -min} {
    lappend line [format %.1f [sta::worst_slack $min_max -scene $corner]]
    lappend line [format %.1f [sta::total_negative_slack $min_max -scene $corner]]
  }
  puts $report [join $line " "]
}
close $report

# ROUTED NETS
# A signal net with more than one pin must have a wire after detailed
# routing.
set nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  }
}
set report [open $::env(REPORTS_DIR)/6_routed.rpt w]
puts $report "nets $nets unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "  $name"
}
close $report
