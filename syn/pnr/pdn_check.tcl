# POWER GRID CHECK
# Every macro must be placed and reached by both supplies before any cell
# is placed, so the floorplan stops here otherwise.
set macros 0
set placed 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    incr macros
    if { [$inst isPlaced] } {
      incr placed
    }
  }
}

set report [open $::env(REPORTS_DIR)/2_4_pdn_check.rpt w]
puts $report "macros $macros placed $placed"
set failed [expr { $placed != $macros }]
foreach net {VDD VSS} {
  if { [catch { check_power_grid -net $net -floorplanning \
                  -error_file $::env(REPORTS_DIR)/2_4_pdn_$net.rpt } connected] } {
    set connected 0
  }
  if { $connected != 1 } {
    set failed 1
  }
  puts $report "supply $net connected $connected"
}
close $report

if { $failed } {
  error "macros unplaced or supplies not connected, see $::env(REPORTS_DIR)/2_4_pdn_check.rpt"
}
