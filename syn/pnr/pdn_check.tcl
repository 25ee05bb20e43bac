# POWER GRID CHECK
# The floorplan stops on an unplaced macro, since every macro must be placed
# before any cell is, and on a supply that is not connected everywhere.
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
set supplies_failed 0
foreach net {VDD VSS} {
  if { [catch { check_power_grid -net $net -floorplanning \
                  -error_file $::env(REPORTS_DIR)/2_4_pdn_$net.rpt } connected] } {
    set connected 0
  }
  if { $connected != 1 } {
    set supplies_failed 1
  }
  puts $report "supply $net connected $connected"
}
close $report

if { $failed } {
  error "macros unplaced, see $::env(REPORTS_DIR)/2_4_pdn_check.rpt"
}
if { $supplies_failed } {
  error "supplies not connected everywhere, see $::env(REPORTS_DIR)/2_4_pdn_check.rpt"
}
