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

# OUTPUT HOLD
# The worst hold slack at an output port, in ps, which the negative minimum
# output delay sets.
set report [open $::env(REPORTS_DIR)/6_output_hold.rpt w]
puts $report "corner output_hold_ws output"
foreach corner $::env(CORNERS) {
  set ends [find_timing_paths -path_delay min -to [all_outputs] -scenes $corner -group_path_count 1]
  if { [llength $ends] == 0 } {
    puts $report "$corner none -"
    continue
  }
  set end [lindex $ends 0]
  puts $report "$corner [sta::format_time [$end slack] 1] [get_full_name [$end pin]]"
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
