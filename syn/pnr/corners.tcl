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
